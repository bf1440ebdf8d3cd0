Architecture
============

Dittander-OFA matches every pixel of the current frame against the pyramid of
the previous frame, which the engine itself wrote to DRAM one frame earlier.
A front end accepts the luma stream, filters it into a pyramid, keeps the rows
that the back end will need in on-chip line stores and writes the pyramid to
one of two DRAM buffers. A back end runs a wavefront over all levels from the
coarsest to level 0, solving one pixel-iteration per slot against rows of the
previous pyramid that it prefetches into row bands, and writes one 32-bit flow
word per level-0 pixel. The design has one clock at 575 MHz. Every scheduling
decision depends on input timing, DRAM timing and configuration, and never on
pixel values, so with a fixed DRAM latency the completion cycle of each output
row is the same for any image.

The arithmetic is defined bit-exactly in doc/algorithm.rst. Ports, registers,
the frame lifecycle and error handling are defined in doc/interface.rst.

Units
-----

``dof_top`` holds the ten units below and nothing else. Shared parameters,
the configuration struct ``dof_cfg_t`` and the structs passed between units are
in ``dof_pkg``. FIFOs, skid buffers, arbiters, the RAM wrapper ``dof_ram``,
the reset synchronizer ``dof_reset_sync`` and the banked store
``dof_line_store`` are generic blocks that take their payload structs as type
parameters.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Function
     - Storage
   * - dof_csr
     - APB4 slave, register file, frame-start copy into ``dof_cfg_t``,
       interrupts, counters and statistics readout
     - register file, front and back configuration copies
   * - dof_ingest
     - stream checks and recovery, memory-source reads, 8- or 12-bit input
       to 12-bit pixels, frame and line events
     - one-line input buffer
   * - dof_pyr
     - 5x5 binomial filter and 2:1 decimation per level, I rows of every
       level, pyramid row writes
     - I stores
   * - dof_grad
     - central-difference Ix and Iy, running sums of Gxx, Gxy and Gyy,
       determinant, trace and confidence
     - Ix/Iy stores, column sums
   * - dof_band
     - J prefetch per level into row bands, fill and release bookkeeping,
       prior map reads forwarded to dof_sched
     - J stores, fill buffer
   * - dof_warp
     - template reads of I, Ix and Iy, bilinear J reads at 1/64 px for
       WARP_ROWS window rows by 11 lanes per cycle, It and the b sums
     - none
   * - dof_solve
     - G side (normalization, determinant, reciprocal) ahead of the loop, b
       side and flow update in the loop, clamps, singular and low-confidence
       pixels
     - divider bank
   * - dof_sched
     - wavefront over all levels, group issue, pixel contexts, 2x upsampling
       of coarse flow as the guess, prior map as the coarsest guess, row
       release for every store
     - pixel contexts, coarse flow stores, prior store
   * - dof_post
     - optional 3x3 component median, word packing, valid count and 8x8 tile
       means, prior map rows
     - median rows, flow row buffers, prior row buffers
   * - dof_axi
     - the AXI4 master, arbitration of the four clients, per-row write
       completion, error capture and abort
     - outstanding-transaction trackers

Resets
------

Each reset pin has its own ``dof_reset_sync`` in dof_top. dof_csr keeps a copy
of the last stage of the ``presetn`` synchronizer, cleared by the pin and
loaded from the stage before it, so that the APB port enable that gates the
ABORT write to dof_ingest comes from a flop of that unit. The pin clears the
synchronizer's three flops at once, so the internal reset asserts as the pin
falls, with or without the clock, and releases at the third edge that samples
the pin high. The stream and AXI handshakes are gated by the last flop of the
``rst_n`` synchronizer, and ``pready`` by the last flops of both, so every
handshake output falls with its pin.

Because either domain can reset between two clock edges, dof_csr keeps the
crossing between them safe in two ways. Engine events and their data, the
statistics tiles included, enter the register file through one register stage of the register-file domain, which
takes nothing while the engine is in reset, so every record is updated from
flops of its own domain one cycle after the event. The engine takes START and
ABORT through flops that either reset clears. The configuration registers and
CTRL cross into the engine without a stage, which is why software clears CTRL
before applying ``presetn`` alone (doc/interface.rst, Resets).

Data flow
---------

::

   stream ─► ingest ─► pyr ─► I stores ─────────────► warp ◄─ band ◄─ J rows
               ▲        └─► pyramid rows ─► axi ─► DRAM ─────────────────┘
   source rows (memory mode) ◄──────────── axi
                sched ─► grad ─► G, det, confidence ─► solve ◄─ b ◄─ warp
                  ▲                                      │
                  └────── updated flow ◄─────────────────┘
                  └────── level-0 results ─► post ─► flow rows ─► axi
   APB ◄─► csr ─► configuration to every unit, events and counters back

The path from issue through warp and solve back to sched has a fixed latency
and never stalls. Flow control happens only at issue, where sched issues a
group only when every input that it needs is present and an output credit is
free. Transfers between the front end, the back end and dof_axi use
valid/ready with skid buffers.

Ports between units
~~~~~~~~~~~~~~~~~~~

