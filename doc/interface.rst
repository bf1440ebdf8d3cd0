Interface
=========

Dittander-OFA is seen from outside through one block, ``dof_top``. Luma
arrives on an AXI4-Stream port (or is read from DRAM in memory-source mode),
the pyramid of every frame and one 32-bit flow word per pixel are written to
DRAM through one AXI4 master, and software controls the engine through APB4
registers and three interrupt lines. Everything runs on one clock, ``clk``.
The method itself is defined in doc/algorithm.rst, the units and budgets in
doc/architecture.rst. This document defines every figure and rule that can be
observed at the ports, and it is the reference for the testbench.

Ports
-----

All ports are synchronous to the rising edge of ``clk``. The APB clock is
``clk``. AXI signals that are not listed (lock, QoS, region, user) are not
present and must be tied off by the interconnect.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz at the target.
   * - ``rst_n``
     - in
     - 1
     - Engine reset, active low, asynchronous to ``clk``.
   * - ``presetn``
     - in
     - 1
     - Register-file reset, active low, asynchronous to ``clk``.
   * - ``paddr``
     - in
     - 12
     - APB byte address in a 4 KB window. Bits 1:0 are ignored.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     - APB byte strobes. A byte whose strobe is low is not written.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``pready``
     - out
     - 1
     - Access complete. See `APB timing`_.
   * - ``prdata``
     - out
     - 32
     - APB read data, valid when ``pready`` is high in the access phase.
   * - ``pslverr``
     - out
     - 1
     - High for an access to an unmapped offset.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Stream beat valid.
   * - ``s_axis_tready``
     - out
     - 1
     - Stream beat accepted when high together with ``s_axis_tvalid``.
   * - ``s_axis_tdata``
     - in
     - 16
     - One pixel. Bits 7:0 are used in 8-bit mode and bits 11:0 in 12-bit
       mode. The other bits are ignored.
   * - ``s_axis_tuser``
     - in
     - 1
     - First pixel of a frame.
   * - ``s_axis_tlast``
     - in
     - 1
     - Last pixel of a line.
   * - ``m_axi_awid``
     - out
     - 2
     - Write ID, 0 for pyramid rows and 1 for flow rows.
   * - ``m_axi_awaddr``
     - out
     - 40
     - Write burst address, always 64-byte aligned.
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15.
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 3'd4 (16 bytes).
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR (2'b01).
   * - ``m_axi_awcache``
     - out
     - 4
     - Always 4'b0011 (normal, non-cacheable, bufferable).
   * - ``m_axi_awprot``
     - out
     - 3
     - Always 3'b000.
   * - ``m_axi_awvalid`` / ``m_axi_awready``
     - out / in
     - 1 each
     - Write address handshake.
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data, little endian.
   * - ``m_axi_wstrb``
     - out
     - 16
     - Write strobes. Low only for bytes past the end of a row.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst.
   * - ``m_axi_wvalid`` / ``m_axi_wready``
     - out / in
     - 1 each
     - Write data handshake.
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 2, 2
     - Write response ID and response.
   * - ``m_axi_bvalid`` / ``m_axi_bready``
     - in / out
     - 1 each
     - Write response handshake.
   * - ``m_axi_arid``
     - out
     - 2
     - Read ID, 2 for band reads and 3 for source reads.
   * - ``m_axi_araddr``
     - out
     - 40
     - Read burst address, always 64-byte aligned.
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - As for writes (at most 15, always 3'd4, always INCR).
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - Always 4'b0011 and 3'b000.
   * - ``m_axi_arvalid`` / ``m_axi_arready``
     - out / in
     - 1 each
     - Read address handshake.
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 2, 128, 2, 1
     - Read data channel.
   * - ``m_axi_rvalid`` / ``m_axi_rready``
     - in / out
     - 1 each
     - Read data handshake.
   * - ``irq_frame``
     - out
     - 1
     - Level, active high. INT_STATUS.FRAME and INT_ENABLE.FRAME.
   * - ``irq_row``
     - out
     - 1
     - Level, active high. INT_STATUS.ROW and INT_ENABLE.ROW.
   * - ``irq_error``
     - out
     - 1
     - Level, active high. Any enabled error bit of INT_STATUS.

Each interrupt output is driven by a flop and follows INT_STATUS and
INT_ENABLE one cycle later. It falls with ``presetn`` and is low while the
register file is in reset.

Build parameters
----------------

Four parameters set the size of a build. They are readable in the BUILD
register.

============  ============  ========  ================================================
Parameter     Range         Default   Meaning
============  ============  ========  ================================================
MAX_WIDTH     320 to 3840   1920      largest frame width in pixels
MAX_LEVELS    2 to 5        4         largest number of pyramid levels
V_RANGE       7 to 31       31        vertical flow clamp at level 0, in pixels
WARP_ROWS     1, 2, 4       4         window rows interpolated per cycle
============  ============  ========  ================================================

The largest frame height is 4095 rows in every build.

APB timing
----------

An access completes in its first access cycle (``pready`` high with
``penable``) except while a reset is in progress. ``pready`` falls with
``rst_n`` or ``presetn`` and stays low until both internal resets have
released (see `Resets`_). An access that is in progress then waits and
completes, with the register values seen after both resets have ended, at the
first edge at which both ports are open.

A write takes effect at the clock edge that completes its access phase. A read
returns the value that the register holds at the start of the completing
cycle, so a hardware update in that cycle is seen by the next read.
``pslverr`` is high, in the completing cycle only, for an access to an offset
that is not in the register map, including the per-level registers of levels
at or above MAX_LEVELS. Such a read returns zero and such a write has no
effect. A write to a read-only register or field is ignored without an error.
Fields not listed read as zero.

Register map
------------

Access types: RO read only, RW read and write, W1C write 1 to clear, WO write
only (reads zero). Reset column values are after ``presetn`` unless the
register is marked as engine state, in which case they are after ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - Block code and version, 0x444F0100.
   * - 0x004
     - BUILD
     - RO
     - Build parameters.
   * - 0x008
     - CTRL
     - RW
     - Live controls ENABLE, SOURCE_MEMORY, CFG_HOLD.
   * - 0x00C
     - CMD
     - WO
     - Commands START and ABORT.
   * - 0x010
     - STATUS
     - RO
     - Engine state (engine state, reset by ``rst_n``).
   * - 0x014
     - ROW_PROGRESS
     - RO
     - Completed flow rows of the back end's frame (engine state).
   * - 0x018
     - LINE_CYCLES
     - RO
     - Schedule cycles per input line (engine state).
   * - 0x01C
     - BP_CYCLES
     - RO
     - Stream backpressure cycles of the last frame (engine state).
   * - 0x020
     - LAST_FRAME
     - RO
     - Outcome and number of the last frame that ended.
   * - 0x024
     - VALID_COUNT
     - RO
     - Valid vectors of the last frame with statistics.
   * - 0x028
     - STATS_FRAME
     - RO
     - Frame number of the statistics.
   * - 0x030
     - FRAMES_STARTED
     - RO
     - Accepted frame starts.
   * - 0x034
     - FRAMES_COMPLETE
     - RO
     - Frames ended complete.
   * - 0x038
     - FRAMES_TRUNCATED
     - RO
     - Frames ended truncated.
   * - 0x03C
     - FRAMES_ABORTED
     - RO
     - Frames ended aborted.
   * - 0x040
     - FRAMES_DROPPED
     - RO
     - Pending frames dropped.
   * - 0x044
     - FRAMES_NO_REF
     - RO
     - Frames ended without a usable reference.
   * - 0x048
     - FRAMES_REJECTED
     - RO
     - Frame starts rejected for an invalid configuration.
   * - 0x04C
     - FRAMES_PRIOR
     - RO
     - Frames ended complete or truncated that started from the prior map.
   * - 0x050
     - SHORT_LINES
     - RO
     - Lines shorter than the width.
   * - 0x054
     - LONG_LINES
     - RO
     - Lines longer than the width.
   * - 0x058
     - EXTRA_ROWS
     - RO
     - Lines beyond the frame height.
   * - 0x05C
     - STRAY_PIXELS
     - RO
     - Pixels dropped outside a frame.
   * - 0x060
     - AXI_ERR_INFO
     - RO, W1C
     - First AXI error: valid, client, response, and an error count.
   * - 0x064
     - AXI_ERR_ADDR_LO
     - RO
     - First AXI error, burst address bits 31:0.
   * - 0x068
     - AXI_ERR_ADDR_HI
     - RO
     - First AXI error, burst address bits 39:32.
   * - 0x070
     - INT_STATUS
     - W1C
     - Interrupt status.
   * - 0x074
     - INT_ENABLE
     - RW
     - Interrupt enable.
   * - 0x080
     - FRAME_SIZE
     - RW
     - WIDTH, HEIGHT (shadowed).
   * - 0x084
     - FLOW_CFG
     - RW
     - LEVELS, WINDOW, ITERATIONS, INPUT_12BIT, MEDIAN_EN, PRIOR_ENABLE,
       CONF_THRESHOLD (shadowed).
   * - 0x088
     - ROW_IRQ
     - RW
     - Row-interrupt interval (shadowed).
   * - 0x090, 0x094
     - PYR_BASE0_LO, _HI
     - RW
     - Pyramid buffer 0 base (shadowed).
   * - 0x098, 0x09C
     - PYR_BASE1_LO, _HI
     - RW
     - Pyramid buffer 1 base (shadowed).
   * - 0x0A0, 0x0A4
     - FLOW_BASE_LO, _HI
     - RW
     - Flow base (shadowed).
   * - 0x0A8
     - FLOW_PITCH
     - RW
     - Flow row pitch (shadowed).
   * - 0x0B0, 0x0B4
     - SRC_BASE_LO, _HI
     - RW
     - Source frame base (shadowed).
   * - 0x0B8
     - SRC_PITCH
     - RW
     - Source row pitch (shadowed).
   * - 0x0C0 + 4l
     - PYR_OFFSET(l)
     - RW
     - Level l offset in a pyramid buffer, l < MAX_LEVELS (shadowed).
   * - 0x0E0 + 4l
     - PYR_PITCH(l)
     - RW
     - Level l row pitch, l < MAX_LEVELS (shadowed).
   * - 0x100 + 4n
     - TILE_MEAN(n)
     - RO
     - Mean flow of tile n, n = 8 x tile row + tile column, n < 64.
   * - 0x200
     - PRIOR_OFFSET
     - RW
     - Prior map offset in a pyramid buffer (shadowed).
   * - 0x204
     - PRIOR_PITCH
     - RW
     - Prior map row pitch (shadowed).

Every other offset in the window is unmapped.

Identification
~~~~~~~~~~~~~~

=========  ======  =====  ======  ==========================================
Register   Bits    Field  Reset   Description
=========  ======  =====  ======  ==========================================
ID         31:16   CODE   0x444F  block code
ID         15:8    MAJOR  0x01    major version
ID         7:0     MINOR  0x00    minor version
=========  ======  =====  ======  ==========================================

=========  ======  ==========  ==========================================
Register   Bits    Field       Value
=========  ======  ==========  ==========================================
BUILD      11:0    MAX_WIDTH   MAX_WIDTH of the build
BUILD      15:12   MAX_LEVELS  MAX_LEVELS of the build
BUILD      21:16   V_RANGE     V_RANGE of the build
BUILD      27:24   WARP_ROWS   WARP_ROWS of the build
=========  ======  ==========  ==========================================

Control and commands
~~~~~~~~~~~~~~~~~~~~

CTRL and CMD are live. They are not copied at a frame start.

.. list-table::
   :header-rows: 1
   :widths: 10 6 16 6 62

   * - Register
     - Bit
     - Field
     - Reset
     - Description
   * - CTRL
     - 0
     - ENABLE
     - 0
     - Frames may start. Sampled only when a frame would start, so frames in
       flight run on after it is cleared. While ENABLE is 0 the reference
       flag is cleared and a held start is discarded.
   * - CTRL
     - 1
     - SOURCE_MEMORY
     - 0
     - 0 takes frames from the stream port, 1 reads them from DRAM on START.
       Sampled only while the front end is idle.
   * - CTRL
     - 2
     - CFG_HOLD
     - 0
     - While 1, a frame start reuses the configuration of the last accepted
       frame instead of copying the configuration registers.
   * - CMD
     - 0
     - START
     - 0
     - Writing 1 requests a memory-source frame. Ignored unless ENABLE and
       SOURCE_MEMORY are both 1 at the write. Held, one deep, until taken.
   * - CMD
     - 1
     - ABORT
     - 0
     - Writing 1 aborts every frame in flight and discards a held start.
       Applied before a START written in the same access.

Status (engine state)
~~~~~~~~~~~~~~~~~~~~~

These registers reflect the engine, are reset by ``rst_n`` and are unaffected
by ``presetn``. STATUS, LINE_CYCLES and BP_CYCLES are read from a copy of the
engine's state that the register file keeps one cycle behind the engine, or
a few cycles more where the rules below need it. No read shows an engine event half
done: every field that an event changes changes in one read, and the reads
before it show the state before the event. In particular:

- The fields that a frame start changes (START_HELD, FRONT_BUSY, PENDING,
  REF_VALID, PRIOR_VALID and NEXT_FRAME, and DROPPING for a rejected stream
  start) change in the read that first shows the start counted in
  FRAMES_STARTED or FRAMES_REJECTED.
- PENDING never reads 1 with BACK_BUSY 0. When the back end ends a frame
  and takes the pending one, BACK_BUSY stays 1, and PENDING changes to 0
  in the read in which ROW_PROGRESS first shows the new frame with 0 rows.
  A pending frame that a stream start drops as the back end becomes free
  reads as pending, with BACK_BUSY 1, until the read that shows the drop.
- A read that follows an ABORT write back to back shows DRAINING 1,
  REF_VALID 0 and PRIOR_VALID 0. It shows START_HELD 0 unless the same
  access wrote START or a START taken before the ABORT is not yet counted.
- The read that first shows an AXI error in AXI_ERR_INFO and
  INT_STATUS.AXI_ERROR shows REF_VALID 0 and PRIOR_VALID 0, and DRAINING 1
  unless the drain that the error started has already ended.
- While ENABLE stays 0, no read that completes after the CTRL write that
  cleared it shows REF_VALID or PRIOR_VALID 1.
- The first read after ``rst_n`` shows every field at its reset value,
  whatever the engine did before the reset.

.. list-table::
   :header-rows: 1
   :widths: 14 8 14 64

   * - Register
     - Bits
     - Field
     - Description
   * - STATUS
     - 0
     - BUSY
     - A frame is in flight or pending, or an abort is draining.
   * - STATUS
     - 1
     - FRONT_BUSY
     - The front end holds a frame.
   * - STATUS
     - 2
     - BACK_BUSY
     - The back end holds a frame.
   * - STATUS
     - 3
     - PENDING
     - A frame has finished its front end and waits for the back end.
   * - STATUS
     - 4
     - START_HELD
     - A START is held, or has been taken and is not yet counted in
       FRAMES_STARTED or FRAMES_REJECTED.
   * - STATUS
     - 5
     - REF_VALID
     - The reference flag (see `Reference validity`_).
   * - STATUS
     - 6
     - DRAINING
     - After an abort or AXI error, outstanding AXI transactions are
       draining, or frames that ended aborted during the drain are not yet
       all recorded. A frame that the back end still holds when the drain
       ends is recorded after DRAINING falls, while BUSY is still 1.
   * - STATUS
     - 7
     - DROPPING
     - The front end holds input that it is discarding after an abort, an
       AXI error or a rejected start. Input is discarded up to the next frame
       start, but the bit is 0 whenever no discarded beat is held, for
       example between lines and once the input has stopped. Stray beats
       before the first frame after ``rst_n`` do not set it.
   * - STATUS
     - 8
     - PRIOR_VALID
     - The prior flag (see `Prior map`_).
   * - STATUS
     - 31:16
     - NEXT_FRAME
     - Number that the next accepted frame start will receive.
   * - ROW_PROGRESS
     - 11:0
     - ROWS
     - Flow rows completed in the back end's current frame, or in its last
       frame while idle. Set to 0 when the back end takes a frame. A pending
       frame that an abort or AXI error ends before its take is never shown.
   * - ROW_PROGRESS
     - 31:16
     - FRAME
     - Number of that frame.
   * - LINE_CYCLES
     - 23:0
     - CYCLES
     - Schedule cycles per input line for the configuration of the back
       end's frame (see `Schedule rate`_). Updated within 4,096 cycles after
       the back end takes a frame. 0 until the first frame.
   * - BP_CYCLES
     - 31:0
     - CYCLES
     - Cycles with ``s_axis_tvalid`` high and ``s_axis_tready`` low, from the
       cycle after the frame's first pixel is accepted up to the cycle in
       which its last pixel is accepted, for the last frame whose front end
       ended. Saturates at 0xFFFFFFFF. A memory-source frame reports 0.
       While more than one frame start waits in the input buffer (frames
       cut short that arrive faster than the front end ends them), it can
       hold cycles of a later frame.

Every field resets to 0.

Frame records
~~~~~~~~~~~~~

All counters are 16 bits except STRAY_PIXELS (32 bits). They are read only,
wrap, and reset to 0 by ``presetn`` only. FRAMES_STARTED equals the sum of
the five outcome counters plus the frames in flight, modulo 2^16, when no
reset has intervened.

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 66

   * - Register
     - Bits
     - Field
     - Description
   * - LAST_FRAME
     - 2:0
     - OUTCOME
     - 0 none, 1 complete, 2 truncated, 3 aborted, 4 dropped,
       5 no reference.
   * - LAST_FRAME
     - 4
     - PRIOR
     - The frame was started to take its coarsest-level guesses from the
       prior map. Set for any outcome, as decided at the frame start.
   * - LAST_FRAME
     - 31:16
     - FRAME
     - Number of that frame.
   * - VALID_COUNT
     - 31:0
     - COUNT
     - Flow words with a nonzero confidence in the frame of STATS_FRAME.
   * - STATS_FRAME
     - 15:0
     - FRAME
     - Number of the frame whose statistics are held.
   * - STATS_FRAME
     - 16
     - VALID
     - Statistics are held.
   * - FRAMES_STARTED ... FRAMES_REJECTED
     - 15:0
     - COUNT
     - One count per outcome, as named.
   * - FRAMES_PRIOR
     - 15:0
     - COUNT
     - Frames ended complete or truncated with LAST_FRAME.PRIOR set. It
       counts in the same cycle as the outcome counter and is not one of
       the five outcome counters.
   * - SHORT_LINES
     - 15:0
     - COUNT
     - Lines ended by ``s_axis_tlast`` before WIDTH pixels.
   * - LONG_LINES
     - 15:0
     - COUNT
     - Lines whose WIDTH-th pixel does not carry ``s_axis_tlast``, counted
       at that pixel.
   * - EXTRA_ROWS
     - 15:0
     - COUNT
     - Lines begun after the frame's last row and before the next frame
       start, counted at their first beat.
   * - STRAY_PIXELS
     - 31:0
     - COUNT
     - Beats accepted and dropped outside a frame while ENABLE is 1, other
       than those of extra rows.
   * - TILE_MEAN(n)
     - 15:0
     - X
     - Mean horizontal flow of tile n, signed, 1/32 px.
   * - TILE_MEAN(n)
     - 31:16
     - Y
     - Mean vertical flow of tile n, signed, 1/32 px.

Frame numbers are 16 bits, start at 0 for the first accepted frame after
``rst_n`` and increase by one for every accepted frame start.

The statistics (VALID_COUNT, STATS_FRAME and all TILE_MEAN registers) are
replaced together in one cycle at the end of every frame whose outcome is
complete, truncated or no reference. Tile (i, j) holds the level-0 columns x
with (8 x) div WIDTH = i and the rows y with (8 y) div HEIGHT = j, and its
means are defined in doc/algorithm.rst. A truncated frame keeps the grid of its
configured HEIGHT, because its rows are counted before the cut is known, so the
tiles below its last received row have no words and a mean of 0. Software reads STATS_FRAME before and after reading the
tiles to detect a replacement.

Memory error capture
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 8 58

   * - Register
     - Bits
     - Field
     - Access
     - Description
   * - AXI_ERR_INFO
     - 0
     - VALID
     - W1C
     - An error is captured. While VALID is 1 no further error is captured.
       Writing 1 clears it and re-arms the capture.
   * - AXI_ERR_INFO
     - 5:4
     - CLIENT
     - RO
     - AXI ID of the failed burst (0 pyramid, 1 flow, 2 band, 3 source).
   * - AXI_ERR_INFO
     - 9:8
     - RESP
     - RO
     - Response, 2'b10 SLVERR or 2'b11 DECERR.
   * - AXI_ERR_INFO
     - 31:16
     - COUNT
     - RO
     - Bursts that received an error response, wrapping.
   * - AXI_ERR_ADDR_LO
     - 31:0
     - ADDR
     - RO
     - Bits 31:0 of the failed burst's start address.
   * - AXI_ERR_ADDR_HI
     - 7:0
     - ADDR
     - RO
     - Bits 39:32 of that address.

A read burst counts once however many of its beats carry an error. A write
burst counts at its response. Clearing VALID leaves CLIENT, RESP and the address
of the last capture in place until the next capture replaces them. All fields
reset to 0 by ``presetn``.

Interrupts
~~~~~~~~~~

INT_STATUS and INT_ENABLE share one layout. A status bit is set by its event
whatever the enable, and cleared by writing 1. Both reset to 0 by
``presetn``.

======  ==============  ==========  ===================================================
Bit     Field           Output      Set when
======  ==============  ==========  ===================================================
0       FRAME           irq_frame   a frame ends complete, truncated, aborted or
                                    without a reference (with its statistics in place)
1       ROW             irq_row     ROW_PROGRESS.ROWS reaches a nonzero multiple of the
                                    frame's ROW_IRQ interval
8       LINE            irq_error   a short or a long line is counted
9       TRUNCATED       irq_error   a frame is truncated
10      EXTRA_ROWS      irq_error   an extra row is counted
11      STRAY           irq_error   a stray pixel is counted
12      DROPPED         irq_error   a pending frame is dropped
13      INVALID_CONFIG  irq_error   a frame start is rejected
14      AXI_ERROR       irq_error   an AXI response is SLVERR or DECERR
======  ==============  ==========  ===================================================

Configuration
~~~~~~~~~~~~~

The configuration registers are copied into the engine at a frame start and
never read by a frame in flight. Every field resets to 0, which fails the
configuration check, so no frame can start before the registers are
programmed. Bits 5:0 of every base and pitch and of PYR_OFFSET read as zero,
so addresses and pitches are always multiples of 64 bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 60

   * - Register
     - Bits
     - Field
     - Description
   * - FRAME_SIZE
     - 11:0
     - WIDTH
     - Level-0 width in pixels, 16 to MAX_WIDTH.
   * - FRAME_SIZE
     - 27:16
     - HEIGHT
     - Level-0 height in rows, 8 to 4095.
   * - FLOW_CFG
     - 2:0
     - LEVELS
     - Pyramid levels L, 1 to MAX_LEVELS.
   * - FLOW_CFG
     - 5:4
     - WINDOW
     - Window 5, 7, 9 or 11 for values 0 to 3.
   * - FLOW_CFG
     - 9:8
     - ITERATIONS
     - Iterations K per level, 1 to 3.
   * - FLOW_CFG
     - 12
     - INPUT_12BIT
     - 1 takes 12-bit pixels, 0 takes 8-bit pixels.
   * - FLOW_CFG
     - 13
     - MEDIAN_EN
     - Enables the 3x3 component median.
   * - FLOW_CFG
     - 14
     - PRIOR_ENABLE
     - Writes the prior map of the frame and lets the frame start from the
       prior map of the frame before it (see `Prior map`_).
   * - FLOW_CFG
     - 23:16
     - CONF_THRESHOLD
     - Smallest confidence of a valid vector.
   * - ROW_IRQ
     - 11:0
     - INTERVAL
     - Flow rows between row interrupts, 0 for none.
   * - PYR_BASEb_LO
     - 31:6
     - ADDR
     - Bits 31:6 of the base of pyramid buffer b.
   * - PYR_BASEb_HI
     - 7:0
     - ADDR
     - Bits 39:32 of that base.
   * - FLOW_BASE_LO, _HI
     - 31:6, 7:0
     - ADDR
     - Flow base, as above.
   * - FLOW_PITCH
     - 15:6
     - PITCH
     - Bytes between flow rows.
   * - SRC_BASE_LO, _HI
     - 31:6, 7:0
     - ADDR
     - Source frame base, as above.
   * - SRC_PITCH
     - 15:6
     - PITCH
     - Bytes between source rows.
   * - PYR_OFFSET(l)
     - 31:6
     - OFFSET
     - Offset of level l from the buffer base.
   * - PYR_PITCH(l)
     - 15:6
     - PITCH
     - Bytes between level-l rows.
   * - PRIOR_OFFSET
     - 31:6
     - OFFSET
     - Offset of the prior map from the buffer base.
   * - PRIOR_PITCH
     - 15:6
     - PITCH
     - Bytes between prior map rows.

The configuration check at a frame start rejects the frame when any of these
holds:

* WIDTH is below 16 or above MAX_WIDTH, or HEIGHT is below 8.
* LEVELS is 0 or above MAX_LEVELS, or ITERATIONS is 0.
* FLOW_PITCH is below 4 x WIDTH, or PYR_PITCH(l) is below 2 x W(l) for a
  level l below LEVELS.
* SOURCE_MEMORY is 1 and SRC_PITCH is below 2 x WIDTH.
* PRIOR_ENABLE is 1 and W(L-1) is above PRIOR_MAX_WIDTH, or PRIOR_PITCH is
  below 4 x W(L-1).
* Its geometry (WIDTH, HEIGHT, LEVELS) or pyramid layout (both pyramid bases,
  PYR_OFFSET and PYR_PITCH of the levels below LEVELS, PRIOR_OFFSET and
  PRIOR_PITCH) differs from that of a frame in flight or pending.

PRIOR_MAX_WIDTH is ceil(MAX_WIDTH / 2^(MAX_LEVELS-1)), the coarsest-level
width that the prior stores hold (240 in the default build). With
PRIOR_ENABLE set at 1920 pixels wide in the default build, LEVELS 4 is
accepted and LEVELS 1 to 3 are rejected. The limit also keeps the prior reads
within the band's read bandwidth at 2 us of memory latency. PRIOR_OFFSET and
PRIOR_PITCH belong to the layout whatever PRIOR_ENABLE is, so software that
does not use the prior map leaves them unchanged.

Overlap of DRAM regions and address wrap past 2^40 are not checked. They can
corrupt data but never stop the engine.

Schedule rate
~~~~~~~~~~~~~

LINE_CYCLES gives the back end's cost of one input line in cycles, taking
2^-l rows of level l per input row. With the slot length S and the slots
slots(l) of one level-l row as defined in doc/algorithm.rst (Back-end
schedule), the slots per row of the coarsest level are

  T = sum over l < L of slots(l) 2^(L-1-l)

and, with one maintenance cycle after every 16 slots,

  LINE_CYCLES = ceil((S T + ceil(T / 16)) / 2^(L-1)).

At 1920 x 1080, L = 4, W = 11, K = 1 and WARP_ROWS = 4, T is 20,400 slots
and LINE_CYCLES is 7810. With K = 1 the figure does not depend on the loop
latency. The stream sees no backpressure from the back end while LINE_CYCLES
is below the line period of the source and the vertical blanking is at least
16 line periods (Minimum vertical blanking), in which the back end absorbs the
start of each frame. Narrow frames can take more cycles per line than
LINE_CYCLES and then see backpressure (17 x 400 at L = 4, W = 11 and K = 1
takes about 86 cycles per line against 71).

Flow word and DRAM layout
-------------------------

Level sizes
~~~~~~~~~~~

Level l has width W(l) and height H(l), with W(0) = WIDTH, and
W(l+1) = ceil(W(l) / 2), H(l+1) = ceil(H(l) / 2). H(0) is HEIGHT for a
complete frame and the number of rows received (the padded row included) for
a truncated one. The same rule sizes the pyramid in DRAM, the I stores and
the schedule. Where a level-l row r needs coarse flow from level l+1, the rows
floor(r / 2) and ceil(r / 2) are used, each clamped to H(l+1) - 1.

Flow word
~~~~~~~~~

=====  =====  ==============================================================
Bits   Field  Meaning
=====  =====  ==============================================================
12:0   X      horizontal motion from the previous frame, signed, 1/32 px
23:13  Y      vertical motion from the previous frame, signed, 1/32 px
31:24  CONF   confidence, 0 for an invalid vector, at least 1 when valid
=====  =====  ==============================================================

X lies within +-127 px (+-4064) and Y within +-V_RANGE px. An invalid word
holds the rounded guess in X and Y. Every word of a frame without a usable
reference is 0x00000000. The word is defined bit-exactly in
doc/algorithm.rst.

Prior word
~~~~~~~~~~

A frame with PRIOR_ENABLE set writes one prior word for every pixel of its
coarsest level L-1. The word holds the final flow d of that pixel at level
L-1 as doc/algorithm.rst defines it, in 1/64 px of level L-1. This is the
displacement from the current frame to the previous one, so its sign is
opposite to that of the flow word, and it is not rounded. A pixel that is
invalid at level L-1 writes 0x00000000, whatever its guess was.

=====  =====  ==============================================================
Bits   Field  Meaning
=====  =====  ==============================================================
15:0   X      d.x, signed, 1/64 px of level L-1, within +-CX(L-1)
31:16  Y      d.y, signed, 1/64 px of level L-1, within +-CY(L-1)
=====  =====  ==============================================================

CX(l) = (127 x 64) >> l and CY(l) = (V_RANGE x 64) >> l are the clamps of
doc/algorithm.rst, so both fields fit in 16 bits at every level count. A
frame without a usable reference writes an all-zero map, because every pixel
is invalid.

Regions
~~~~~~~

All values are little endian. Buffer b of a frame is its frame number mod 2.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Region
     - Byte address of pixel (x, y)
     - Element
   * - pyramid, buffer b, level l
     - PYR_BASEb + PYR_OFFSET(l) + y PYR_PITCH(l) + 2 x
     - 16 bits, pixel in 11:0, bits 15:12 zero
   * - flow
     - FLOW_BASE + y FLOW_PITCH + 4 x
     - flow word
   * - source frame
     - SRC_BASE + y SRC_PITCH + 2 x
     - 16 bits, as on ``s_axis_tdata``
   * - prior map, buffer b, pixel (x, y) of level L-1
     - PYR_BASEb + PRIOR_OFFSET + y PRIOR_PITCH + 4 x
     - prior word

Level l of a buffer occupies PYR_PITCH(l) x H(l) bytes from its offset, with
H(l) from the configured HEIGHT, and the prior map PRIOR_PITCH x H(L-1)
bytes from PRIOR_OFFSET. Software places the levels, the prior map and the
two buffers so that they do not overlap. The flow region is written by every frame
and is not double buffered, so software that needs a whole frame longer than
about the frame's own latency changes FLOW_BASE between frames.

AXI master
----------

.. list-table::
   :header-rows: 1
   :widths: 14 6 20 24 36

   * - Client
     - ID
     - Bursts
     - Outstanding
     - Notes
   * - pyramid writes
     - 0
     - up to 256 B
     - 16 write bursts, shared with flow writes
     - one DRAM row per I row and level
   * - flow writes
     - 1
     - up to 256 B
     - shared, as above
     - one DRAM row per output row and per prior map row
   * - band reads
     - 2
     - 64 B (4 beats), 64-byte aligned
     - 16
     - J rows and prior map rows of the previous frame
   * - source reads
     - 3
     - up to 256 B
     - 8
     - memory-source mode only

A burst is outstanding from its address handshake until its write response or
its last read beat. A row write starts at its row address and is cut into
bursts that end at every 256-byte address boundary and at the row end, so no
burst crosses a 4 KB boundary. The strobes of the last beat cover only the
bytes of the row. Reads cover every 64-byte block that holds a byte of the row
(band reads one block per burst, source reads cut like writes) and may
therefore read up to 62 bytes past the row end, always inside the pitch. Write
data is issued in the order of the write addresses, never before its address,
and never interleaved.

The master holds ``m_axi_bready`` high outside reset. It issues a read only
when it has room for all of its beats, so ``m_axi_rready`` may fall for a few
cycles but never waits on another transaction. It accepts
responses in order within an ID and interleaved across IDs at any beat.
Arbitration among the clients is free within these limits. A flow row is
complete when every write response of the row has returned, and flow rows
complete in raster order. ROW_PROGRESS counts completed rows.

Two orderings are kept between pyramid writes and band reads of the same
DRAM row (see `Pyramid buffers`_), and one between prior map writes and
reads (see `Prior map`_). No other ordering between clients is kept, so
source frames must not overlap any region that the engine writes.

Frame lifecycle
---------------

Normal operation
~~~~~~~~~~~~~~~~

A frame passes through the front end (input, pyramid filter and pyramid
writes) and then the back end (flow, median, flow writes and
statistics). The front end may hold a frame while the back end finishes the
previous one, so two frames can be in flight.

In stream mode a beat with ``s_axis_tuser`` is a frame start when ENABLE is
1 and SOURCE_MEMORY is 0 as the front end takes it and no drain is in
progress, and it then also ends a drop. The start is taken in the cycle in
which the beat is accepted if the front end is idle. Otherwise the beat waits
in the input buffer and the start is taken when the front end becomes idle.
A frame's input ends with the WIDTH-th pixel of its last row, and the front
end is then idle. Pixels after it up to ``s_axis_tlast`` belong to that line,
and beats after that up to the next frame start are extra rows.

In memory-source mode a held START is taken when ENABLE and SOURCE_MEMORY are
1, the front end is idle, no frame is pending and no drain is in progress.
The earliest is the cycle after the CMD write. The stream port holds
``s_axis_tready`` low in memory-source mode, and the front end reads source
rows as fast as its stores accept them.

At a frame start:

1. The candidate configuration is the configuration registers as they stand
   at the start of that cycle, or, while CFG_HOLD is 1, the front copy (the
   configuration of the last accepted frame). After ``rst_n`` the front copy
   holds the reset values, so a start under CFG_HOLD before any accepted frame
   is rejected.
2. The candidate is checked (see `Configuration`_). A rejected start leaves
   the front copy and any pending frame unchanged, clears the reference flag,
   counts in FRAMES_REJECTED, sets INT_STATUS.INVALID_CONFIG, and drops stream
   input up to the next ``s_axis_tuser`` (or consumes the START).
3. An accepted start writes the candidate into the front copy, gives the frame
   the number NEXT_FRAME, counts in FRAMES_STARTED, records whether it has a
   usable reference, and drops a pending frame.

When the back end takes a frame it copies that frame's configuration from the
front copy into its back copy, so each unit works from the configuration of
the frame whose data it holds. A register write therefore reaches only frames
that start after it, and a frame uses either all of the old or all of the new
configuration. Software sets CFG_HOLD before changing several registers (for
example both halves of a 40-bit base) and clears it afterwards, so that a
frame start between two writes reuses the previous configuration.

A frame ends when its last flow row is complete and, with PRIOR_ENABLE set,
every write response of its prior map has returned, or when it is dropped or
aborted. Its outcome is recorded in LAST_FRAME and in one outcome counter. For
complete, truncated and no-reference frames the statistics are then replaced
and INT_STATUS.FRAME is set, in the same cycle, no later than 8,192 cycles
after the last write response. For an aborted frame INT_STATUS.FRAME is set
when the drain ends, or, for a frame that the back end still holds then, once
the back end has discarded it. Frames aborted together are recorded one per
cycle in the order of their numbers, so LAST_FRAME ends with the newest. A
frame that ends complete during the drain is recorded before them. A back-end
frame that is still waiting for the end of its interrupted input row when the
drain ends is recorded when that row has ended, and the frames behind it
follow. A dropped frame is recorded in the cycle in which it is dropped, unless
the back end's frame ends in that cycle. The ended frame is then recorded
first and the dropped frame in the next cycle. LAST_FRAME, the outcome counter
and INT_STATUS.FRAME change in the same cycle. Precedence when several
outcomes apply is aborted, dropped, truncated, no reference, complete, so a
truncated frame without a usable reference ends truncated.

Pending and dropped frames
~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame whose front end has ended while the back end still holds the previous
frame is pending. It moves to the back end when the back end becomes free.
An accepted stream frame start while a frame is pending drops the pending
frame: its outcome is dropped, it counts in FRAMES_DROPPED, INT_STATUS.DROPPED
is set, and the new frame takes its place without a usable reference. A
pending frame that was truncated also ends dropped, and INT_STATUS.TRUNCATED
is set at its cut. Band reads requested for a pending frame before it is
dropped may still be issued, and their data are discarded. A
rejected start does not drop it. Memory-source starts wait for the pending
frame instead, so memory-source frames are never dropped.

Reference validity
~~~~~~~~~~~~~~~~~~

The search image J of a frame is the pyramid of the frame before it. The
engine keeps a reference flag. It is set when an accepted frame's front end
ends with all its rows, and cleared by ``rst_n``, in every cycle in which
ENABLE is 0, by a truncation, an abort or AXI error, a dropped frame and a
rejected frame start. A truncation clears it at the cut, so that REF_VALID
reads 0 from the read that shows INT_STATUS.TRUNCATED. A frame has a usable reference when the flag is set at
its start and its geometry and pyramid layout equal those of the frame before
it. A frame without one issues no band reads, runs on the normal schedule,
writes every flow word as zero, and ends with outcome no reference (unless it
is truncated or aborted). The next frame after it has a usable reference
again if nothing else intervenes.

Prior map
~~~~~~~~~

With PRIOR_ENABLE set, a frame writes the final flow of its coarsest level
as its prior map into its own pyramid buffer, and the next frame can take
its coarsest-level guesses from that map instead of zero. Under steady
motion the coarsest level then starts each frame near the answer, so motion
beyond the capture range of the pyramid is tracked after the first frames.
doc/algorithm.rst (Prior flow) defines which frames use the map and how.

The engine keeps a prior flag beside the reference flag. An accepted frame
start sets it when the frame has PRIOR_ENABLE set and a usable reference, and
clears it otherwise. It is also cleared wherever the reference flag is
cleared. A frame uses the prior map exactly when the prior flag is set at its
start (before the start updates it), the frame has a usable reference, and
its own PRIOR_ENABLE is set. The decision is recorded in LAST_FRAME.PRIOR when
the frame ends.

Every frame with PRIOR_ENABLE set writes its map, H(L-1) rows of W(L-1)
words, whether or not it uses the map of the frame before. A frame without a
usable reference writes zeros, and a truncated frame writes the rows of its
own H(L-1). Prior rows go through the flow writes (AXI ID 1), in row order,
and are cut into bursts like flow rows. A frame that uses the
map reads the rows of the map of the frame before it, from that frame's
buffer, through the band reads (AXI ID 2, 64-byte bursts within the same 16
outstanding reads). It reads rows 0 to H(L-1) - 1 of its own level size, in
row order, from the cycle after the back end takes it. A frame that is cut
short can read up to 4 rows of the map past its own H(L-1) before the cut is
known, as its J reads can. Their words are discarded at the end of the frame.
A frame that does not use the map issues no prior reads.

Two rules order the map in DRAM:

* A prior read of row r is issued only after the write response of row r of
  the map being read has returned.
* Prior words are used only by the frame that they were read for. Words
  read for a frame that is dropped or aborted are discarded.

Prior writes never wait for a read of another frame. Frame N+2 writes its map
into the buffer that frame N+1 read, and its back end starts only after frame
N+1 has ended, by which time frame N+1 has taken every prior word.

An error response on a prior read or write aborts like any other AXI error,
with AXI_ERR_INFO.CLIENT 2 for a read and 1 for a write. The first frame
after the drain has no usable reference and the second runs without the map,
so the third is the first that can use a map again. The prior flow adds no interrupt.

Pyramid buffers
~~~~~~~~~~~~~~~

Frame N writes buffer N mod 2, which the back end of frame N-1 may still be
reading as J. Two interlocks order these accesses at any frame size and
blanking:

* A pyramid write of level-l row r waits until every back-end frame that reads
  the same buffer has received its reads of level-l row r, or has finished
  level l, or has no usable reference.
* A band read of level-l row r is issued only after the write response of
  that row has returned.

At 1920 x 1080 with the blanking below, neither interlock ever waits.

Line-store release
~~~~~~~~~~~~~~~~~~

An I store row is released for reuse only when no issued or future pixel
references it and the AXI master has accepted all of that row's pyramid write
data. A slow write path therefore fills the I stores, and ``s_axis_tready``
falls, instead of losing pyramid data.

Minimum vertical blanking
~~~~~~~~~~~~~~~~~~~~~~~~~

The targets (no stream backpressure and the latency of 96 line periods) hold
at 1920 x 1080, L = 4, W = 11, K = 1, line periods of 8,500 cycles and DRAM
latency random up to 2 us, for any height up to 1080, when the vertical
blanking is at least **16 line periods**. This is a specification figure, not
a measurement.

It follows from the ring depths. When frame N's last input row arrives, its
back end still holds the level-l I rows of its lookahead and window (75, 39,
21 and 12 rows for levels 0 to 3 against depths of 80, 48, 24 and 16), and
frame N+1 starts each level at the next multiple of 8, losing up to 7 rows.
Frame N's tail of about 64 line periods releases level-l rows at
70/64, 35/64, 17/64 and 9/64 rows per line period, while frame N+1 delivers a
level-l row every 2^l line periods, the first after about 0, 3, 7 and 15 line
periods. The worst level is 2 with 7 rows of padding, which needs about 8 line
periods of blanking before frame N+1's first level-2 row finds a free slot.
The figure is twice that estimate, to cover the uneven release under the
scheduling policy and the DRAM latency. The band prefill of frame N+1 follows
frame N's releases and completes before frame N+1's level-0 row 0 is ready, so
it adds nothing. Below the figure the stream may see backpressure, but every
word stays correct. The figure and both targets hold with PRIOR_ENABLE set,
whose reads and writes add under 8 MB/s each way at 1920 x 1080 and L = 4.

Commands
~~~~~~~~

START is held, one deep, when ENABLE and SOURCE_MEMORY are both 1 at the
write. A second START while one is held has no effect. A held start is
discarded by ABORT, by ``rst_n``, and when ENABLE or SOURCE_MEMORY is 0 while
the front end is idle.

ABORT, or an SLVERR or DECERR response, aborts. From the cycle in which it
takes effect no new AXI request is issued, every frame in flight (front,
pending and back) ends as aborted, and the reference flag is cleared. This
includes a frame that the back end has taken but not yet started, which
issues no reads or writes.
Outstanding transactions drain (DRAINING is 1) and their responses are
accepted and discarded. Stream input is dropped and counted as stray up to the
first ``s_axis_tuser`` accepted after the drain has ended, which starts the
next frame. This includes beats accepted before the abort and still in the
input buffer, and the lines that they end count in neither SHORT_LINES nor
LONG_LINES. In memory-source mode the next frame is the next START, which may
be written during the drain and is then taken when the drain ends. An ABORT
with no frame in flight ends no frame but otherwise acts as above.

An ABORT or error response during a drain joins that drain. It starts no
second drain, and the frames of the first abort keep their outcomes and are
still recorded when the drain ends. The back end discards every pixel of an
aborted frame that it holds, including tensors and divisions not yet used, so
the next frame starts from empty pipelines.

Errors and recovery
-------------------

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - Event
     - Outcome
     - Reported
     - Recovery
   * - Line shorter than WIDTH (``s_axis_tlast`` early)
     - Line padded with its last pixel
     - SHORT_LINES, INT LINE
     - None needed, the frame continues.
   * - Line longer than WIDTH
     - Pixels past WIDTH dropped up to ``s_axis_tlast``
     - LONG_LINES, INT LINE
     - None needed.
   * - ``s_axis_tuser`` before HEIGHT rows
     - The interrupted line is padded with its last pixel (no row is added if
       no pixel of it arrived). The frame ends with the rows received as
       outcome truncated, and its pyramid is not a usable reference.
     - FRAMES_TRUNCATED, INT TRUNCATED
     - The ``s_axis_tuser`` beat starts the next frame, which has no usable
       reference. The frame after it is normal.
   * - Frame start while a frame is pending
     - Pending frame dropped
     - FRAMES_DROPPED, INT DROPPED
     - New frame runs without a usable reference.
   * - Invalid configuration, or geometry or layout different from a frame in
       flight
     - Frame not started, stream input dropped to the next ``s_axis_tuser``
     - FRAMES_REJECTED, INT INVALID_CONFIG
     - A new geometry is accepted once no frame is in flight, without a usable
       reference.
   * - Rows beyond HEIGHT
     - Dropped up to the next ``s_axis_tuser``
     - EXTRA_ROWS, INT EXTRA_ROWS
     - None needed.
   * - Pixels outside a frame (before the first ``s_axis_tuser``, during a
       drop)
     - Dropped
     - STRAY_PIXELS, INT STRAY
     - The next ``s_axis_tuser`` starts a frame.
   * - SLVERR or DECERR on any response, prior map reads and writes
       included
     - Abort
     - AXI_ERR_*, INT AXI_ERROR, outcomes aborted
     - Drain, then the next ``s_axis_tuser`` or START. The next frame has no
       usable reference and starts from zero.
   * - ABORT command
     - Abort
     - outcomes aborted
     - As above.

A frame has at least one row once its ``s_axis_tuser`` beat has been taken, so
there is no empty frame. A beat with ``s_axis_tuser`` followed at once by
another gives a truncated frame of one row, padded from its single pixel.
A start beat that also carries ``s_axis_tlast`` ends a first line of one
pixel, which counts as a short line when WIDTH is above 1. An
``s_axis_tuser`` beat in place of the last pixel of the last row truncates the
frame, although the padded row completes HEIGHT rows. While ENABLE is 0 the stream port accepts and drops beats without
counting them.

Resets
------

Each reset pin drives its own three-stage synchronizer. Assertion is
asynchronous: when the pin falls, the internal reset asserts at once and clears
every flop of its domain, whether the clock is running or stopped. Release is
synchronous. Let R1, R2 and R3 be the first three rising edges of ``clk`` at
which the pin is sampled high. The internal reset releases at R3, and the
ports behind it can complete a transfer from R4 on, apart from the stream
port, which first takes the source select at R4 and opens at R5. If the pin rises close to
an edge, that edge or the next one can be R1.

The pin must stay low for at least one clock period (1.74 ns at the target),
with the clock running or stopped. There is no minimum in clock cycles. The pin
may rise again before the clock starts, and the domain then releases at the
third edge after the clock has started. Both pins can be asserted and
released in any order and at any time relative to each other.

Every handshake output is driven low by a flop that the internal reset clears,
so it falls with the pin and needs no clock edge. No output depends on a pin
through any other path.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Output
     - Low while the internal reset of
     - First edge of a transfer after release
   * - ``s_axis_tready``
     - ``rst_n``
     - R5 of ``rst_n`` in stream mode, whatever ENABLE (beats are accepted and
       dropped while it is 0)
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``
     - ``rst_n``
     - R4 of ``rst_n``, once a frame has issued a request
   * - ``m_axi_bready``, ``m_axi_rready``
     - ``rst_n``
     - R4 of ``rst_n``
   * - ``pready``
     - ``rst_n`` or ``presetn``
     - R4 of the later of the two releases
   * - ``irq_frame``, ``irq_row``, ``irq_error``
     - ``presetn``
     - Not a transfer. INT_STATUS and INT_ENABLE are 0 after ``presetn``, so
       an interrupt rises only after an event is recorded with its enable set

While ``rst_n`` is low the other AXI outputs (address, ID, length, data and
strobes) may take any value and must be ignored. ``prdata`` and ``pslverr``
are low whenever ``pready`` is low.

What each reset clears
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Reset
     - Cleared
     - Kept
   * - ``rst_n`` alone
     - Every frame in flight or pending (no outcome, no interrupt, no count),
       the front and back configuration copies, a held start and an abort not
       yet taken, the reference and prior flags, the frame number (restarts at 0), ring
       and AXI state, and the engine-state registers (STATUS, ROW_PROGRESS,
       LINE_CYCLES, BP_CYCLES).
     - Every register of the register file: configuration, CTRL, INT_STATUS,
       INT_ENABLE, counters, error capture, LAST_FRAME and statistics. The
       interrupt outputs keep following INT_STATUS and INT_ENABLE.
   * - ``presetn`` alone
     - Every register of the register file (CTRL returns to 0, so no new frame
       starts), interrupt status and enables, counters, error capture,
       LAST_FRAME and statistics, every event that occurs while it is asserted,
       and in the engine a held start and an abort not yet taken.
     - Frames in flight, which finish on their own configuration copies with
       their AXI traffic and stream input. Their later events are recorded in
       the reset registers.

Both pins together clear everything in both rows.

Transfers in flight
~~~~~~~~~~~~~~~~~~~

Bursts outstanding when ``rst_n`` falls are abandoned. From the pin's fall the
master presents no address or write data and accepts no write response or
read beat, and after the release it keeps no record of them. An address or
write beat that was presented but not accepted is withdrawn, and a write burst
whose data were only partly transferred is cut short. A write burst whose
response was not accepted may have changed memory wholly, in part or not at
all, and read data not accepted are lost. Because AXI cannot cancel a
transaction, ``rst_n`` must be applied together with the reset of the
interconnect and memory behind the master, so that no response to a burst
issued before the reset reaches the master after the release. The engine does
not filter such a response, and the behaviour after one is undefined. The
first frame after ``rst_n`` has no usable reference.

A stream beat is accepted only at an edge at which ``s_axis_tready`` is high,
and the frame that it belongs to is lost with the engine state when
``rst_n`` falls. The stream source may keep presenting beats while the pin is
low. The first frame accepted after the release is frame 0.

An APB access in progress when either pin falls waits with ``pready`` low and
completes after both releases. A write to CTRL, INT_ENABLE or a configuration
register is applied at every edge of the wait at which the register file is out
of reset, so the engine can see it from its own release, before the access
completes. A CMD write and a write-1-to-clear take effect, and a read samples
the registers, only in the completing cycle, so a read returns the values after
both resets. The APB
master sees ``pready`` fall at the pin's fall, which is asynchronous to the
clock. If the pin falls close to the edge at which the master samples a high
``pready``, the master may take the access as completed, and the access then
has the effect it would have had in the cycle before the reset.

A ``presetn`` alone leaves the AXI master and the stream port running. Frames
in flight keep their bursts, finish on their own configuration copies and
write every flow word. Their ends are recorded in the registers that the
reset cleared. Because CTRL returns to 0, the next ``s_axis_tuser`` starts no
frame, and its beats are accepted and dropped without being counted.

Crossings between the two domains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Because assertion is asynchronous, the signals that pass between the register
file and the engine can change between two clock edges when one domain
resets. The design handles the two directions as follows.

Events and status reach the register file through one register stage of the
register-file domain, which takes an event only while the engine is out of
reset. Every record (INT_STATUS, the counters, LAST_FRAME, error capture and
the statistics) changes one cycle after the engine's event, from that stage.
The records of a frame start (FRAMES_STARTED, FRAMES_REJECTED, a frame dropped
at that start, INT_STATUS.INVALID_CONFIG and DROPPED) change one cycle later
still, with the STATUS fields of the start. A dropped frame whose record meets
the back end's frame end is recorded one cycle after them (Frame end).
An event in the cycle in which ``rst_n`` falls is either recorded or lost.
When it is recorded, each counter and status bit takes it exactly once, but a
frame number, error address or statistics word recorded with it may hold zeros
in place of some of its bits. In simulation, an event presented at an edge
before the pin's fall is recorded and one presented after the fall is lost.

The engine takes START and ABORT through flops that either reset clears. It
reads CTRL (ENABLE, SOURCE_MEMORY and CFG_HOLD) in every cycle, and the
configuration registers only at an accepted frame start. These change at the
fall of ``presetn``. Software must therefore clear CTRL before applying
``presetn`` alone while the engine is running. With CTRL at 0 no frame start
can be accepted and no command changes when the pin falls. If CTRL is not 0,
a frame start, a change of ENABLE or SOURCE_MEMORY, or an ABORT write that
completes in the cycle in which the pin falls can be taken in part, for example
with a configuration that mixes programmed and reset values. In simulation the engine sees CTRL and the configuration at their
reset values from the pin's fall.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB write to a configuration register in the cycle of a frame start
     - The copy takes the value before the write.
   * - CTRL write (ENABLE, SOURCE_MEMORY, CFG_HOLD) in the cycle of a frame
       start
     - The frame start sees the value before the write.
   * - Frame start between two writes of one 40-bit base
     - With CFG_HOLD set the frame reuses the previous configuration. Without
       it the frame may run on the new low half and the old high half.
   * - W1C of an INT_STATUS bit in the cycle its event occurs
     - The bit is 1 afterwards. The event is not lost.
   * - W1C of AXI_ERR_INFO.VALID in the cycle of a new error
     - The new error is captured and VALID stays 1.
   * - Two error responses in one cycle (B and R)
     - The write response is captured. COUNT increases by two.
   * - APB read in the cycle a hardware update of the same register occurs
     - The read returns the old value.
   * - START while the front end is busy or a frame is pending
     - Held and taken when both are clear.
   * - START while a start is held
     - No effect.
   * - START and ABORT in one write
     - The abort takes effect and the start is held until the drain ends.
   * - ABORT in the cycle a frame's last flow write response is accepted, or
       later while its statistics are still being computed
     - That frame ends complete with its statistics, possibly during the
       drain. Every other frame in flight ends aborted.
   * - ABORT and an AXI error response in one cycle
     - One abort. The error is captured.
   * - ABORT in the cycle an ``s_axis_tuser`` beat is accepted
     - The beat is dropped as stray input.
   * - Stream frame start while a frame is pending
     - The pending frame is dropped.
   * - Frame start while the front end is busy (``s_axis_tuser`` early)
     - The current frame is truncated. The start waits for the front end.
   * - Back end takes a frame in the cycle of a new frame start
     - The back copy takes the front copy as it was before the new start.
   * - ROW and FRAME events of one frame
     - FRAME follows the last ROW event of the frame.
   * - Pyramid write and band read of the same DRAM row
     - Ordered by the interlocks.
   * - Prior write of frame N and prior read of frame N+1 of the same row
     - The read is issued after the write response has returned.
   * - Prior write of frame N+2 into the buffer that frame N+1 read
     - Ordered by the back end, which takes frame N+2 after frame N+1 has
       ended.
   * - Requests of different AXI clients
     - Free, within the outstanding limits.
   * - ``rst_n`` or ``presetn`` during an APB access
     - The access waits with ``pready`` low and completes after both internal
       resets have released (see `Transfers in flight`_).
