Design review
=============

Each row below is a fault found in the plan before design started, worked
through as a concrete failing case, and the change that removed it. DR-1 to
DR-11 come from the review of the first plan. DR-12 to DR-16 come from a
second pass over the revised plan and are settled in doc/interface.rst. DR-17
to DR-26 are the cases of error recovery, commands and resets that the
top-level recovery tests exercise, also settled in doc/interface.rst. DR-27 to
DR-30 come from the review of the prior flow, which is specified in
doc/interface.rst and doc/algorithm.rst and implemented in the reference model
and the RTL. The last column names the registered tests that check each fix
and what they check, and doc/test_plan.rst gives the full test list. A test
named there passes unless the row says that it fails, in which case it is
listed in dv/known_issues.txt. Where a part of a fix has no check, the row
says so.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Tests
   * - DR-1
     - high
     - The first frame after enable has no J in DRAM. The band waits for
       write responses of rows that were never written, level 3 row 0 never
       becomes ready and the engine deadlocks at every power-up, and again
       after every abort.
     - A frame without a usable reference marks each J row resident without a
       read and reports it to the first interlock as fetched.
     - top_smoke and the other
       top-level flow tests run the first frame after ``rst_n`` without a
       reference and check its outcome, its zero words and its completion.
       top_first_frame requires no band reads in that frame and in the first
       frame after ENABLE falls and rises. top_abort_then_clean and
       top_abort_states abort frames in mid-flight and check the two clean
       frames after them. The ``noref`` proof of ``make formal`` proves the
       reference flag (task ``flag``) and the progress of the ready and group
       units in every frame, also after an abort (``rows``), and checks the
       band's marking of J rows without reads to depth 32 (``pace``), which
       reaches the first rows of the first frame only. The issue side is
       proved for one frame from reset only
   * - DR-2
     - high
     - I slots addressed as row mod depth. At level 0, 1080 mod 88 = 24, so
       row j of frame N+1 lands on row 1056 + j of frame N while frame N still
       reads rows 1052 to 1061. About 29 output rows are corrupted in every
       frame.
     - Each level is a ring whose row counter runs on across frames, each frame
       starts at the next multiple of 8, and rows are written only into
       released slots.
     - top_back_to_back_frames
       and top_back_to_back_96x64
       check every word and pyramid row of three frames at 0 and 2 lines of
       blanking (heights 90 and 64), and the top_random tests at random
       heights and blanking. band_ring_wrap runs the band across the wrap of
       the ring counter. The ``ring`` proof of ``make formal`` proves the
       release pointers across frames (tasks ``release`` and ``release_v1``)
       and checks the pyramid's I slots to depth 24 (``pyr_bmc``), which
       reaches the first slot of a second frame. The scheduler's I base slots
       are checked only by the ``slots`` task of ``make formal-long``, which
       has not completed, and the band's J writes across frames are not
       proved (the ``band`` proof reaches the first frame only)
   * - DR-3
     - high
     - A frame cut after 10 rows was used as the next reference, so a clean
       frame matched against a replicated row 9 and about 1,000 rows were
       reported valid. A rejected frame made the next frame match a pyramid
       two frames old, doubling the measured motion.
     - A reference is usable only from the immediately preceding accepted
       frame, ended with all rows and without abort, with equal geometry and
       layout. A rejected start, a drop, a truncation and an abort clear the
       reference flag.
     - top_truncated_then_clean, top_truncated_first_frame,
       top_odd_cut7_l4 and top_rejected_between_frames check that the frame after a cut or a rejected start runs without
       a reference and the one after it is valid
   * - DR-4
     - high
     - Frame N+1 cut short during frame N's tail. Frame N+2 would put the
       front end two frames ahead, so either the stream stalls for about 9
       line periods or frame N+2 overwrites frame N+1's configuration copy.
     - A frame start while a frame is pending drops the pending frame, and the
       new frame runs without a usable reference.
     - top_pending_drop starts frame 2 while frame 1 is pending behind a
       frame still in the back end, and checks the drop record, INT DROPPED,
       frame 1's pyramid, frame 2 without a reference and frame 3 against it.
       top_pending_reject checks that a rejected start leaves the pending
       frame to complete. top_truncated_in_tail cuts a frame in the tail of
       the one before, starts the next while it is pending, and checks the
       drop, the outcomes and the absence of backpressure
   * - DR-5
     - high
     - Height changed between frames in flight (1080 to 1066 rows in memory
       mode). Frame N+1's level-1 area overlaps J rows that frame N has not
       fetched, and neither interlock sees it.
     - A start whose geometry or layout differs from a frame in flight is
       rejected. With nothing in flight it is accepted without a usable
       reference.
     - csr_registers checks that a start with a changed geometry is rejected
       while a frame is in flight (unit level). top_geometry_change changes the geometry with a
       frame in flight and while idle
   * - DR-6
     - high
     - Source select changed from memory to stream: the shadowed copy keeps
       memory mode, ``s_axis_tready`` never rises and no frame ever starts. A
       DECERR on a source read aborts into a drop that waits for a
       ``s_axis_tuser`` that never comes. Both hang until reset.
     - ENABLE, SOURCE_MEMORY, START and ABORT are live commands. In memory
       mode the drop after an abort ends at the next START.
     - top_mode_switch switches
       SOURCE_MEMORY during a stream frame, during a memory frame and while
       idle. top_source_error_restart returns DECERR on a source read and
       restarts with corrected STARTs
   * - DR-7
     - high
     - Level-0 row 57 waits on a slow J read while level-1 rows 29 to 32 are
       issued. Row 32 evicts row 28 from the 4-row coarse store although row
       57 still needs it.
     - A level-l row (l >= 1) is ready only when its coarse flow store has a
       free row. The proofs include the condition.
     - The sched tests check at every issue that the coarse rows it reads are
       complete and not overwritten, with slow J rows in
       sched_slow_j_96x64_l4_w11_k1, sched_slow_j_96x64_l4_w5_k2 and
       sched_slow_j_96x64_l2_w9_k1. top_coarse_store_stall holds band reads
       for 12 line periods at L = 4. The ``coarse`` proof of
       ``make formal`` (tasks ``store`` and ``store_l1`` to ``store_l3``)
       shows by induction that every coarse store read of every level of a
       four-level build finds its own row, complete, under three stated
       assumptions on the issue order (formal/README.rst)
   * - DR-8
     - medium
     - Writes were not budgeted. Flow and pyramid writes average 828 MB/s and
       peak at 1.1 GB/s, but 16 x 64 B outstanding give 512 MB/s at 2 us, so
       a flow row drains in 15 us against 10.2 us to produce it and the
       schedule slips. Source reads in the band pool need 579 MB/s.
     - Writes use bursts up to 256 B with 16 outstanding. Source reads have
       their own limit of 8.
     - axi_random_latency and axi_random_latency_seed2 check that 16 writes, 16
       band reads and 8 source reads are outstanding at the peak (unit level).
       top_flow_1920x8 and top_memory_source_1920 write full-width flow rows
       at random latency up to 1,150 cycles. ``make measure-1080p`` (outside
       CI) ran three 1920 x 1080 frames at that latency with no stream
       backpressure and every row within the 96 line periods of the target
   * - DR-9
     - medium
     - The 1 MB figure counted data bits. With 16 banks per level the stores
       map to 1.23 to 1.55 MB in 457 to 1,138 macros, and small levels and
       most of the MAX_WIDTH 640 build fall into about 218k flops.
     - One set of 16 banks per store kind shared by all levels, trimmed ring
       depths (I 80/48/24/16, J 80/48/32/24), bank shapes from the macro
       list. The budget is macro capacity and count.
     - ram_macros checks the macro choice for an 860 x 192 array, the shape of
       an I or J bank. ``make synth`` reports the macros of the default build
       and fails above the budget of 1,048,576 bytes (syn_default_macros,
       405 macros and 1,022,976 bytes in the release). ``make pnr-flops``
       fails when a store of the MAX_WIDTH 640 build is kept in more than
       4,096 register bits (syn_layout_flops), and passed on the ten unit
       netlists; it was not run on the whole layout netlist
   * - DR-10
     - medium
     - The next frame's band prefill waited for the current frame's tail. At
       512 MB/s 210 KB takes 27.7 line periods, so with almost no vertical
       blanking the level-0 I store needs 98 rows against 88 and the stream
       stalls for about 10 line periods.
     - Frame N+1's band fills each level's rows as frame N releases them. The
       minimum vertical blanking is specified as 16 line periods.
     - band_sequence and band_sequence_seed5 check that rows of the next frame
       are filled before it starts (unit level). top_min_blanking_87 and
       top_flow_l4_w9_12bit run frames of 87 and 90 rows at L = 4 with 16
       line periods of blanking and fail on any stream backpressure. The
       1920 x 1080 case is measured by ``make measure-1080p`` (outside CI),
       which ran three frames with no stream backpressure
   * - DR-11
     - low
     - Full-scale 12-bit checkerboard at W = 11. trace(G) = 4,058,104,050
       wraps as a signed 32-bit value and corrupts the confidence, and b
       overflows 32 bits once It keeps fraction bits.
     - trace(G) is unsigned 32-bit, It is an integer and b is 32-bit signed,
       which holds the largest sum.
     - grad_checkerboard_w11 checks G and the confidence of the full-scale
       checkerboard at W = 11 against the model, and solve_checkerboard_w11 its
       solution. top_checkerboard and top_checkerboard_8bit run it through
       the top level in 12-bit and 8-bit mode
   * - DR-12
     - high
     - Software writes the low half of a 40-bit pyramid base, a ``tuser``
       arrives, then the high half is written. The frame starts on a base
       that was never programmed and writes its pyramid to a wrong address.
     - CTRL.CFG_HOLD (reset 0). While it is set a frame start reuses the
       previous configuration, so a frame runs on the old or the new
       configuration, never a mix.
     - csr_cfg_hold checks a frame start between the two halves of a base
       write, with and without CFG_HOLD, and before any accepted frame.
       top_cfg_hold rewrites the
       flow base under CFG_HOLD with a frame start between its two halves
   * - DR-13
     - high
     - An I row released once no pixel references it, before dof_axi has
       taken its pyramid write data. With write backpressure the slot is
       refilled and the pyramid row in DRAM is taken from the next frame's
       data.
     - An I row is released only when no pixel references it and dof_axi has
       accepted all of its pyramid write data. The I stores fill and
       ``s_axis_tready`` falls.
     - top_slow_pyramid_writes holds every AXI ready low from frame 1's
       first row until the stream has stalled for 2,000 cycles, then checks
       every pyramid row and flow word. top_slow_pyramid_only holds the
       readies of ID 0 alone until the same stall, with band reads accepted
       meanwhile
   * - DR-14
     - high
     - One reset asserts while the other domain is in mid-transfer. A frame
       start copies a half-reset configuration, or a frame-end event lands in
       a register file that is leaving reset, and the two halves disagree on
       the frame count.
     - Each internal reset asserts with its pin and releases through the
       three stages of ``dof_reset_sync``, and the port handshakes fall with
       the pin. Engine events reach the register file through one register
       stage of the register-file domain, and START and ABORT reach the engine
       through flops that either reset clears. Software clears CTRL before a
       ``presetn`` alone, because CTRL and the configuration cross into the
       engine without a stage.
     - top_engine_reset_mid_traffic, top_engine_reset_all_busy,
       top_register_reset_mid_traffic and top_stream_after_engine_reset reset
       each domain alone in mid-traffic, or present a frame start across the
       release of ``rst_n``, and top_reset_in_drain_engine and
       top_reset_in_drain_register reset each domain alone while an AXI error
       drains.
       csr_reset_crossing places each reset at a series of phases around a
       frame start and a frame-end event, and axi_reset_mid_traffic resets
       dof_axi with bursts outstanding (unit level)
   * - DR-15
     - medium
     - Level sizes were not defined for odd sizes. Halving rounded down drops
       the last column and row of a level, the coarse flow index of the last
       row runs past the coarse level, and the DRAM space of a level is
       undersized by one row.
     - Each level is half the level below, rounded up, for configured and
       truncated frames. Coarse row indices are clamped to the last row. The
       DRAM space per level follows the same rule.
     - pyr_noise_75x37_l4, pyr_noise_17x5_l4 and pyr_cut_33x20_l3 check the
       pyramid rows of odd sizes and of a frame cut after 7 rows (unit level).
       top_odd_17x33_l4, top_odd_63x17_l3, top_odd_33x63_l4 and
       top_odd_cut7_l4 check words and pyramid rows at the top level
   * - DR-16
     - medium
     - An APB access completes while the engine's reset is still in its
       synchronizer release cycles. A START written then reaches an engine
       that cannot act on it and is lost.
     - ``pready`` is held low while either internal reset is asserted,
       including the release cycles, so the access completes only when the
       engine can act on it.
     - top_access_after_engine_reset and top_access_after_register_reset and top_reset_release start accesses in the first cycle after each reset rises.
       csr_access_after_reset checks the same at the unit level
   * - DR-17
     - high
     - An SLVERR on one client while the others have bursts outstanding, for
       example a level-0 pyramid write of row 40 with band reads and flow
       writes in flight. If only the failing client stops, the next frame
       reads a J row that was never written and its flow is reported valid.
     - Any SLVERR or DECERR aborts every frame in flight. No request is issued
       from that cycle, outstanding bursts drain and their responses are
       discarded, and the first error is captured with client, response,
       address and a count.
     - top_flow_write_error, top_flow_write_decerr,
       top_pyramid_write_error, top_pyramid_write_decerr,
       top_flow_write_error_busy, top_pyramid_write_decerr_busy,
       top_band_read_slverr, top_band_read_decerr, top_source_read_slverr and
       top_source_read_decerr
   * - DR-18
     - high
     - ABORT while frame N+1 is pending. The pending frame holds no AXI state,
       so a drain that ends the frames with outstanding bursts leaves it with
       no outcome, LAST_FRAME skips its number and software waits for it.
       ABORT during a drain started by an error would start a second drain
       and record the frames twice.
     - Every frame in flight (front, pending and back) ends aborted, recorded
       one per cycle in number order when the drain ends. An ABORT or error
       during a drain joins it.
     - top_abort_then_clean, top_abort_pending, top_abort_during_drain and
       top_abort_states
   * - DR-19
     - medium
     - ABORT in the cycle in which a frame's last flow write response is
       accepted. The frame is counted both complete and aborted, or neither,
       and the outcome counters no longer add up to FRAMES_STARTED.
     - The frame ends complete when its last response is accepted in or before
       the abort's cycle and aborted otherwise. Every frame has exactly one
       outcome.
     - top_abort_at_frame_end_before, top_abort_at_frame_end_same and
       top_abort_at_frame_end_after, with the last response one cycle before,
       in and one cycle after the abort's cycle
   * - DR-20
     - medium
     - A 20-pixel line in a 64-pixel frame. Without padding the next line fills
       the row and every later row is shifted by 44 pixels. A line of 75
       pixels spills 11 pixels into the next row the same way.
     - A short line is padded with its last pixel and a long line's excess is
       dropped. Both are counted (SHORT_LINES, LONG_LINES) and set INT LINE.
     - Covered: top_short_line, top_long_line and top_malformed_stream
   * - DR-21
     - high
     - A frame cut after 2 rows at L = 2. Level 1 has one row, but a schedule
       sized from HEIGHT waits for level-0 rows that never arrive and the
       engine hangs. A cut in mid-frame or in the tail of the frame before
       meets the same wait.
     - H(0) of a truncated frame is the number of rows received, the levels
       follow the rounding rule, and the frame ends truncated without being a
       reference.
     - top_truncated_first_frame, top_truncated_early (cut after 2 rows),
       top_odd_cut7_l4 (cut after 7 rows at L = 4) and top_truncated_then_clean
       (cut after 10 rows), and top_truncated_in_tail for a cut in the tail
   * - DR-22
     - medium
     - ``s_axis_tuser`` on pixel 20 of row 10. Taken as a pixel, the new
       frame's first row is lost and both frames are misaligned.
     - The beat starts the next frame. The current frame is truncated with that
       line padded, and the new frame has no usable reference.
     - Covered: top_tuser_mid_line
   * - DR-23
     - high
     - A pyramid base or level pitch rewritten while the frame before is still
       in the back end. The new frame's pyramid lands where the band still
       reads J, or the band reads J at the new pitch.
     - The rule of DR-5 covers the whole pyramid layout. A start whose layout
       differs from a frame in flight or pending is rejected, and accepted
       without a usable reference once nothing is in flight.
     - Covered: top_geometry_change, whose second configuration changes the
       geometry and with it every pyramid offset and pitch, in flight and
       while idle
   * - DR-24
     - high
     - ``rst_n`` alone with write bursts half transferred. After the release
       the master sends new write data that the interconnect pairs with the
       old address, or takes a response of an abandoned burst as its own.
     - From the pin's falling edge no address or data are issued and no
       response is accepted, and the master keeps no record of the bursts.
       ``rst_n`` must be applied with the reset of the interconnect and the
       memory. ``presetn`` alone leaves frames in flight running on their own
       copies.
     - Covered: top_engine_reset_mid_traffic, top_engine_reset_all_busy,
       top_register_reset_mid_traffic, top_register_reset_running and
       top_reset_in_drain_engine
   * - DR-25
     - medium
     - ``presetn`` falls in the first cycle of an APB write. The write either
       completes into a register file that is in reset and is lost, or
       completes before the reset and is cleared by it, so software cannot
       tell whether it took effect.
     - ``pready`` falls with the pin, because assertion is asynchronous. An
       access in progress waits and completes at the fourth edge after the
       later release, on the register file after the reset, so a write that
       completes after the pin fell takes effect and a read returns the values
       after the reset.
     - Covered: top_register_reset_in_access, top_if_min_reset_in_access,
       top_reset_register_first_access, top_access_after_register_reset and
       top_reset_release
   * - DR-26
     - medium
     - A memory-source START written while the front end still reads the
       previous frame. Taken at once it overwrites the front copy of the frame
       in progress, and dropping the frame before it would lose a frame that
       software started.
     - START is held one deep and taken when the front end and the pending slot
       are free, so memory-source frames are never dropped. The source mode is
       not part of the reference rule, so a stream frame and a memory-source
       frame can each be the other's reference.
     - Covered: top_memory_source_back_to_back,
       top_source_reference_stream_first and
       top_source_reference_memory_first
   * - DR-27
     - high
     - Prior writes of frame N+2 wait until frame N+1 has read the same row.
       An AXI error aborts frames 10 and 11, or frame 11 is dropped while
       pending. Frame 12 writes its map into the buffer that frame 11 was
       reading, waits on row 3 for a frame that no longer exists and never
       completes, and frame 13 waits on frame 12.
     - No write interlock. The back end takes frame N+2 only after frame N+1
       has ended, and every coarsest row of frame N+1 had its prior words
       before it issued, so the order holds by construction.
     - Covered: top_prior_abort, top_prior_abort_l1 and top_prior_abort_l3 (an
       ABORT in the middle of a frame that uses the map, at two, one and three
       levels), top_prior_abort_pending (two frames aborted, one of them
       pending) and top_prior_drop (a pending frame dropped), each followed by
       four frames that must end with every flow and prior word of the model.
       The model side is in the reference model tests (``PriorFlow``). The
       prior map proofs are described in formal/README.rst (Prior map).
   * - DR-28
     - high
     - Memory-source mode with AWREADY held low for 40 us at a frame end.
       Level-0 rows block, the coarse rows of the next frame run ahead, and
       four 960-byte prior rows reach the post unit while it can hold fewer,
       so words are lost or the fixed-latency pipeline backs up.
     - A coarsest-level row is ready only when the post unit has a free prior
       row buffer, whose credit returns when the row's write data are
       accepted (readiness term 7).
     - Covered: top_prior_write_stall holds the ready of the flow-write ID low
       for 23,000 cycles (40 us) from the take of the first frame that uses
       the map, in memory-source mode on prior_cut_96x64_l3, and compares
       every flow and prior word. The proofs of readiness term 7 are described
       in formal/README.rst (Prior map).
   * - DR-29
     - high
     - Frame 6 is pending in a prior run and its band forwards rows 0 and 1
       of the map of frame 5. Frame 7 drops frame 6 and has no reference, and
       frame 8, which uses the map of frame 7, takes the stale rows of frame
       5 as its first two rows.
     - Prior words are used only by the frame that they were read for, and
       words read for a dropped or aborted frame are discarded.
     - Covered: top_prior_drop, the three top_prior_abort tests and
       top_prior_abort_pending, with two lines of blanking, compare every flow
       and prior word and LAST_FRAME.PRIOR over the four frames after the
       fault, of which the third is the first that may use a map.
       top_prior_write_slverr and top_prior_read_decerr do the same after an
       error response on a prior write (client 1) and on a prior read (client
       2).
   * - DR-30
     - medium
     - PRIOR_ENABLE at LEVELS 1 and 1920 pixels wide. 120 prior reads and 60
       J reads per line exceed the about 118 that 16 outstanding 64-byte reads
       sustain at 2 us, so the stream sees backpressure while LINE_CYCLES
       reads 5,880, and a prior row needs 8 KB of store.
     - A frame start with PRIOR_ENABLE whose coarsest level is wider than
       PRIOR_MAX_WIDTH (240 in the default build) is rejected as an invalid
       configuration.
     - Covered: top_prior_config starts memory-source frames at 1920 pixels
       with PRIOR_ENABLE at LEVELS 1 to 4 (1 to 3 rejected with
       FRAMES_REJECTED and INT_STATUS.INVALID_CONFIG, 4 accepted), the same
       without PRIOR_ENABLE (all accepted), 960 and 961 pixels at LEVELS 3,
       and PRIOR_PITCH at 960 (accepted) and 896 (rejected). The reference
       model refuses such a configuration (``test_coarsest_width_limit``), and
       prior_limit_480x16_l2 holds a coarsest level of exactly 240 pixels.