The unit layouts give each side of a boundary half of the clock period, so no
output of a unit may depend combinationally on an input of the same unit.
Three kinds of path are left because the interface requires them. The APB
outputs of dof_csr answer the access in its own cycle. An ABORT write reaches
dof_ingest in its access cycle, so that a start beat accepted in that cycle is
dropped as stray input. Every handshake output falls with the last flop of its
reset synchronizer. The handshakes below were registered for this, and their
timing is part of the design.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Handshake
     - Timing
   * - Frame start (dof_ingest, dof_csr)
     - dof_ingest sends the request one cycle after the start, and dof_csr
       answers one cycle after the request. dof_csr registers the candidate
       configuration and its check in every cycle, so the frame takes the
       registers and busy flags of its start cycle. The front copy is written
       at the edge before the accept. The scheduler tags the frame with the
       reference and prior flags of the cycle after the start, as an accept in
       the start cycle would, and a clear in between still clears the prior
       flag. An abort while a start waits for its answer is kept, and the
       frame then ends aborted.
   * - Drop (dof_sched to dof_band and dof_csr)
     - The queue drops the pending frame in the cycle of the accept. The back
       end takes no frame in the cycle of the request, so a frame pending at
       the start is still pending at the accept. The band and the record see
       the drop one cycle later, and a record that meets a frame end waits one
       more cycle.
   * - Frame offer (dof_sched to dof_band)
     - A frame still on offer when it is dropped or aborted is withdrawn by
       the scheduler after that cycle. The band drops it without taking it, and
       its ready depends on its own entries only.
   * - Abort at the group, tensor, flow row, band read and prior ports
     - The ports stay open in the first cycle of an abort. A transfer in that
       cycle is dropped by both sides, and the halted AXI master drops the
       requests and beats that it takes.
   * - Band read responses (dof_axi to dof_band)
     - The ready depends on room in the fill buffer only. Prior beats wait
       with the J beats.
   * - Written flag (dof_sched to dof_post)
     - One cycle late. dof_post flushes the statistics of an aborted frame from
       the cycle after the abort.
   * - Frame end (dof_sched to dof_csr)
     - dof_csr forms the statistics event from the scheduler's frame end and
       its aborted flag, so the event keeps the cycle of the frame end record.
   * - Engine state (STATUS, LINE_CYCLES)
     - dof_csr shows the engine state one cycle late, and DROPPING two cycles
       late, because dof_ingest registers it as well. The drain of an ABORT
       shows from the write, but the scheduler sees it only through the halt
       of dof_axi, two cycles later. dof_csr therefore masks PENDING from
       the first read that shows a drain until its copy of the scheduler's
       pending flag has fallen, and a take that the scheduler makes in the
       cycle after the write does not move ROW_PROGRESS.

Frames and configuration
------------------------

The front end (ingest, pyr, pyramid writes) can hold one frame while the back
end (grad, band, warp, solve, sched, post, flow writes) finishes the previous
one. This is the normal case at 1080p60, because the back end ends a frame
about 63 line periods after its last input row and the vertical blanking is
45 lines. dof_csr copies the registers into the front configuration at each
frame start, and the back end copies the front configuration when it takes the
frame, so every unit works from the configuration of the frame whose data it
holds. The rules for CFG_HOLD, pending and dropped frames, reference validity
and the two pyramid-buffer interlocks are given in doc/interface.rst.

Frame N writes its pyramid into buffer N mod 2 and serves as J for frame N+1.
The first interlock holds a pyramid write of frame N+1 until frame N's band
has fetched the old contents of that row. The second holds a band read until
the write response of its row has returned. A frame without a usable
reference marks its J rows resident without reading them and reports them to
the first interlock as fetched, so nothing waits on rows that were never
written.

Pyr tags every row completion with the number of its frame, taken from the
entry of its write tracker. A frame cut short in the tail of the previous one
can start a third pyramid before the oldest has received all its write
responses, so the band keeps only the last completed row and frame per level.
A row is written when it belongs to an older pyramid or lies at or above that
row of the same pyramid.

Any number of frames can start and be dropped while one frame stays in the
back end, so no unit tells frames apart by a tag only a few frames wide. The
band marks the reads in flight of a dropped or retired entry as dead where
they wait, in its read queue and its fill buffer, so a frame that takes the
same sequence number never receives their beats. It reports a dropped frame to
the first interlock once the frame at its receive cursor has received its
rows, whether or not the dropped frame's entry was ever ready. dof_grad keeps
the bases of the last two frames that dof_pyr announced and copies the one of
the frame that the back end takes. The scheduler releases the I rows of a
dropped frame at its drop. For every level that the back-end frame has
finished or does not use, and for every level while no frame runs, the I
release point moves up to the base of the oldest frame queued for the back
end, or to the rows that dof_pyr has finished when none is queued.

Schedule
--------

A slot is one pixel-iteration and lasts S = max(2, ceil(W / WARP_ROWS))
cycles, 3 cycles at W = 11 and WARP_ROWS = 4. Sched issues groups of up to 16
consecutive pixels of one row of one level. It issues iteration 1 of each
pixel of the group, then iteration 2, up to K, so that the pixels of a group
cover each other's loop latency. One maintenance cycle follows every 16 slots,
and in it the warp reads no store.

The iteration loop runs from the start of a slot to the first slot start at
which the updated flow can be issued. The warp delivers the mismatch
WARP_LATENCY cycles after the last cycle of the slot, the b side of the solver
delivers the update SOLVE_B_LATENCY cycles after the mismatch, and sched needs
its own two stages (the context write and the issue register) before it can
issue the pixel again. With the figures below the loop is S + 34 cycles.

.. list-table::
   :header-rows: 1
   :widths: 24 14 36 26

   * - Latency
     - Cycles
     - Counted
     - Checked by
   * - STORE_READ_LATENCY (``dof_pkg``)
     - 3
     - from an accepted window or word request to its data
     - line_store_random
   * - TEMPLATE_READ_LATENCY (``dof_pkg``)
     - 4
     - from a window request at dof_pyr or dof_grad to its data
     - assertions of dof_warp, dof_pyr and dof_grad
   * - WARP_LATENCY (``dof_warp``)
     - 21, 20, 19 at WARP_ROWS 4, 2, 1
     - from the last cycle of a slot to the mismatch
     - warp_rows4, warp_rows2, warp_rows1
   * - SOLVE_B_LATENCY (``dof_solve``)
     - 12
     - from the mismatch to the update
     - every solve test
   * - SOLVE_G_LATENCY (``dof_solve``)
     - 23
     - from an accepted tensor until a mismatch of its context may arrive
     -
   * - SCHED_STAGES (``dof_sched``)
     - 2
     - from the update to the next issue of its context
     -

Sched uses a WARP_LATENCY of 21 in every build, so at WARP_ROWS 2 and 1 the
loop holds one or two cycles of margin. Every pass of a group but the last
occupies P = max(16, ceil((S + 34) / S)) slots, and the slots beyond the
group's pixels are left idle, as doc/algorithm.rst defines. The loop therefore
fits in a 16-slot pass with 3-cycle slots and needs two extra slots per pass
with 2-cycle slots. The short group at a row end keeps the same pass length,
so at K > 1 a group of 9 pixels with 3-cycle slots takes 16 slots per pass
although its loop would fit in 13.

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 14 36

   * - Window, WARP_ROWS = 4
     - S
     - Loop
     - P
     - Pass of a full group, K > 1
   * - W = 11 or 9
     - 3
     - 37 cycles, 13 slots
     - 16
     - fits in 13 of 16 slots (39 of 48 cycles)
   * - W = 7 or 5
     - 2
     - 36 cycles, 18 slots
     - 18
     - does not fit, so the pass takes 18 slots with two idle

These figures follow from the latencies above through the ``LOOP_SLOTS`` and
``PASS_SLOTS`` tables of ``dof_sched``. The sched tests with K > 1 (sched_64x16_l1_w11_k2,
sched_64x16_l2_w7_k3 and sched_64x16_l1_w5_k3 among them) answer every issue
through stand-ins at exactly these latencies and fail if a pixel is issued
before its update or with a stale flow. sched_rate_128x64_l3_w5_k2 checks
LINE_CYCLES and the length of a W = 5, K = 2 frame with P = 18. The real warp
and solver close the loop only in the top-level tests, which run K > 1 at
W = 11 (top_flow_l4_w11_k3 and top_checkerboard), W = 9
(top_statistics_rotate) and W = 7 (top_statistics_median). The resulting rate
is the LINE_CYCLES figure of doc/interface.rst, 7810 cycles at 1920 x 1080,
L = 4, W = 11 and K = 1, which every sched test of the default build checks.

Pixel contexts are taken from a ring of 32. Each group takes the next n
contexts in the order in which dof_grad accepts groups, so pixel i of a group
whose first context is b owns context (b + i) mod 32. A context is therefore
taken again 32 pixels after it was last taken, whatever the length of the
groups between, and the group after a short group does not wait for the
contexts of the group two before it. dof_grad delivers tensors in the same
order, and dof_solve names each tensor by its own count of accepted tensors,
which matches the ring. Both counts restart at an abort, and neither counts a
group or tensor passed in the abort cycle (`Ports between units`_). The pixel of each context (level,
row and column) is written at its first issue and read back at its updates.

A group starts once its first context has no update outstanding, the G side
of its first pixel is solved and its first coarse guess is written. Every
further pixel waits in its first pass, with its slot left idle, until its own
context has no update outstanding and its own G side is solved. The coarse
build writes one guess a cycle and the issue reads at most one a slot, so
the rest of the guesses stay ahead of the issue.

A context is owned from the acceptance of its tensor until the update of its
last iteration, or until an abort that finds no issue of it in flight. A tensor
for an owned context waits at the input, and context_ready rises only with the
reciprocal write, so sched cannot issue a pixel whose reciprocal is missing. The
b side reads the context table only at a mismatch, and the context is released
12 cycles later with the update, so no read follows a release. The assertion
a_bside_reads_owner checks at every mismatch that the context is owned, that its
G-side fields and its reciprocal were written since its last release by the
tensor accepted into it last, and that the first issue of the pixel came after
that tensor.

Sched announces groups to dof_grad up to eight ahead of the issuing group,
so the tensors and G side of the next groups are solved while the current
group issues. A group takes about 90 cycles from its announcement to its
first solved tensor, which eight groups of a narrow frame cover and four did
not (a level-0 row of 17 pixels is a group of 16 and a group of 1). The coarse guesses of the next two groups are built ahead, each
into one of four guess buffers taken in turn, so the buffer of a group being
built is never the one that the current group reads. Building only the next
group cost the group after every short group (the last group of a row) up to
three idle slots, because its build could start only when that short group
started. The
lookahead relies on dof_grad passing a column sum on only once its Ix/Iy word
is in the store (see Storage). Without that hold the warp read unknown Ix/Iy
words and the top level wrote wrong flow words of translate_160x90_l4.

When no row is ready and fewer than four groups wait in the issue queue, the
ready unit chooses an early row, whose coarse rows are chosen but not yet
complete, and the coarse build of its groups waits for those rows. dof_grad then runs a row's pass, and the preload passes of a
level's first row, while the coarse rows above it issue. Without it the first
row of each level at a frame start waited for the coarser row, then for the
preload and for its first tensor, one level after the other. With a longer
queue an early row is not taken, because it would hold up the rows behind it
at the head of the queue while its coarse rows finish (top_line_rate_w11_k3
ran at 1,990.6 cycles per line against 1,974 when early rows were taken with
any queue).

A level-0 row takes its flow row buffer at its first slot. The ready unit may
choose a level-0 row up to two rows ahead of the buffers (FLOW_GRANT_ROWS) when
no other row is ready, so that its first tensors are solved while the rows
before it finish. Such a row then waits at the head of the issue queue until
post frees a buffer.

The tests ``sched_line_rate_*`` and ``top_line_rate_*`` compare the cycles
per input line with LINE_CYCLES at W = 5, 7, 9 and 11 and K = 1 to 3. The
sched tests take each frame from its first issue to its last level-0 row and
allow 1 % above LINE_CYCLES plus 200 cycles per frame. The top-level tests
take the middle rows of the frame and allow 1 %. The figures below were
measured by ``make test`` under Verilator (sched tests) and in the simulator
(top-level tests), with one figure per frame where the test runs two frames
that differ.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Cycles per input line
     - LINE_CYCLES
     - Result
   * - sched_line_rate_128x96_l3_w5_k1
     - 347.1, 347.6
     - 347
     - pass
   * - sched_line_rate_120x96_l4_w7_k1
     - 331.1, 330.6
     - 329
     - pass
   * - sched_line_rate_120x96_l2_w9_k1
     - 459.7
     - 460
     - pass
   * - sched_line_rate_128x96_l4_w11_k1
     - 523.5, 522.5
     - 521
     - pass
   * - sched_line_rate_120x96_l4_w5_k2
     - 724.0, 725.0
     - 724
     - pass
   * - sched_line_rate_128x96_l3_w7_k2
     - 736.7
     - 737
     - pass
   * - sched_line_rate_128x96_l3_w9_k2
     - 1029.3
     - 1029
     - pass
   * - sched_line_rate_120x96_l2_w11_k2
     - 949.7
     - 950
     - pass
   * - sched_line_rate_128x96_l2_w5_k3
     - 1072.8
     - 1073
     - pass
   * - sched_line_rate_120x96_l1_w7_k3
     - 841.8
     - 842
     - pass
   * - sched_line_rate_120x96_l4_w9_k3
     - 1530.2, 1531.2
     - 1530
     - pass
   * - sched_line_rate_128x96_l3_w11_k3
     - 1543.8
     - 1544
     - pass
   * - top_line_rate_w5_k1
     - 258.3
     - 260
     - pass
   * - top_line_rate_w5_k3
     - 847.7
     - 854
     - pass
   * - top_line_rate_w7_k2
     - 553.0
     - 557
     - pass
   * - top_line_rate_w9_k1
     - 652.3
     - 651
     - pass
   * - top_line_rate_w9_k2
     - 772.5
     - 778
     - pass
   * - top_line_rate_w11_k1
     - 383.6
     - 386
     - pass
   * - top_line_rate_w11_k3
     - 1967.3
     - 1974
     - pass

Before the ring of contexts, the first group after a short group reused the
contexts of the group before the short one only 16 + n slots after their
issue and waited for its last update and the G side of its new tensor, and
the guesses of the group after a short group were ready only after a build
of 16 pixels. Those waits made sched_line_rate_120x96_l4_w7_k1 (344.0 to
345.3 cycles per line), top_line_rate_w5_k1 (266.1) and top_line_rate_w9_k1
(657.8) miss their allowance.

Narrow frames at four levels are where the back end comes closest to the
stream, because every row is short against the fixed latencies of the issue
side. At a frame start the first row of each level used to wait for the
coarser row above it to complete, then for dof_grad's preload passes of its
level (``2 h W_l`` cycles) and for its first tensor, one level after the
other, so the first level-0 slot of a 17 x 96 frame came 879 cycles after the
back end took the frame. With early rows it comes 515 cycles after, because
the first rows of all four levels reach dof_grad at once. In the rest of the
frame a group takes about 90 cycles from its announcement to its first solved
tensor, which four queued groups of a 17-pixel frame did not cover and eight
do. The statistics are passed on 20 cycles after the last word (see
Statistics), so a frame ends about 80 cycles after its last slot.

The stream rate tests stream frames 1 and 2 at LINE_CYCLES plus 1 % with 16
line periods of vertical blanking and check that the worst row latency does
not grow from frame 1 to frame 2 by more than half a line period. The figures
below were measured in the simulator at a fixed memory latency of 20 cycles
(param_width320_stream_rate_17x96 at a random latency of 20 to 120 cycles).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Test
     - LINE_CYCLES
     - Line period
     - Worst row latency, frames 1 and 2 (line periods)
   * - top_stream_rate_17x96_l4_w11_k1
     - 71
     - 72
     - 82.89, 81.64
   * - top_stream_rate_32x96_l4_w11_k1
     - 131
     - 133
     - 76.83, 76.32
   * - param_width320_stream_rate_17x96
     - 71
     - 72
     - 84.49, 85.38 (fails)

A 17 x 96 frame takes the back end about 8,024 cycles against the 8,064
cycles between frame starts, so it keeps pace with little to spare. A shift of
a few cycles in the frame start, such as the two cycles of the registered
frame start handshake, is enough to make the worst row latency of the
MAX_WIDTH 320 build grow by about one line period a frame. In
top_hunt_narrow_rate (17 x 512, line period 104) the worst row latency is
74.49 and 74.33 line periods in its two frames.

Taller narrow frames do not keep pace. At a line period of LINE_CYCLES plus
1 % and 16 line periods of blanking, a 17 x 400 frame takes the back end
34,551 cycles (about 86 cycles per input line against a LINE_CYCLES of 71),
and a 24 x 300 frame takes 33,854 (about 113 against 98), so the worst row
latency grows from frame to frame. Most of the idle slots are rows waiting at
the head of the issue queue for their coarse rows, which the policy chooses
just before the first level-0 row that reads them and which the coarse flow
store holds four rows ahead at most, and the rest are waits for a first tensor
or guess. A copy with eight coarse rows per level ran the 24 x 300 frame
slower, and one with the keys of coarse rows lowered by 4 or 8 rows per level
removed a fifth of those waits at most. The 96-row tests pass because their
16 line periods of vertical blanking, a sixth of the frame, absorb the idle
slots.

The group table gives every cycle of a slot WARP_ROWS + 1 window rows. Where
the slot covers more rows than the window (W = 5, 7 and 9 at WARP_ROWS 4),
the entries past the last window row repeat that row, because the rows below
it may not have arrived and the warp reads every entry.

Level l row r is ready when:

* I rows up to r + h + 1 of level l are present (h = (W - 1) / 2, clamped to
  the last row of the level)
* for l < L - 1, the coarse flow of level l+1 rows floor(r / 2) and
  ceil(r / 2), clamped to the last row, is complete
* J rows r - ceil(V(l)) - h to r + ceil(V(l)) + h + 1 of level l are
  resident, with V(l) = V_RANGE 2^-l and the row numbers clamped to the level
* for l >= 1 the coarse flow store of level l has a free row, and for l = 0
  fewer than two level-0 rows are chosen and not yet freed by post (four when
  no other row is ready)

At W = 11 and L = 4 a level-0 row y is ready once input row y + 69 has
arrived. Among the ready rows sched takes the one whose earliest dependent
level-0 row (r 2^l for level l row r) is oldest, the coarser level first on a
tie. A finished level-0 pixel goes to dof_post and a finished coarse pixel to
the coarse flow store of its level.

Rows of every store are released only by sched, once no issued or future
pixel of the frame references them. An I row is also kept until dof_axi has
accepted all of its pyramid write data, so that a slow write path fills the I
stores and stops the stream instead of losing pyramid rows.

Storage
-------

The warp reads three kinds of store (I, Ix/Iy and J), which share one
organization in ``dof_line_store``. Each kind is one set of 16 single-port
banks, selected by the row mod 8 and the parity of a 16-pixel word. A window
read of up to WARP_ROWS + 1 consecutive rows by 12 consecutive pixels touches
each bank at most once, so it takes one cycle without conflict. All levels
share the banks of a kind, each level in its own address region, because the
warp reads one level per cycle. This keeps small levels in macros rather than
flops.

Each level's region is a ring of rows addressed by a row counter that runs on
across frames. A frame starts each level at the next multiple of 8, so the
bank of a row is always its row number mod 8. A row is written only into a
slot that sched has released, so frame N+1 never overwrites a row that frame
N still reads.

The window port has priority. I and Ix/Iy are read at addresses fixed by
pixel position, so their writes and the word reads of pyr and grad use the
bank cycles that the window port leaves. A bank can stay busy until the next
maintenance cycle, for example at the last rows of a level, where the clamped
rows of a window read the same row in every cycle of the slot. For this reason
dof_grad passes a column sum on to its window sums only once the Ix/Iy word
that holds the column has been written, so no tensor reaches the solver before
the gradients that the warp reads for it. Its column FIFO holds two words of
columns (32) to keep the column pass from stalling on the columns that wait at
the start of every row. J fills are written only in cycles in which the warp requests no J
window, so their timing never depends on which J rows the flow selects.

Each store has numbered word ports behind the window port. A word port is
accepted only in a cycle in which its bank is used neither by the window port
nor by a lower-numbered word port, so the port number is its priority. Both
the window port and the word ports return read data STORE_READ_LATENCY (3)
cycles after acceptance.

dof_pyr and dof_grad register the window request from the warp at their
input, so their window ports answer TEMPLATE_READ_LATENCY (4) cycles after
the request. The warp sends its I and Ix/Iy requests one cycle earlier to
match, so the banks are read in the same cycle after issue as before and the
warp latency is unchanged. The register is needed because hold repair puts
most of a cycle of buffers on the unit's input ports, which left too little
time for the column clamp and the bank decode. For the same reason dof_pyr
takes the stream through a skid buffer and registers the released rows and
the interlock positions, and dof_grad registers the abort, the released rows
and the level widths and window half size from the configuration. The
registered released rows and interlock positions lag by one cycle, which can
only delay a write.

No combinational path joins the I word ports of dof_grad and dof_pyr in
either direction. dof_pyr takes each read into a two-entry queue, whose room is
``grad_word_ready``, and the queue presents its head to word port 2. A read
therefore waits in dof_pyr, not on the port, while the window or a lower port
holds its bank, and it is answered STORE_READ_LATENCY cycles after the store
accepts it, at least four cycles after dof_grad sent it. dof_grad pairs the
responses with its reads by order. It reads the mid, up and down rows of each
word in turn, so the responses come back in the same turn, and it counts the
reads of each row that are still unanswered against the room of that row's
FIFO. An abort in dof_grad lasts until every read has been answered, and the
responses that arrive during it are dropped.

The skid buffer delays the first pixel of a frame by one cycle, so a frame
can be taken by dof_pyr in the cycle of an abort or after it. Its descriptor
would then reach the scheduler one cycle later, when a drain with nothing
outstanding has already ended, and the frame would be queued as a live one.
dof_pyr therefore drops a first pixel that is held in the skid buffer or
offered on its port while the abort is asserted, together with every later
pixel up to the end of that frame. A frame taken in an abort cycle is opened
as aborted and sends no descriptor. In both cases the scheduler records the
frame from the aborted outcome of the front end, as it does for a frame
aborted before its first pixel left dof_ingest.

.. list-table::
   :header-rows: 1
   :widths: 16 14 18 52

   * - Store
     - Port
     - Unit
     - Use
   * - I
     - window
     - dof_warp
     - template rows of the window
   * -
     - 0
     - dof_pyr
     - row writes, level-0 input words ahead of filtered words of levels 1
       and up
   * -
     - 1
     - dof_pyr
     - filter reads of the level below
   * -
     - 2
     - dof_grad
     - I rows for the gradients
   * -
     - 3
     - dof_pyr
     - pyramid rows for the DRAM writes
   * - Ix/Iy
     - window
     - dof_warp
     - gradient rows of the window
   * -
     - 0
     - dof_grad
     - reads of the row that leaves the column sums
   * -
     - 1
     - dof_grad
     - Ix/Iy row writes
   * - J
     - window
     - dof_warp
     - bilinear source rows
   * -
     - 0
     - dof_band
     - fill writes, first word of the cycle
   * -
     - 1
     - dof_band
     - fill writes, a second word when the first does not end its row

Ring depths, in rows of each level, follow from the wavefront at the largest
window (W = 11, h = 5). The level-l lookahead is h + 1 rows at the coarsest
level and 2 x (that of level l+1) + 3 below it, which gives 69, 33, 15 and 6
rows for levels 0 to 3 at L = 4. The I depth is the lookahead plus h + 3,
rounded up to a multiple of 8. The J depth is 2 ceil(V(l)) + 2h + 4, rounded
up to a multiple of 8, which holds the window rows, the vertical search range
and two rows of prefetch.

.. list-table::
   :header-rows: 1
   :widths: 24 12 30 14 20

   * - Store
     - Owner
     - Rows per level 0 / 1 / 2 / 3, default build
     - Data, default build
     - Pixel
   * - I
     - dof_pyr
     - 80 / 48 / 24 / 16
     - 323 KB
     - 12 bits
   * - Ix/Iy
     - dof_grad
     - 16 / 16 / 16 / 16
     - 188 KB
     - 2 x 13 bits signed
   * - J band
     - dof_band
     - 80 / 48 / 32 / 24
     - 332 KB
     - 12 bits
   * - coarse flow
     - dof_sched
     - 4 rows of levels 1 and up
     - 22 KB
     - flow at 1/64 px
   * - column sums Gxx, Gxy, Gyy
     - dof_grad
     - one row per level
     - 38 KB
     - 28, 29 and 28 bits
   * - median rows
     - dof_post
     - 2 rows of level 0
     - 15 KB
     - 32 bits
   * - flow row buffers
     - dof_post
     - 2 rows of level 0
     - 15 KB
     - 32 bits
   * - input line
     - dof_ingest
     - one line
     - 2 KB
     -

The default build (MAX_WIDTH 1920, MAX_LEVELS 4, V_RANGE 31, WARP_ROWS 4)
holds about 940 KB of data in macros, including the two read-data FIFOs of
dof_axi. Pixel contexts, the band's fill buffer and the smaller FIFOs are
flops. The limit that counts is macro capacity and macro count after mapping.
``dof_ram`` maps arrays above 4,096 bits onto the single-port ASAP7 fakeram
macros, which have no write mask, and smaller arrays onto flops. An array is
built from body rows of macros of one depth and, where that costs less, one
shallower tail row that holds the words left over. A row holds the widest
macro of its depth as often as it fits and one or two further macros of the
same depth for the rest of the width. Of these plans the one with the least
capacity plus a fixed charge of 4,096 bits per macro is taken, and of two
plans that cost the same, the one with fewer macros. The macro names below
drop the fakeram prefix. The default build maps as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 24 14 10 10

   * - Array
     - Arrays
     - Words x bits
     - Body rows
     - Tail row
     - Macros each
     - Macros
   * - I bank
     - 16
     - 841 x 192
     - 3 x (256x128, 256x64)
     - 3 x 128x64
     - 9
     - 144
   * - Ix/Iy bank
     - 16
     - 226 x 416
     - 1 x (256x256, 256x128, 256x32)
     - none
     - 3
     - 48
   * - J bank
     - 16
     - 864 x 192
     - 3 x (256x128, 256x64)
     - 3 x 128x64
     - 9
     - 144
   * - column sums
     - 1
     - 3,600 x 85
     - 14 x (256x64, 256x32)
     - 2 x 128x64
     - 30
     - 30
   * - coarse flow store
     - 1
     - 841 x 208
     - 3 x 256x256
     - 4 x 128x64
     - 7
     - 7
   * - median rows
     - 1
     - 1,920 x 64
     - 7 x 256x64
     - 1 x 128x64
     - 8
     - 8
   * - flow row buffers
     - 1
     - 960 x 128
     - 4 x 256x128
     - none
     - 4
     - 4
   * - input line
     - 2
     - 960 x 18
     - 4 x 256x32
     - none
     - 4
     - 8
   * - prior store
     - 1
     - 256 x 128
     - 1 x 256x128
     - none
     - 1
     - 1
   * - prior row buffers
     - 1
     - 120 x 128
     - 1 x (128x64 two wide)
     - none
     - 2
     - 2
   * - band read data FIFO (dof_axi)
     - 2
     - 32 x 143
     - 1 x (128x64 three wide)
     - none
     - 3
     - 6
   * - source read data FIFO (dof_axi)
     - 2
     - 64 x 143
     - 1 x (128x64 three wide)
     - none
     - 3
     - 6

``make synth`` reports 405 macros with a capacity of 1,027,072 bytes, 92
percent of it used, against the specification's budget of about 1 MB
(1,048,576 bytes), and lists the macros, capacity and fill of every store. The tests ram_macros,
ram_macros_rows, ram_deep_macro and ram_macro_widths check the plan for four
shapes, a tail row among them.

Median
------

dof_post rounds each level-0 result to its output word and, with MEDIAN_EN
set, replaces it by the lower median of doc/algorithm.rst. Without the median
a word reaches the row assembly 2 cycles after its result. The median needs
the row below, so word (x, y) is finished only when result (x + 1, y + 1)
arrives, and the unit holds the two rows above the incoming one.

The median rows are one single-port RAM with an entry of two words per
column, rows y - 1 and y. Results arrive at most every other cycle, so each
result reads its column's entry and writes it back in the next cycle with
the older word replaced by the incoming one. The entry and the incoming word
form one column of three words, and three such columns in registers form the
3x3 window. Rows above row 0 and below the last row are read as invalid words,
and the window is cleared at the start of each row, so out-of-frame
neighbours never count. After the last column of a row one empty column is
shifted in, which finishes the last word of the row above.

Each component is filtered by rank counting. The first stage compares all 36
pairs of the nine words, an invalid word ranking above every valid one and a
tie going to the lower position, and counts the valid words. The second stage
counts the rank of each word and matches it against (n - 1) >> 1. The third
selects the matching word, which is always valid when the centre is. Every
stage holds one 14-bit compare or a short count, well inside the 1.74 ns
period, and synthesized alone at the slow corner the median meets it with
about 0.5 ns to spare. The last word of a row leaves the network one cycle
after the word before it and is held for one more, so the row assembly still
sees words at least two cycles apart. The median takes every result in the
cycle in which it arrives and never stalls sched.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Path
     - Cycles
     - Counted
   * - median off
     - 2
     - from result (x, y) to word (x, y) at the row assembly
   * - median on
     - 7
     - from result (x + 1, y + 1) to word (x, y)
   * - median on, last word of a row
     - 9
     - from result (W - 1, y + 1) to word (W - 1, y)
   * - last row, last word
     - 2 W + 18
     - from the frame's last result, when a flow row buffer is free (2 W + 10
       for a frame of one row)

The post unit testbench checks the first three counts for every word.

The last row has no row below it. When the result that ends the frame has
passed, a sweep reads the median rows once more, one column every two cycles
with an empty row below, and emits the last row into a flow row buffer. It
starts only when the words ahead of it have drained and a flow row buffer is
free. The next frame cannot overlap the sweep, because sched starts a frame
only after every flow row of the previous one has completed. A truncated frame
ends with the row that carries the frame end, so its last received row is
finished in the same way, and a frame of one row is emitted entirely by the
sweep. An abort stops the sweep. The words already in the network drain, and
the partial row, the held rows and every completed flow row not yet sent are
then dropped together. The credits of the dropped completed rows are returned
as if those rows had been written. The AXI master drops requests and beats
only while it is halted, and its halt can end before the words ahead of the
abort have drained. dof_post therefore offers no request or beat from the
cycle after the abort until the drop, so that no row of the aborted frame is
written and none is left in front of the next frame.

An abort that reaches the back end in or after the cycle of the frame's last
flow row completion leaves that frame to end complete. Sched neither flushes
nor aborts it, post keeps its statistics division running through the drain,
and the band, whose entries the abort has already dropped, is told at the
frame end that the frame has no entry left to retire.

Sched counts flow row buffers through credits, one per level-0 row. The
median holds one row that is in no flow row buffer, so dof_post returns the
credit of row 0 as soon as that row has entered the median rows, and the last
row, which comes from the sweep, returns none. A frame therefore gets back
exactly one credit per level-0 row, also when it is aborted, and sched keeps
two flow row buffers for the rows in flight.

The median rows hold MAX_WIDTH x 64 bits, 15 KB in the default build, in
eight 256 x 64 macros. The window, the network and the pipeline registers add
about 1,000 flops.

The median adds one level-0 row of the schedule to the latency of every row
and about 2 W cycles to the last row of a frame. The latency target still
holds at 1920 x 1080, L = 4, W = 11 and K = 1, by the following arithmetic,
which is computed from the schedule and not measured. Level-0 row y is ready
once input row y + 69 has arrived. LINE_CYCLES (7,810) is below the line
period of 8,500 cycles, so sched keeps pace with the input and takes the row
in the line period in which it becomes ready. Its 1,920 slots of 3 cycles and
120 maintenance cycles take 0.69 line periods, so without the median row y
reaches dof_axi about 69.7 line periods after input row y ends. With the
median it waits for row y + 1, which is ready one line period later, and
reaches dof_axi about 70.7 line periods after input row y ends. The row write
of 480 beats with a DRAM latency of 2 us adds about 1,630 cycles (0.2 line
periods), so the last word of row y is acknowledged about 71 line periods
after input row y ends, 25 line periods inside the target. In the frame tail
the remaining rows are all ready once the last input row has arrived and are
solved at about 0.92 line periods each (7,810 / 8,500 cycles), so no tail row
waits longer than row 1010, which is in the steady state. The last row, 1079,
is solved about 63 line periods after its input row, and the sweep (3,858
cycles, 0.45 line periods) and its write bring it to about 64.

Statistics
----------

dof_post_stats takes the words on their way to the row assembly, after the
median or the bypass. Each tile column has its own running sums of x and y
and its own count of valid words for the tile row in progress, so a word
needs one add in its own column. The word that ends a tile row (a row that
moves to the next tile row, or the frame end) has its row of sums stored a
cycle later into the tile sums, which hold the eight tile rows of a frame.

One restoring divider pair (x and y) per tile column divides the eight tiles
of a stored row together, as soon as the row is stored and the dividers are
free, so the tile rows are divided during the frame. A row takes the stages
below, and the next stored row is selected in the cycle in which the means
of the row before it are written. Every stage holds at most one 32-bit add.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Stage
     - Cycles
     - Work
   * - select
     - 1
     - sums and count of the row's eight tiles
   * - numerator
     - 1
     - 2 s + n and the divisor 2 n
   * - magnitude
     - 1
     - sign taken off, so that the quotient rounds toward minus infinity
   * - quotient
     - 14
     - one quotient bit per cycle
   * - mean
     - 1
     - sign restored, the negative side rounded up by a nonzero remainder,
       0 for an empty tile, the eight means written to the held tiles

The tile rows below the last row of a truncated frame hold no word, and their
means are set to 0 in the cycle in which the last row's means are written.
``done`` is a state register that is set in the next cycle. The valid count,
the tile means and ``done`` are held until the first word of the next frame,
and the register file takes the count and all 64 means in one cycle with the
back end's frame end. A flush, which an abort of a frame not yet written
raises, discards the sums and any row in division.

The tile row of a frame's last word is stored one cycle after that word and
selected one cycle later, and its means are written 17 cycles after that, so
``done`` is asserted 20 cycles after the last word when the dividers are free
by then. They
are free whenever the tile rows end at least 17 cycles apart. Every accepted
frame is at least 16 words wide and words reach the statistics at least two
cycles apart, so its tile rows end at least 32 cycles apart and the 20-cycle
bound holds in every accepted geometry, frames of 8 rows and truncated frames
included. In narrower frames, which only the unit tests use, each stored row
waits for the one before it, and ``done`` comes at most 20 + 7 x 17 = 139
cycles after the last word. The post unit testbench checks the 20-cycle
bound in every frame of at least 16 x 8.

Arithmetic
----------

Pixels are 12 bits (8-bit input is shifted left by 4). Every image read
clamps its coordinates to the level, which replicates the edge pixels. dof_grad
updates each column sum once per row (the entering row added, the leaving row
subtracted) and each window sum by a horizontal running sum, so G costs one
update per pixel. G stays exact in 32 bits for a full-scale 12-bit
checkerboard at W = 11, trace(G) is kept as an unsigned 32-bit value, and the
width of It and b is chosen so that b cannot overflow on the same image.

The solver is split. The G side (block normalization, determinant by 16-bit
partial products, reciprocal by restoring subtract-and-shift dividers working
in rotation) depends only on G and runs when dof_grad delivers it, outside the
iteration loop. The b side (normalization of b, the two numerators, the
product with the reciprocal, the update and the clamp) is inside the loop.

The G side accepts at most one tensor every 2 cycles. An accepted tensor
takes the next of 11 dividers in turn and owns it until its last quotient
bit, and a tensor whose divider is still owned waits at the input. The top
quotient bit is resolved when a divider starts, because the normalized divisor
lies in [2^30, 2^31), so a divider is busy for 15 cycles and owned for 22,
from acceptance through the six G-side stages to the last step. The quotient
is registered in the divider and written to the context table one cycle
later, 23 cycles after acceptance. The next tensor of that divider starts it
no earlier than six cycles after its own acceptance, so the registered
quotient is never overwritten before it is written. Eleven dividers therefore
keep one reciprocal every 2 cycles, the solver rate, and the order between a
tensor and its divider does not depend on the spacing of the tensors
(solve_full_rate_k1 and solve_full_rate_k3 fail if a tensor ever waits for a
divider).
Every pipeline stage holds at most one 16x16 multiply or one 32-bit add. After
each iteration the level-l flow is clamped to +-127 2^-l px horizontally and
+-V_RANGE 2^-l px vertically, so an upsampled guess never leaves the next
level's band. A pixel below the confidence threshold or with a singular G is
invalid at that level and keeps its guess.

Memory traffic
--------------

Pixels are 16 bits in DRAM and every row starts on a 64-byte boundary. Each
client has its own AXI ID. Band reads are 64-byte bursts with up to 16
outstanding. Writes carry more traffic than reads, so pyramid and flow writes
use bursts of up to 256 bytes with 16 outstanding, and source reads have their
own limit of 8. No burst crosses a 4 KB boundary. A flow row completes when
all its write responses have returned, and rows complete in order. The exact
burst rules are in doc/interface.rst.

dof_axi receives an ABORT one cycle after the write has taken effect and sets
its halt at the next edge. A write response accepted in the cycle in which the
abort arrives is therefore discarded, as every later one is, and completes no
row. Read beats reach their clients through a register slice after the halt is
set, and are dropped there. An error response sets the halt at the edge that
accepts it, so errors have no such cycle. Error responses accepted during an
abort are still reported to dof_csr.

The prior map rows of a frame that uses the map share the band reads with the
J rows, one row per request. dof_band issues them from ``prior_start`` in row
order, at most PRIOR_STORE_ROWS rows ahead of the releases of dof_sched, and
stops at the coarsest height of the frame once a cut is known. When a J row
and a prior row both wait, the two kinds take turns, so a waiting read never
waits for more than one read of the other kind to be taken. Each read is a
whole row, and both kinds share the master's request queue and the in-order
responses of one ID. A prior row can therefore wait behind the bursts of up to
three J rows that the master already holds. At level 0 of a 1920-pixel frame
that is 180 bursts, which at 16 outstanding and 2 us of latency computes to
about 1.5 line periods. A J row waits behind at most one prior row of up to 15
bursts for each J read.

Responses of the band ID return in request order, and a beat whose tag has the
prior flag goes to dof_sched in the next cycle without backpressure. The
padding beats of the last 64-byte block of a row are dropped, so a row reaches
dof_sched as ceil(W(L-1) / 4) beats with ``last`` on the final one. Rows still
in flight at a ``prior_start`` belong to an earlier frame (a cut frame may
have read past its end before the cut was known), so they are counted and
their beats dropped. Beats that arrive after the frame end or during an abort
are dropped as well.

Prior map
---------

With PRIOR_ENABLE set, dof_sched sends the final result of every
coarsest-level pixel to dof_post on ``prior_result``, in raster order, beside
the level-0 results (at one level both come from level 0). dof_post turns each
into its prior word (X and Y sign-extended to 16 bits, zero for an invalid
pixel), packs four words to a beat and fills one of the two prior row buffers
(PRIOR_ROW_BUFFERS). A completed row is written through the flow-write port
with the prior flag set, at PYR_BASE[b] + PRIOR_OFFSET + y PRIOR_PITCH of the
frame's own buffer b. The buffer base is registered and the origin added in
two halves, as the flow row address is. Flow rows and prior rows take the port
a whole row at a time, the kind that did not send the previous row first, so
a frame with PRIOR_ENABLE clear writes its flow rows in the same cycles as
before. ``prior_credit`` returns a buffer in the cycle after the master takes
the last beat of its row. An abort drops the queued prior rows and returns
their credits one a cycle. dof_sched gives back the buffers of coarsest rows
whose last result had not reached dof_post, as it does for level-0 rows.

dof_sched_frame keeps the prior flag beside the reference flag and marks each
frame tag with the decision of doc/interface.rst (Prior map). The decision
travels with the frame to the back end. In the cycle after ``back_start`` of a
frame that uses the map, dof_sched raises ``prior_start`` with the buffer that
holds the map, and dof_band reads its rows (Memory traffic). Because the back
end takes a frame only after the previous frame has ended, and a frame with
PRIOR_ENABLE set ends only once every prior row has its write response, every
prior read follows the write response of its row without an interlock of its
own.

dof_sched_coarse holds the rows in its prior store, PRIOR_STORE_ROWS (4) row
slots of 64 beats behind ``dof_ram``, written from the band's beats without
backpressure. Rows can arrive before the scheduler's frame start and are kept
as the frame's first rows. The store is emptied at every frame end and at an
abort, so rows that a cut frame read past its own height never reach the next
frame. The guesses of a coarsest-level group are built from the held words of
its row on the same cycles as the coarse guesses of a finer level (four beat
reads, then one guess a cycle), with each field clamped to CX(L-1) and
CY(L-1). The slot is released once the last group of the row has built its
guesses. Readiness term 6 compares the row with the count of rows held, and
term 7 counts the prior row buffers of dof_post, taken when a coarsest row is
chosen and returned by ``prior_credit``. The back end ends a frame with
PRIOR_ENABLE set only when ``prior_row_done`` has counted every prior row of
the frame's own coarsest height. At top level the flow-write responses are
split by their prior flag into ``flow_row_done`` and ``prior_row_done``, so
ROW_PROGRESS and the row interrupt count flow rows only.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Figure
   * - line period, 1080p60 at 575 MHz
     - 8,518 cycles (8,500 used for the targets)
   * - work per input line, L = 4, W = 11, K = 1
     - 2,550 slots x 3 = 7,650 cycles, plus 160 maintenance cycles
   * - solver rate
     - one solve every 2 cycles
   * - iteration loop, WARP_ROWS = 4
     - S + 34 cycles, which is 13 slots at W = 11 (within 16 slots and 48
       cycles) and 18 slots at W = 5 and 7 (two extra slots per pass for K > 1)
   * - level-0 row y ready
     - after input row y + 69 (L = 4, W = 11)
   * - back-end tail after the last input row
     - about 63 line periods
   * - latency target
     - last word of row y acknowledged within 96 line periods after input row
       y ends, DRAM latency random up to 2 us
   * - latency with the median, computed (see `Median`_)
     - about 71 line periods, one more than without it, and about 64 for the
       last row of the frame
   * - DRAM traffic at 1080p60
     - pyramid writes 340 MB/s, band reads 340 MB/s, flow writes 500 MB/s
       (750 MB/s while a level-0 row is solved), source reads 250 MB/s in
       memory mode
   * - write capacity at 2 us latency
     - 16 x 256 B per 2 us = 2 GB/s
   * - band read capacity at 2 us latency
     - 16 x 64 B per 2 us = 512 MB/s
   * - pipeline stage at the slow corner, 1.74 ns period
     - one 16x16 multiply (1.5 ns) or one 32-bit add (1.1 ns)
   * - minimum vertical blanking for the targets
     - 16 line periods (doc/interface.rst)
