Test plan
=========

The top-level testbench drives ``dof_top`` through behavioral models: an ISP
stream with configurable blanking, bad line lengths and early or missing
``s_axis_tuser``, an AXI DRAM with random latency, backpressure on every
channel, reordering across IDs and injected SLVERR and DECERR, and an APB
master. Expected flow words, pyramids and statistics come from the bit-exact
model written from doc/algorithm.rst and doc/interface.rst, never from the
design. Every test runs on a fixed seed with assertions enabled, starts from a
random register state where the simulator allows it, and fails on a cycle
watchdog. The system proofs of the table run at 64 x 16 frames, two levels
and W = 5.

The memory model answers every burst after a random latency of 20 to 1,150
cycles (2 us at 575 MHz), with AWREADY, WREADY and ARREADY each high in 80 % of
cycles and an idle cycle before 20 % of B and R beats. Every top-level test
runs with these settings except top_schedule_fixed_latency, which compares the
completion cycle of every row between two passes and therefore needs one fixed
latency and no backpressure, and the random tests, which draw their own
settings per seed. The random tests top_random_51 and top_random_52 and the
memory-source test top_memory_source_class_rates give every AXI ID its own
ready and response gap rate instead. Every run prints the
backpressure cycles of each frame and the latency of each flow row in line
periods (from the acceptance of its input line end to its last write
response). Top-level tests of the default build run once, under Verilator on
the build of ``make coverage`` (dv/README.rst). The tests that reset a
domain and the listed known failures run in the simulator, and Verilator runs
the passing ones again for coverage.

Unless a row says otherwise, a top-level test compares every flow word, every
pyramid row written to DRAM, LAST_FRAME, the counters and the statistics of
every frame with the model, and checks that the stream sees no backpressure
where the configuration's LINE_CYCLES is below the line period. Names starting
with ``cp_`` are cover points, which must be hit by the tests of the same
area. The Test column names the registered tests that exist for a row. A
row marked planned has no test yet, and a unit-level test named there checks
only part of the row.

.. list-table::
   :header-rows: 1
   :widths: 16 26 26 20 12

   * - Name
     - Drives
     - Checks
     - Test
     - Covers
   * - top_smoke
     - Three 64 x 16 frames, L = 2, W = 5, K = 1, stream mode
     - Flow words, pyramid rows, outcomes complete after the first
     - top_smoke
     -
   * - top_first_frame
     - First frame after ``rst_n``, and first frame after ENABLE rises, small
       frames
     - No band reads, every word zero, outcome no reference, every row
       completes within the latency bound
     - top_first_frame, which counts the band reads of frame 0 after
       ``rst_n`` and of the first frame after ENABLE falls and rises while
       idle (none allowed), and requires band reads in the frame after each.
       Frame 0 of every flow test checks the words and the outcome. The
       latency bound is not checked (the latencies are printed)
     - DR-1
   * - top_abort_then_clean
     - ABORT in mid-frame (front only, front and back, pending), then three
       clean frames
     - Outcomes aborted, drain ends, next frame no reference and completes,
       the one after is valid
     - top_abort_then_clean, ABORT in mid-frame and two clean frames.
       top_abort_pending, ABORT while a frame is pending, also with seeds 68
       and 72 (top_abort_pending_seed68 and _seed72). Frame 1's last flow
       response is held until frame 2 has ended its front end, and STATUS
       must never show PENDING together with FRONT_BUSY.
       top_abort_during_drain, ABORT while an AXI error drains.
       top_abort_states, ABORT while idle, with the front end only, the back
       end only, both, a frame pending (with the first frame's last flow
       response held) and during a drain, then two clean frames
     - DR-1, DR-3
   * - formal_no_reference_progress
     - Proof, first frame, frame after an abort and after a new configuration
     - Every row of a no-reference frame completes within its bound
     - ``noref`` proof (formal/README.rst). The reference flag, the prior
       flag and the tag of every frame with its use of the prior map are
       proved in full, the progress of the ready and group
       units in every frame in full, which bounds a 64 x 16 frame by 1,313
       cycles under the answer times stated there, and the band's marking of
       J rows without reads to depth 32 (40 in ``make formal-long``), which
       reaches the first rows of the first frame only. The pyramid's pace and the issue side are taken as
       given. ``a_row_bound`` checks the bound of every row in
       top_first_frame and the abort tests
     - DR-1
   * - top_back_to_back_frames
     - Five frames with vertical blanking of 0 and 2 line periods at heights
       that are not multiples of 8 or of a ring depth
     - Every word and pyramid row, no slot overwritten while referenced
       (backpressure allowed)
     - top_back_to_back_frames,
       top_back_to_back_96x64,
       three frames each
     - DR-2
   * - formal_ring_two_frames
     - Proof over two frames
     - No row written into a slot that is not released
     - ``ring`` proof (formal/README.rst). The release pointers hold every
       row that a granted or future row reads, across any number of frames
       and aborts (full, two builds), the scheduler's I base slots follow the
       ring counters at the first frame start after reset (the depth-52 task
       for two frame starts has not completed), and the pyramid writes I rows into
       the slots of their counters and only into released slots to depth 24,
       which reaches the first slot of a second frame (its k-induction does
       not close).
       The ``band`` proof covers the J writes of the first frame only. Both
       rings are checked across frames in top_back_to_back_frames and
       top_back_to_back_96x64
     - DR-2
   * - formal_band_ownership
     - Proof of the band with V_RANGE 1 (J rings of 16 rows), two frames with
       a reference, memory with free timing
     - Band reads follow the rows in order, a read goes only to a slot whose
       row has been released, and resident rows stay within one ring depth of
       the release pointer
     - ``band`` proof, task ``own`` of ``make formal``, bounded at depth 36,
       which reaches the reads of the first frame only. The ring does not wrap
       there, so no slot is reused inside the proof. The ``wrap`` task of
       ``make formal-long`` (depth 48) reaches the second frame's reads from
       cycle 45 but has not completed. ``a_slot_owner_released`` and
       ``a_resident_in_ring`` check every read in the band's unit tests and
       every top-level test, and band_ring_wrap runs the band across the wrap
       of the ring counter
     - DR-2
   * - top_one_pixel_frame
     - A first frame of one ``s_axis_tuser`` beat followed by the next frame's,
       at L = 2 and L = 4
     - Outcome truncated with one row padded from the pixel, zero words, the
       pyramid of that row, then a frame without a reference and a valid one
     - top_one_pixel_frame and top_one_pixel_frame_l4
     - DR-21
   * - top_truncated_then_clean
     - Frame cut after 10 rows, then two clean frames
     - Outcome truncated with 10 rows, next frame no reference, the third
       valid
     - top_truncated_then_clean,
       top_truncated_first_frame,
       top_truncated_early, a frame cut after 2 rows, and top_odd_cut7_l4, a
       63 x 33 frame cut after 7 rows at L = 4
     - DR-3
   * - top_rejected_between_frames
     - A valid frame, a start with an invalid configuration, two valid frames
     - FRAMES_REJECTED, INT INVALID_CONFIG, input dropped to the next
       ``s_axis_tuser``, next frame no reference
     - top_rejected_between_frames
     - DR-3
   * - top_truncated_in_tail
     - Frame N+1 cut short during frame N's tail, 1080p-like blanking scaled
       to a small frame
     - Pending frame dropped and reported, new frame no reference, no
       backpressure
     - top_truncated_in_tail. At unit level band_drop_cut_one_row and
       band_drop_cut_two_rows cut the dropped frame to one and two rows while
       the pyramid before it still waits for write responses
     - DR-4
   * - top_pending_drop
     - Stream frame starts while a frame is pending, and a rejected start while
       pending
     - Drop only on an accepted start, outcome dropped in LAST_FRAME
     - top_pending_drop, a stream start while a frame is pending behind a
       frame in the back end: drop counted, INT DROPPED, the dropped frame's
       pyramid, the new frame without a reference and the next against it.
       top_pending_reject, a start rejected for a changed height while a frame
       is pending: the pending frame completes, the rejection is counted and
       the next frame has no reference. top_truncated_in_tail
       drops a pending frame after a cut in the tail
     - DR-4
   * - top_drop_sweep
     - Runs of one to five lone start beats and frames cut at random rows and
       pixels, each dropped while pending within one memory read latency, with
       and without a reference, at L = 1 to 4, W = 5 to 11 and K = 1 to 3, and
       an ABORT at a random cycle or in the padding of a short line
     - Every short frame dropped and its pyramid written, every frame ends,
       the frames after a run have no reference and then match the model, an
       aborted frame's later rows are stray and REF_VALID is 0 after it
     - top_drop_sweep. top_drop_two_beats, top_drop_three_beats and
       top_drop_four_starts are directed runs of two and three lone start
       beats and of cut frames dropped behind a frame in the back end, and
       top_drop_abort_padding lands an ABORT in the padding of a short line
     - DR-4
   * - top_geometry_change
     - WIDTH, HEIGHT, LEVELS, a base, an offset and a pitch changed with frames
       in flight and while idle, both source modes
     - Rejected while in flight, accepted when idle without a reference
     - top_geometry_change
     - DR-5
   * - top_take_same_cycle
     - A stream frame start moved cycle by cycle across the take of a pending
       frame by the back end
     - Before the take the pending frame is dropped, from the take on it runs
       on its own configuration and the new frame runs against it
     - top_take_same_cycle, from 6 cycles before to 2 after the first
       ROW_PROGRESS read that shows the take. The take itself is not visible
       at the ports, so the start in its exact cycle is one of the attempts
       but is not singled out
     -
   * - top_drop_race
     - A stream start beat accepted at every cycle from 4 cycles before the
       last flow write response of the frame in the back end to 4 cycles after
       the take of the pending frame, each pass from reset at a fixed latency
     - A frame pending in the accept cycle, by the read timing of STATUS, is
       dropped and the new frame has no reference. Either outcome where the
       take meets the start. Counters, records, words and pyramids agree
     - top_drop_race, param_width320_drop_race
     -
   * - top_start_take
     - Memory-source STARTs idle, behind a busy front end and rejected, with
       STATUS read back to back at every cycle phase, and a polling driver
     - Every read shows the START held or taken and counted, never neither.
       Every START starts one frame or counts one rejection
     - top_start_take, top_start_driver, param_width320_start_take,
       param_width320_start_driver
     -
   * - top_status_events
     - STATUS and three other registers read back to back around frame
       starts, ends, a drop, a truncation, a rejection, an abort of two frames
       and an SLVERR, at every read phase
     - Records change one cycle before their interrupt output rises, every
       STATUS read is a state of the scenario in order, and the fields of one
       event change in one read
     - top_status_events_frames, top_status_events_errors and their
       param_width320_status_events_* forms
     -
   * - top_status_ref
     - STATUS read back to back around an ABORT (frame in the front end, in
       the back end, pending, memory START held), an SLVERR on a pyramid or a
       flow write, ENABLE cleared (engine idle and busy), a truncation and
       ``rst_n`` (mid-frame and in a drain), each event at every offset of the
       read round, with and without the prior map in use
     - The first STATUS read after an ABORT write shows START_HELD,
       REF_VALID and PRIOR_VALID 0, and DRAINING 1 if it follows the write
       back to back, and earlier reads the state before. After an error
       response the first STATUS read that shows any of these shows REF_VALID
       and PRIOR_VALID 0 within 16 cycles (a testbench bound), and DRAINING 1
       unless the drain has ended. DRAINING 0 there fails if a transaction
       was open at the memory port in the cycle before the read, or if the
       next FRAMES_ABORTED read does not count frame 1. Frame 1 may be counted
       later when the back end has issued a flow write of it and the read
       shows BACK_BUSY 1.
       AXI_ERR_INFO.VALID and INT_STATUS.AXI_ERROR change in that read. From
       the first STATUS read with DRAINING 0, FRAMES_ABORTED counts every
       aborted frame but at most one, and that one is counted before the
       first STATUS read with BUSY 0. No STATUS read after FRAMES_ABORTED
       counts them all shows DRAINING. No read after the CTRL write that clears
       ENABLE shows either flag. Both flags read 0 from the read that shows
       INT_STATUS.TRUNCATED. Every read after ``rst_n`` falls shows STATUS,
       LINE_CYCLES and BP_CYCLES at 0. The 16x8 frames of the reset test meet
       no stream backpressure, so BP_CYCLES reads 0 before the fall as well
       and is checked only for staying 0
     - top_status_ref_* (6), param_width320_status_ref_* (6)
     -
   * - top_status_front
     - STATUS read every fourth cycle, with FRAMES_STARTED and FRAMES_DROPPED
       or FRAMES_REJECTED between, around stream starts on an idle engine and
       behind a busy back end, a start that drops a pending frame, the take of
       a pending frame when the back end ends on its own schedule and when
       held flow responses are let go, stream starts rejected for LEVELS 0
       with the front end idle and busy (beats one a cycle and with gaps), and
       memory-source STARTs idle, behind a busy front end, behind a pending
       frame and rejected, the start beat that ends a drop, and with
       PRIOR_ENABLE set an accepted start that sets the prior flag and a
       rejected one that clears it. Eight passes from reset, each with the
       reads one cycle later
     - Every read shows the state before or after each event, never a mix,
       and never the state before once a read has shown the state after. The
       fields of a start change in the read that first shows it counted,
       START_HELD reads 1 until then, DROPPING rises with the rejected start
       while its beats arrive one a cycle, and no read shows PENDING 1 with
       BACK_BUSY 0. DROPPING is left free after a rejection whose beats have
       gaps, because the interface does not say whether a gap inside a dropped
       line holds a discarded beat
     - top_status_front_take, top_status_front_reject,
       top_status_front_memory, top_status_front_prior and their
       param_width320_status_front_* forms
     -
   * - top_status_take
     - ROW_PROGRESS and STATUS read in turn back to back while frame 0 ends
       with frame 1 pending behind it. The last flow write response of frame
       0 is held and let go at a chosen cycle N, and an ABORT write completes
       from N-4 to N+7, an SLVERR on frame 1's last pyramid write is accepted
       from N-6 to N+6 (never at N, as both use the B channel), or the start
       beat of frame 2 is accepted from N-4 to N+7. Each offset runs four
       passes from reset, the reads moved one cycle each. A directed run
       ends frame 45 at N with frame 46 pending, completes an ABORT at N+3
       and reads ROW_PROGRESS at N+6 and N+8
     - ROW_PROGRESS never goes back, never counts a row before its write
       response has been accepted, and shows 0 rows in the first read of a
       new frame. It never shows frame 1 where the records show that the back
       end did not take it: frame 0 aborted by a drain that began before N,
       or frame 1 dropped. No STATUS read shows frame 1 pending after a
       ROW_PROGRESS read has shown it, and once STATUS has shown its take
       (BACK_BUSY 1, PENDING 0, no drain) ROW_PROGRESS shows it. The first
       STATUS read after the ABORT shows DRAINING 1 and REF_VALID 0, and the
       first that shows REF_VALID cleared by the error shows DRAINING 1 or no
       frame in flight. Counters,
       LAST_FRAME, INT_STATUS, AXI_ERR_INFO, STATUS and ROW_PROGRESS after
       the pass agree with the outcome, and an aborted frame keeps the rows
       that completed before the abort. In the directed run every
       ROW_PROGRESS read from N on returns frame 45 with 8 rows
     - top_status_take_pending_abort, top_status_take_abort_before (ABORT
       before N), top_status_take_abort (from N), top_status_take_error,
       top_status_take_error_drain (the drain check, SLVERR from N+1 to N+6),
       top_status_take_start and their param_width320_status_take_* forms
     -
   * - top_status_abort
     - Frame 0 waits in the back end for its flow write responses while
       frame 1, 8 idle cycles behind it, ends its input and waits as
       pending. An ABORT write completes at once after a STATUS read of
       0x0002002D with the responses fixed at 600 cycles, from 3 cycles
       before to 6 after frame 0's last flow response (held and let go at a
       chosen cycle), from that response to 3 cycles after it with frame 1
       without a reference, so that nothing is outstanding and the drain ends
       at once, or from 3 cycles before to 5 after frame 1's last pixel. An
       SLVERR on frame 0's last flow write, with frame 1's last pyramid
       response held, meets a start beat from 2 cycles before to 3 after it.
       Every case runs two or four passes from reset, the reads moved one
       cycle each
     - From the first read after the ABORT, and from the first read that
       shows the error (INT_STATUS.AXI_ERROR or DRAINING), no STATUS read
       shows PENDING, REF_VALID, PRIOR_VALID or START_HELD 1. The first read
       after the ABORT shows DRAINING 1, and after the read of 0x0002002D it
       returns 0x00020045. DRAINING does not rise again, NEXT_FRAME does not
       move, and no read shows PENDING with BACK_BUSY 0. ROW_PROGRESS never
       shows frame 1 unless frame 0 ended before the ABORT, and then with 0
       rows. Counters, LAST_FRAME and STATUS after the drain agree with the
       outcomes
     - top_status_abort_drain, top_status_abort_at_once,
       top_status_abort_take, top_status_abort_front, top_status_abort_error
       and their param_width320_status_abort_* forms
   * - top_abort_response
     - ABORT write completing at edge N, with one marked AXI transaction
       accepted from N-3 to N+3 at a memory latency of 200 cycles: a frame's
       last flow write response, a pyramid write response (level 0 and
       level 1), an SLVERR on a pyramid write, and the first or last beat of a
       band read. The directed case has frame 18 of 16x8 frames at one level
       with frame 19 behind it and the last response at N+1
     - A response accepted at N ends its frame complete, and one accepted
       later is discarded, so no ROW_PROGRESS read after the ABORT shows a row
       whose response came after N, and the read after the drain shows every
       row completed by N (0x00120007 in the directed case). The counters and
       LAST_FRAME agree with the frames ended by N, an SLVERR accepted in the
       drain is captured with a count of 1, the pyramid interlocks hold, and a
       frame without a reference and a complete one after the drain match
       the model
     - top_abort_response_* (8) and param_width320_abort_response_* (2)
     -
   * - top_abort_beat
     - ABORT completing from 3 cycles before to 3 after a start beat after
       idle, and against a mid-row beat, a row end, the frame end, the padding
       of a short line, extra rows, a waiting start beat and source read beats
     - A start beat accepted in the cycle of the ABORT is stray, no extra row
       or line event is counted from the abort, and the frames after it match
       the model
     - top_abort_beat_* (14), top_abort_beat_issue_l1_sim and
       param_width320_abort_beat_* (14)
     -
   * - top_enable_mid_frame
     - ENABLE cleared in the middle of a frame, a frame streamed while it is
       0, then ENABLE set again
     - The frame in flight completes, the next is not started or counted, the
       one after has no reference
     - top_enable_mid_frame. top_first_frame toggles ENABLE while idle
     -
   * - top_mode_switch
     - SOURCE_MEMORY switched both ways between frames and during a frame
     - ``s_axis_tready`` follows the live select when the front end is idle,
       the frame in progress is unaffected, no hang
     - top_mode_switch
     - DR-6
   * - top_source_error_restart
     - DECERR on a source read, then a corrected START
     - Error captured with client 3, abort, next START runs
     - top_source_error_restart
     - DR-6
   * - top_coarse_store_stall
     - DRAM latency stall on level-0 band reads while coarse rows are ready
     - Every word, no coarse row overwritten while referenced
     - top_coarse_store_stall.
       sched_slow_j_96x64_l4_w11_k1 and two more sched tests at the unit level
     - DR-7
   * - formal_sched_ready
     - Proof of the whole scheduler, one frame of 16 to 64 by 8 to 16 pixels,
       one or two levels, W = 5, K of 1 to 3
     - No pixel is issued before its coarse flows, I rows and J rows are
       present, or after they are released, and at most two level-0 rows hold
       a flow row buffer
     - ``sched`` proof, task ``ready`` of ``make formal``, bounded at depth
       41. The first pixel-iteration of a frame issues in cycle 38, so the
       proof checks the first issues of a frame and leaves out a second group
       or row, the hand-over between levels, every release and the frame end.
       The ``row`` proof shows without a bound that a row is granted only when
       its inputs are present. ``a_issue_i_present``, ``a_issue_j_present``,
       ``a_issue_coarse_complete``, ``a_issue_i_held`` and ``a_issue_j_held``
       check every issue in the scheduler's unit tests and every top-level
       test. The row buffer limit has no concurrent form
     - DR-7
   * - formal_sched_order
     - As formal_sched_ready
     - Every pixel of every level is solved exactly K times, and every level-0
       result is emitted once, in raster order, with its line and frame end
       flags
     - ``sched`` proof, task ``order`` of ``make formal``, bounded at depth
       41, which reaches the first iteration of the first pixels and the first
       level-0 result (cycle 40). A second iteration, a row end and a frame
       end, where the count of final updates applies, lie beyond it. The
       concurrent forms at the end of ``dof_sched`` (``a_first_in_order`` to
       ``a_frame_solved``) check whole frames in the scheduler's unit tests
       and every top-level test. The frame end flag has no concurrent form
     -
   * - formal_sched_watch
     - Proof of the whole scheduler, any number of frames one after another,
       each of 16 to 64 by 8 to 16 pixels, one or two levels, W = 5, K of 1
       to 3, with a watched pixel and a coarse pixel chosen by the solver
     - The readiness, iteration and result order properties of
       formal_sched_ready and formal_sched_order, stated for the watched
       pixel, and no result after the frame end flag
     - ``sched`` proof, task ``watch_bmc`` of ``make formal``, bounded at
       depth 41, which reaches the first issues of the first frame and no
       watched result. The unbounded ``watch`` (k-induction, with the row
       buffer count as an invariant) and ``watch_pdr`` tasks of
       ``make formal-long`` do not close.
       ``a_result_once`` and the concurrent forms of formal_sched_ready and
       formal_sched_order check every pixel in the scheduler's unit tests and
       every top-level test
     -
   * - formal_coarse_store
     - Proof
     - No coarse-store row overwritten before its last reader
     - the ``coarse`` proof, unbounded (``make formal``), for the level-1
       store of a two-level build and every level of a four-level build, with
       the grant rules of the ready unit proved by the ``row`` proof. The ordering of the
       issue unit's fetches, results and done rows is taken as given
       (formal/README.rst). ``a_read_own_row`` checks the same property in the
       scheduler's unit tests and every top-level test
     - DR-7
   * - top_full_hd_latency
     - 1920 x 1080, L = 4, W = 11, K = 1, 45-line blanking, DRAM latency random
       up to 2 us, four frames
     - No backpressure, every row acknowledged within 96 line periods of its
       input row, LINE_CYCLES = 7810
     - not in CI. ``make measure-1080p`` runs three such frames at 16 line
       periods of blanking (measure_1080p_random) and reports both figures.
       Its last run, on the release RTL, met both targets
     - DR-8
   * - formal_row_bound
     - Proof of the issue and rate logic and of the ready and group logic,
       frames up to 64 x 16, one or two levels (the ready and group logic also
       in a four-level build), slots of 2 and 3 cycles
     - Each group issues its last pixel-iteration in the schedule's slot, a
       queued group whose coarse rows are complete waits at most 48 cycles
       (the concurrent form allows 88, for an early row that waits for its
       coarse rows), and a started group waits for
       contexts of an earlier group only in its first 16 cycles. A
       row is granted only when its inputs are present, within 3 cycles, and
       its first group is offered within 8. Each level-0 row's last result
       leaves the scheduler within its bound after its inputs are present
       (formal/README.rst)
     - the ``rate`` and ``row`` proofs, unbounded (``make formal``), which
       give 1,067 of the 1,326 cycles of the bound at 64 x 16, L = 2, W = 5,
       K = 1. The G side's answer time, grad's group acceptance and the
       solver's latency are outside the proofs, so the bound of a whole row
       is not proved. ``a_row_bound``, ``a_group_slots``, ``a_group_gap``,
       ``a_context_wait`` and ``a_grant_wait`` check it in the scheduler's
       unit tests and every top-level test
     - DR-8
   * - top_max_width
     - 1920 x 8 frames, the default MAX_WIDTH, L = 2, W = 5, from the stream
       and from DRAM
     - Every word and pyramid row
     - top_flow_1920x8 and top_memory_source_1920
     -
   * - syn_default_macros
     - Synthesis of the default build
     - Macro capacity within 1,048,576 bytes, with the capacity and fill of
       every store
     - ``make synth``, outside CI, whose summary fails when the macro
       capacity exceeds the budget. ram_macros, ram_macros_rows,
       ram_deep_macro and ram_macro_widths check the plan of four array
       shapes
     - DR-9
   * - syn_layout_flops
     - Synthesis of the MAX_WIDTH 640, V_RANGE 15 build, whole or one unit
       (``PNR_TOP``)
     - No store mapped to flops except those under 4,096 bits
     - ``make pnr-flops`` on the netlist of ``make pnr-synth``, outside CI.
       It counts the register bits of every RAM wrapper array and FIFO and
       fails when one holds more than 4,096
     - DR-9
   * - top_min_blanking
     - 1920 x 1080 back-to-back frames at 16 line periods of blanking, heights
       1080 and 1077, random DRAM latency up to 2 us
     - No backpressure, latency target held
     - top_min_blanking_87 and top_flow_l4_w9_12bit, 160 x 87 and 160 x 90 at
       L = 4, W = 9, K = 1 with 16 line periods of blanking, fail on any
       stream backpressure. The 1920 x 1080 runs and the latency target are
       not in CI
     - DR-10
   * - top_checkerboard
     - Full-scale 12-bit checkerboard at W = 11, both input modes
     - Confidence byte and flow against the model
     - top_checkerboard (12-bit) and top_checkerboard_8bit.
       grad_checkerboard_w11 and solve_checkerboard_w11 at the unit level
     - DR-11
   * - top_flow_w5_k3
     - Flow at K = 3 for W = 5, 7 and 9, the loop closed through the real warp
       and solver
     - Every flow word against the model
     - top_flow_w5_k3, top_flow_w7_k3 and top_flow_w9_k3 (W = 11 in
       top_flow_l4_w11_k3)
     -
   * - top_config_check
     - Memory-source starts with WIDTH, HEIGHT, LEVELS, ITERATIONS and every
       pitch at and one step beyond the limits of the configuration check
     - Accepted or rejected as doc/interface.rst gives
     - top_config_check, each accepted start aborted 20 cycles after it.
       top_abort_after_memory_start runs the same starts with the ABORT in
       the next access
     -
   * - csr_cfg_hold
     - Unit: frame starts between the two halves of a base write, with and
       without CFG_HOLD, and CFG_HOLD set before any accepted frame
     - Copy is entirely old or entirely new with CFG_HOLD, rejected when no
       frame was accepted
     - csr_cfg_hold
     - DR-12
   * - top_cfg_hold
     - Stream frames while software rewrites all bases under CFG_HOLD
     - Every frame writes to the old or the new layout as a whole
     - top_cfg_hold
     - DR-12
   * - top_slow_pyramid_writes
     - AW and W backpressure on ID 0 long enough to fill the I stores
     - ``s_axis_tready`` falls, every pyramid row and flow word correct
     - top_slow_pyramid_writes, which holds every AXI ready low from frame 1's
       first row until the stream has stalled for 2,000 cycles, so band reads
       and flow writes stall as well. top_slow_pyramid_only holds only the
       readies of ID 0 until the same stall, and requires band reads to be
       accepted meanwhile
     - DR-13
   * - top_engine_reset_mid_traffic
     - ``rst_n`` alone during a frame, with AXI bursts outstanding, a pending
       frame and an APB access in progress, then three frames
     - Ports closed from the pin edge, register file kept, STATUS cleared,
       frame number 0, first frame no reference, then valid
     - top_engine_reset_mid_traffic, top_engine_reset_irq_pending with frame
       0's FRAME interrupt pending at the reset, and top_engine_reset_all_busy
       with pyramid writes, flow writes and band reads all outstanding. Every test checks that no port offers a handshake from the
       pin edge until the modelled synchronizer releases
     - DR-14
   * - top_register_reset_mid_traffic
     - ``presetn`` alone during a frame, with interrupts pending and an APB
       access in progress
     - Frames in flight complete with correct words, registers at reset values,
       ENABLE 0 stops new frames, later events recorded
     - top_register_reset_mid_traffic, and top_register_reset_running with one
       frame in the back end and the next in the front end.
       top_reset_in_drain_register, also with seeds 104 and 105
       (top_reset_in_drain_register_seed104 and _seed105), applies ``presetn``
       while an AXI error drains, and the aborted frame must be recorded in
       the reset registers when the drain ends. csr_abort_across_reset ends
       the frame while the register file is in reset (unit level)
     - DR-14
   * - top_access_after_engine_reset
     - APB write of CMD.START and a read of STATUS in the first cycle after
       ``rst_n`` rises
     - ``pready`` low until the internal reset releases, the START is acted
       on, the read returns the reset state
     - top_access_after_engine_reset
     - DR-16
   * - top_access_after_register_reset
     - APB read of ID and write of CTRL in the first cycle after ``presetn``
       rises
     - ``pready`` low until the internal reset releases, then reset values and
       the write takes effect
     - top_access_after_register_reset, top_reset_release
     - DR-16
   * - top_register_reset_in_access
     - ``presetn`` falling between the edges of the first access cycle of a
       CTRL read, and later of an INT_ENABLE write, with one frame in the back
       end and the next in the front end
     - ``pready``, ``prdata``, ``pslverr`` and the interrupts are low from the
       fall and at every edge before R4. Each access completes at R4, the read
       returning 0 and the write taking effect. The register file is then at
       its reset values apart from INT_ENABLE, both frames complete, the next
       frame has no reference and the one after is valid
     - top_register_reset_in_access
     - DR-25
   * - top_stream_after_engine_reset
     - Stream beat with ``s_axis_tuser`` presented in the first cycle after
       ``rst_n`` rises
     - Not accepted before the internal reset releases, then starts a frame
     - top_stream_after_engine_reset
     - DR-14
   * - top_reset_mid_traffic
     - Each reset pin alone, falling between two clock edges while frame 1
       is in mid-frame with pyramid or flow writes and band reads
       outstanding and an APB read in its access phase, then two frames
     - From one time unit after the fall, before any edge, and at every edge
       up to R3 of the release: ``pready``, ``prdata`` and ``pslverr`` low,
       for ``rst_n`` also every AXI valid and ready and ``s_axis_tready``
       (up to R4), for ``presetn`` every interrupt. The read completes at R4 with the value
       after the reset. After ``rst_n`` every register of the register file
       as before it, the engine state at 0, the interrupts following
       INT_STATUS and INT_ENABLE, no AXI request before the next frame start
       and frame numbers from 0. After ``presetn`` (CTRL cleared first) the
       register file at its reset values and frame 1 complete with every
       word, no stream backpressure, and its end recorded in the reset
       registers. Then a frame without a reference and a valid one
     - top_reset_engine_mid_traffic and top_reset_register_mid_traffic
     - DR-14
   * - top_reset_clock_stopped
     - The sequence of top_reset_mid_traffic with the clock held low in the
       access phase of an APB access or high in its setup phase. The pin
       falls, and rises again either before the clock restarts or four
       cycles after it, with a read or with a write of ROW_IRQ (``rst_n``)
       or FRAME_SIZE (``presetn``) in progress
     - The checks of top_reset_mid_traffic, also after ten time units with
       the clock stopped and after a release with the clock still stopped,
       with R1 the first edge after the restart. A write in progress is
       applied and a read returns the value after the reset. With CTRL left
       set at ``presetn``, frame 1 still completes
     - top_reset_engine_clock_stopped, top_reset_engine_clock_restart,
       top_reset_register_clock_stopped and top_reset_register_clock_restart
     - DR-14
   * - top_reset_first_access
     - After ``rst_n``: a ROW_IRQ write set up in the first cycle after the
       release with a frame start waiting at the stream port since the pin
       was low, then a STATUS read, then a memory-source START, each in the
       first cycle after a release. After ``presetn``: a frame start
       presented across the reset with CTRL at 0, a FRAME_SIZE write, then
       after a second reset a FRAME_SIZE read. Also with the pin low for one
       clock period
     - Each access completes at R4 and the waiting frame start is accepted
       at R5 exactly, the write takes effect, the START and the frame start begin frame 0
       without a reference and its words and pyramid match, the frame
       presented across ``presetn`` is accepted and dropped without a count,
       and the frames after the second ``presetn`` run from the reset values
     - top_reset_engine_first_access, top_reset_register_first_access,
       top_reset_engine_first_access_one_period and
       top_reset_register_first_access_one_period
     - DR-16
   * - top_reset_interconnect
     - ``rst_n`` falls between two edges while ``m_axi_awvalid`` is high, or
       while ``m_axi_wvalid`` is high inside a write burst whose first beats
       the memory has taken, and the memory model resets with the pin at
       once, without a clock
     - Every AXI valid low from the fall, the memory holds no request or
       write beat afterwards, no AXI request reaches it before the next frame
       start, and the next two frames write exactly their own words and
       pyramid rows
     - top_reset_interconnect and top_reset_interconnect_in_burst
     - DR-14
   * - top_odd_sizes
     - Widths and heights of 17, 33 and 63 at L = 3 and 4, and frames
       truncated at an odd row
     - Level sizes rounded up, pyramid rows in DRAM at the level rule, every
       word against the model
     - top_odd_17x33_l4, top_odd_63x17_l3 and top_odd_33x63_l4, and
       top_odd_cut7_l4 for the cut at an odd row. The top_random tests draw
       widths that are mostly not multiples of 16. pyr_noise_75x37_l4, pyr_noise_17x5_l4
       and pyr_cut_33x20_l3 check the pyramid rows at the unit level
     - DR-15
   * - csr_registers
     - Unit: every offset read and written with all strobe patterns, unmapped
       offsets, reads of read-only fields
     - Reset values, access types, ``pslverr`` only on unmapped offsets
     - csr_registers, with one partial strobe pattern
     -
   * - csr_w1c_race
     - Unit: W1C of each INT_STATUS bit and of AXI_ERR_INFO.VALID in the cycle
       of its event
     - Bit stays set, new error captured
     - csr_registers, for the LINE event only. top_axi_error_clear_same_cycle
       and top_axi_error_info_clear_same_cycle move a W1C of AXI_ERROR and of
       AXI_ERR_INFO.VALID from 3 cycles before to 6 cycles after a second
       error response, top_stray_clear_same_cycle,
       top_extra_rows_clear_same_cycle and top_invalid_config_clear_same_cycle
       move a W1C of STRAY, EXTRA_ROWS and INVALID_CONFIG around the beat that
       sets the bit again, top_line_clear_same_cycle moves one of LINE around
       the end of a short line, top_truncated_clear_same_cycle one of
       TRUNCATED around the frame start that cuts the frame before,
       top_dropped_clear_same_cycle one of DROPPED around the start that drops
       a pending frame, and top_frame_clear_same_cycle does the same for
       FRAME. ROW is met by the random tests
     -
   * - csr_copy_race
     - Configuration and CTRL writes completing one cycle before, in and one
       cycle after the cycle of a frame start
     - Only the write before reaches the frame
     - top_copy_race_* at the top level, one run per register: FRAME_SIZE,
       FLOW_CFG, ROW_IRQ, both halves of both pyramid bases and of FLOW_BASE,
       FLOW_PITCH, PYR_OFFSET and PYR_PITCH of levels 0 to 3 (levels 2 and 3
       at L = 4), CTRL clearing ENABLE and CTRL setting CFG_HOLD.
       top_copy_same_cycle writes CTRL and FLOW_BASE_LO in the start cycle.
       SRC_BASE and SRC_PITCH are not
       covered, because they are used only in memory-source mode, where the
       start follows the CMD write and no other access can complete in the
       cycle before it or in its cycle. SOURCE_MEMORY is not covered, because
       setting it closes ``s_axis_tready``, so no stream start can meet it.
       Level 4 exists only in the MAX_LEVELS 5 build and is not run
     -
   * - csr_commands
     - Unit: START while busy, while held, while disabled, START with ABORT,
       ABORT while idle
     - Held one deep, ignored as specified, abort before start
     - csr_registers: START while disabled and while busy, ABORT of a held
       START. top_start_with_abort writes START and ABORT in one access while
       a memory-source frame runs. top_abort_before_start,
       top_abort_at_start and top_abort_after_start complete an ABORT one
       cycle before, in and one cycle after the cycle in which a frame's
       ``s_axis_tuser`` is accepted. top_abort_idle_start_1 to _3 complete it
       one to three cycles after a start that follows idle, so that the drain
       ends at once and the start beat reaches the front end after it.
       top_abort_sweep completes an ABORT at every cycle from 0 to 40 after
       the start beat of a frame that follows idle, and
       top_abort_sweep_before at every cycle from 1 to 40 before the start
       beat of a frame that follows one in the back end, with a memory
       latency of 20 to 60 cycles. There STATUS is read back to back from the
       ABORT, and a first beat accepted while DRAINING still read 1 must be
       dropped and one accepted after DRAINING read 0 must start a frame.
       Each checks the outcome counters,
       LAST_FRAME, STRAY_PIXELS, INT_STATUS and the interrupt lines after the
       drain, and that no AXI request starts from the second cycle after the
       abort. A frame without a reference follows every abort, and every
       tenth offset a frame against it, whose words are compared with the
       model. top_pad_abort completes an ABORT three cycles after the tlast
       of a one-pixel line, so that the drain ends while the front end still
       pads it. The rows after it must be counted as stray, REF_VALID must
       read 0 and the next frame must have no reference.
       top_held_start_rules holds a START across
       ENABLE falling and rising while the front end is busy, discards one
       when SOURCE_MEMORY is 0 as the front end becomes idle, and writes
       START with ENABLE and with SOURCE_MEMORY at 0
     -
   * - top_line_cycles
     - LINE_CYCLES read after frames with every window, K and level count, at
       several widths, in each WARP_ROWS build
     - Value equals the formula of doc/interface.rst
     - every sched test (every window, K 1 to 3, WARP_ROWS 1, 2 and 4) at the
       unit level, and the top-level flow tests with K = 1. top_timing_bounds
       checks 0 before the first frame and the new figure 4,096 cycles after
       the back end takes a frame of another configuration, and the FRAME
       interrupt within 8,192 cycles of each frame's last write response
     -
   * - csr_interrupts
     - Every source with its enable off and on, and the clear of each
     - Each output one cycle after status and enable, ``irq_error`` is the OR
       of the error bits
     - top_interrupts: the nine sources with every enable off, then each
       source enabled alone, with the others and cleared, sampled at the
       three edges after each write, then the events again with every
       enable on and INT_STATUS read back to back, each output compared with
       every read. csr_registers checks irq_error for the LINE event
     -
   * - csr_prior_registers
     - Unit: FLOW_CFG.PRIOR_ENABLE, PRIOR_OFFSET, PRIOR_PITCH and
       FRAMES_PRIOR at reset and written with each byte strobe,
       STATUS.PRIOR_VALID, frame starts with and without CFG_HOLD, the back
       end taking a frame, and each reset alone
     - Reset values 0, writable bits as doc/interface.rst gives them,
       FRAMES_PRIOR read only. The three fields are copied at a frame start
       like every other field. The registers are kept by ``rst_n`` and cleared
       by ``presetn``
     - csr_prior_registers. csr_registers also reads 0x04C, 0x200 and 0x204
       at reset and writes the two prior registers like every other
       read-write register
     -
   * - csr_prior_check
     - Unit: frame starts with PRIOR_ENABLE at 1920 pixels wide and LEVELS 1 to
       MAX_LEVELS, PRIOR_PITCH at 4 x W(L-1) and one step below, and widths
       whose coarsest level is rounded up (17, 968, 1000 and 1912)
     - Rejected exactly where W(L-1) is above PRIOR_MAX_WIDTH or PRIOR_PITCH is
       below 4 x W(L-1), with FRAMES_REJECTED and INVALID_CONFIG. The same
       starts without PRIOR_ENABLE are accepted
     - csr_prior_check. In the default build LEVELS 1 to 3 are rejected and
       LEVELS 4 is accepted at 1920 pixels wide
     - DR-30
   * - csr_prior_layout
     - Unit: PRIOR_OFFSET or PRIOR_PITCH changed while a frame is in the front
       end, pending or in the back end, with PRIOR_ENABLE 0 and 1, then with
       nothing in flight
     - Rejected in flight and accepted once idle. A change of PRIOR_ENABLE
       alone is accepted in flight
     - csr_prior_layout
     -
   * - csr_prior_records
     - Unit: frame ends of every outcome with and without the prior flag, four
       ends back to back, three frames aborted during a drain, and each reset
       alone
     - LAST_FRAME.PRIOR as reported for every outcome, also after the replay
       of aborted frames. FRAMES_PRIOR counts complete and truncated frames
       with the flag, at the edge at which their outcome counter counts, and
       no dropped, aborted or no-reference frame. Both are kept by ``rst_n``
       and cleared by ``presetn``
     - csr_prior_records
     -
   * - top_status_dropping
     - Stray beats before the first frame, a clean frame, a rejected start,
       an aborted frame and the frame after it, with STATUS read back to back
     - DROPPING set only while discarded beats are held, and 0 once the input
       has stopped
     - top_status_dropping
     -
   * - ingest_line_errors
     - Unit: short and long lines, ``s_axis_tuser`` with ``s_axis_tlast``,
       early ``s_axis_tuser`` on an empty line
     - Padding, dropping, SHORT_LINES, LONG_LINES, rows received
     - ingest_malformed, ingest_malformed_seed5, ingest_malformed_seed9.
       top_malformed_stream, top_short_line and top_long_line at the top
       level, and top_tuser_mid_line
     -
   * - ingest_extra_and_stray
     - Unit: rows past HEIGHT, beats before the first ``s_axis_tuser``,
       beats during a drop and while disabled
     - EXTRA_ROWS, STRAY_PIXELS, no count while disabled
     - ingest_malformed, ingest_malformed_seed5, ingest_malformed_seed9
     -
   * - ingest_backpressure_count
     - Stalls inside and outside a frame, and beats while ENABLE is 0
     - BP_CYCLES counts only inside the frame and saturates
     - top_backpressure_count: a frame while ENABLE is 0, a frame stalled
       inside for at least 1,500 cycles by held AXI readies, a memory-source
       frame (0), and a stream frame that waited at the closed port before
       its start, each compared exactly with the stream's count. Saturation is
       not checked, because the 32-bit count needs 2^32 stall cycles.
       ingest_backpressure stalls the output at the unit level but does not
       check BP_CYCLES
     -
   * - axi_bursts
     - Unit: rows at every 64-byte offset within 4 KB, lengths not multiples
       of 16 bytes
     - Cuts at 256-byte boundaries, no 4 KB crossing, strobes, 64-byte read
       blocks
     - every axi test, in which the memory model checks alignment, length,
       wlast and 4 KB crossings. The 256-byte cut is not checked
     -
   * - axi_outstanding
     - Unit: AW, W, B, AR and R stalls with every client busy
     - At most 16 writes, 16 band reads and 8 source reads outstanding,
       ``m_axi_bready`` high, W in AW order, read data always drains
     - axi_random_latency, axi_random_latency_seed2 (peak of 16, 16 and 8
       outstanding), axi_heavy_backpressure
     - DR-8
   * - axi_error_drain
     - Unit: SLVERR and DECERR for each ID, two in one cycle, during a drain
     - First error captured, no request after the abort, drain completes
     - axi_write_slverr, axi_read_decerr, axi_abort. At the top level,
       top_flow_write_error,
       top_flow_write_decerr, top_pyramid_write_error,
       top_pyramid_write_decerr, and, with bursts of every client outstanding
       at the error, top_flow_write_error_busy, top_pyramid_write_decerr_busy,
       top_band_read_slverr, top_band_read_decerr, top_source_read_slverr and
       top_source_read_decerr. Each checks the capture and a count of one,
       then a frame without a reference and a valid frame.
       top_two_errors_same_cycle accepts an SLVERR on a pyramid write and a
       DECERR on a band read in one cycle (the write captured, COUNT 2), and
       top_abort_error_before, top_abort_error_same_cycle and
       top_abort_error_after place an SLVERR one cycle before, in and one
       cycle after an ABORT's cycle (one abort, the error captured in the
       same cycle)
     -
   * - formal_axi_bursts
     - Proof of the AXI master at the default outstanding limits, with free
       response codes, aborts and resume commands and a legal memory
     - Every burst is issued once and retired once, no response is lost or
       repeated, also across aborts and errors, and the channel, length and
       4 KB rules hold
     - ``axi`` proof, tasks ``bmc`` (depth 12), ``data`` (depth 10) and
       ``abort`` (depth 14) of ``make formal``. The master issues at most one
       address every two cycles, so these depths reach five to seven bursts a
       channel, with aborts and errors at any cycle among them, and none of
       the outstanding limits, which ``limits_cover`` reaches in cycles 21
       (source reads) and 37 (writes and band reads). The ``watch`` task of
       ``make formal`` proves the burst counts, the limits and the issue and
       retirement of every burst unbounded, with a watched burst per
       identifier (k-induction at depth 6), and ``rules`` adds the page,
       length and stability rules. The unbounded ``full`` and
       ``prove`` tasks on every property run outside ``make formal`` and have
       not completed on the current RTL. The assertions at the end of
       ``dof_axi`` check the burst counts, the channel, length and 4 KB rules,
       the issue and retirement of every burst, the drain and the rows and
       read beats counted through aborts in every top-level test, and formal_sva_axi, formal_sva_axi_abort and
       formal_sva_axi_errors bind the whole checker into the unit testbench
     - DR-17, DR-18
   * - post_prior_rows
     - Unit: prior results at L = 1 (the level-0 stream itself), 2, 3 and 4,
       coarsest widths of 3 to 240 words (3, 5 and 17 among them), both
       pyramid buffers, map origins whose sum carries between the address
       halves, random write backpressure, results of a row in consecutive
       cycles
     - Every prior word against the word that the testbench builds from the
       result it drove (X and Y sign-extended to 16 bits, zero when
       invalid), the address, byte count, row and prior flag of every
       request, the rows of each kind in order, flow words and statistics as
       without the map, and no waiting prior row passed over by two flow rows
     - post_prior_l1_17x5, post_prior_l3_20x6, post_prior_l3_96x64,
       post_prior_l4_96x64, post_prior_l4_1920x3, post_prior_dense_96x64,
       post_prior_dense_abort_20x6
     -
   * - post_prior_backpressure
     - Unit: both write channels held low for 20,000 cycles in the middle of
       a flow row while the map is still arriving, the same in the middle of
       a prior row while flow rows arrive, and the last beat of every prior
       row held for 300 cycles
     - The buffers of the rows that wait fill and the scheduler stand-in
       waits on its credits, every word after the stall, no prior credit
       before the last beat of its row is taken, every credit back at the end
     - post_prior_stall_96x64, post_prior_stall_behind_prior_96x64,
       post_prior_hold_last_32x12. The top-level case of the review row is
       not written
     - DR-28
   * - post_prior_abort
     - Unit: aborts with prior rows queued behind a held write port, aborts
       in mid-row and at a row end, at L = 1, 2 and 3
     - Queued prior rows dropped and their credits returned, the credit of a
       row cut short restored by the stand-in as the scheduler does, nothing
       of the aborted map written after the abort, the words of the next
       frames
     - post_prior_abort_20x6, post_prior_abort_17x5,
       post_prior_l1_abort_17x5
     -
   * - axi_prior_tags
     - Unit: the prior flag of every request of every client set from its
       client, level and row, with random latency, backpressure and an abort
     - Every write completion and every read response beat returns the flag
       of its request
     - axi_prior_flags, axi_prior_flags_abort. The other axi tests check
       that the flag stays 0
     -
   * - top_abort_at_frame_end
     - ABORT timed to the last write response of a frame, one cycle before,
       in and after
     - Complete when the response is in or before the abort cycle, aborted
       otherwise, exactly one outcome per frame
     - top_abort_at_frame_end_before, top_abort_at_frame_end_same and
       top_abort_at_frame_end_after, with the response one cycle before, in
       and one cycle after the abort's cycle and the next frame pending. At
       unit level sched_abort_last_row_64x16_l3_w9_k1 and
       sched_abort_after_last_row_64x16_l3_w9_k1 abort in and one cycle after
       the last flow row's completion
     - DR-19
   * - top_memory_source
     - Memory-source frames back to back with START written while busy
     - ``s_axis_tready`` low, no drop, source reads at most 8 outstanding
     - top_memory_source_back_to_back, which writes each START as soon as the
       one before it is taken and requires one to be seen held.
       top_memory_source, top_memory_source_pitch (SRC_PITCH of 4,160 bytes)
       and top_memory_source_1920 (1920 x 8, the default MAX_WIDTH). Every
       test checks the outstanding limits of the master
     - DR-26
   * - top_source_reference
     - Stream, memory-source and stream frames, and the reverse, with
       SOURCE_MEMORY switched once the front end of the frame before is idle
     - The second and third frames complete against a reference from the
       other source
     - top_source_reference_stream_first, top_source_reference_memory_first
     - DR-26
   * - top_statistics
     - Frames with known motion, with and without median
     - VALID_COUNT, all 64 tile means, STATS_FRAME, FRAME interrupt after
       statistics
     - top_statistics_median,
       top_statistics_rotate,
       top_statistics_two_object,
       with the median on. top_statistics_rotate_median_off and
       top_statistics_two_object_median_off with it off
     -
   * - top_row_interrupts
     - ROW_IRQ intervals 0, 1, 7 and HEIGHT
     - ROW set at each multiple, ROW_PROGRESS in order
     - top_row_irq_every_row, top_row_irq_7, top_row_irq_height and
       top_row_irq_off. Every flow test checks each rise of ``irq_row``
       against the rows completed in the scoreboard, allowing 64 cycles from a
       row's last write response, and ROW_PROGRESS at every FRAME interrupt
     -
   * - top_random
     - Random legal configurations, blanking, latency and backpressure, one
       generated case per seed
     - Every word, outcome and counter against the model
     - top_random_1 to top_random_10, top_random_18, and top_random_61 to top_random_64,
       which draw PRIOR_ENABLE per seed (on for 61 to 63) and then check the map as
       top_prior_cases. Seed 18 is one of 40 further
       seeds run once outside CI (11 to 50), whose other 39 passed. Seed 18
       found the warp reading an Ix/Iy word of the entering row before grad
       had written it (see the grad_entering tests of dof_grad). Fifteen seeds
       rather than twenty keep the CI time within its budget
     -
   * - top_hunt_shapes
     - Stream frames at 64 x 16 (L = 2) and 160 x 90 (L = 4), and memory-source frames at
       the default source pitch, at 4,160 bytes and at 1920 x 8
     - Every write burst and source read starts at its row address or where the burst
       before it in the row ended, and ends at the next 256-byte boundary or at the row end
       (for reads, the end of the row's last 64-byte block). Every strobe is high but those
       past the row end in its last beat. Write data is never presented while no write
       address is accepted or presented. Band reads stay inside the blocks of a pyramid row,
       and every row that was begun is finished. The memory model accepts data before its
       address, so this rule is the monitor's own
     - top_hunt_shapes_translate, top_hunt_shapes_l4, top_hunt_shapes_memory,
       top_hunt_shapes_memory_pitch, top_hunt_shapes_memory_1920,
       top_hunt_shapes_memory_random_3 and top_hunt_shapes_memory_random_7 (memory-source
       frames of two random cases), and top_hunt_random_51 and top_hunt_random_52 (the
       random test with its per-ID rates). The size and noisy tests below run the same
       monitor. Each stops at the first burst or beat that breaks a rule, with its
       address, expected and actual shape. Outside CI the monitor also ran on 20
       memory-source runs and 20 stream runs with tight pitches and noisy input of the
       random cases of seeds 53 to 92, and on the random test of seeds 93 to 122, and every
       one of those 70 runs passed
     -
   * - top_hunt_sizes
     - 16 x 8 frames at L = 1 to 4 (level 3 is 2 x 1), odd sizes 17 x 9, 33 x 11, 31 x 15
       and 19 x 13 at L = 1 to 4, 1920 x 8 at L = 4 and W = 11, and 17 x 4095 at L = 4
       (two frames)
     - Every word, pyramid row, tile mean and counter against the model, LINE_CYCLES at
       K = 1, and ROW_PROGRESS at 4,095 rows with a VALID_COUNT above 65,535
     - top_hunt_min_16x8_l1 to top_hunt_min_16x8_l4, top_hunt_odd_17x9_l1,
       top_hunt_odd_33x11_l2, top_hunt_odd_31x15_l3, top_hunt_odd_19x13_l4,
       top_hunt_max_1920x8_l4 and top_hunt_tall_17x4095_l4
     - DR-15
   * - top_hunt_noisy_input
     - Random values in the ignored bits of ``s_axis_tdata`` (15:12 in 12-bit mode, 15:8 in
       8-bit mode) on every beat
     - Every word and pyramid row as for clean input
     - top_hunt_noisy_12bit, top_hunt_noisy_checkerboard and top_hunt_noisy_8bit. The
       generated 8-bit cases already carry random upper bits, the 12-bit cases did not
     -
   * - top_hunt_apb_decode
     - Every mapped register read and written at each of its four byte addresses with
       ``pprot`` at 3'b111, unmapped words (the per-level registers past MAX_LEVELS among
       them) at each byte address, and CTRL, INT_STATUS and CMD written with partial
       strobes
     - The same value and no ``pslverr`` at every byte address of a register, ``pslverr``
       and zero data at unmapped words, no register changed by writes of all ones to every
       unmapped word, no wait state outside reset, ``pslverr`` low outside
       a completing cycle, no bit changed behind a low strobe, and a START behind a low
       strobe neither held nor taken. That ``pslverr`` stays low outside the completing
       cycle is read from APB timing; the monitor also runs in every other top_hunt test
     - top_hunt_apb_decode
     -
   * - top_hunt_reset_domains
     - Two frames whose stream outruns the back end, ``rst_n`` alone, two more frames,
       ``presetn`` alone
     - After ``rst_n`` alone STATUS, ROW_PROGRESS, LINE_CYCLES and BP_CYCLES read 0 and
       every register of the register file (records, statistics, counters, capture,
       configuration) keeps its value. After ``presetn`` alone ROW_PROGRESS, LINE_CYCLES and
       BP_CYCLES keep their values, STATUS keeps NEXT_FRAME and loses REF_VALID (ENABLE
       has returned to 0), and every register of the register file reads its reset value
     - top_hunt_reset_domains
     - DR-14
   * - top_hunt_counter_width
     - 100 beats while ENABLE is 0, 70,000 stray beats before the first frame (some with
       ``s_axis_tlast``), a frame, 65,540 one-beat extra rows and a frame
     - Nothing counted while ENABLE is 0, STRAY_PIXELS reaches 70,000, beats with
       ``s_axis_tlast`` before the first frame count as stray and not as extra rows,
       EXTRA_ROWS wraps to 4, and both frames as the model gives
     - top_hunt_counter_width
     -
   * - top_hunt_hold_after_reset
     - A frame, CFG_HOLD set, ``rst_n`` alone, a stream frame, then CFG_HOLD cleared and
       two frames
     - The start under CFG_HOLD is rejected because ``rst_n`` cleared the front copy,
       every beat of it counts as stray, and the next two frames are numbered from 0, the
       first without a reference
     - top_hunt_hold_after_reset
     - DR-12
   * - top_hunt_config_switch
     - Five 64 x 32 frames at L = 3 whose WINDOW, ITERATIONS, MEDIAN_EN, CONF_THRESHOLD
       and INPUT_12BIT change from frame to frame, each FLOW_CFG write made once the frame
       before has its first row accepted, with one line period of blanking so that every
       frame starts while the one before is still in the back end
     - Every word, pyramid row (at the input depth of its own frame) and tile mean against
       the model run with each frame's own configuration and the pyramid of the frame
       before, and LINE_CYCLES of the last configuration. A change outside the geometry
       keeps the reference
     - top_hunt_config_switch
     - DR-12
   * - top_hunt_tight_pitches
     - Every pitch at the smallest value that the configuration check accepts, so rows of
       a region follow one another, at 1920 x 8 and at 33 x 63 with L = 4
     - Every word and pyramid row, and the burst shapes of top_hunt_shapes, so that no
       burst runs on into the next row
     - top_hunt_tight_1920 and top_hunt_tight_odd
     -
   * - top_hunt_many_frames
     - 260 frames of 16 x 8 at L = 2, alternating between two images, memory latency 20 to
       200 cycles
     - Every word and pyramid row of every frame, LAST_FRAME, STATS_FRAME and ROW_PROGRESS
       with frame numbers past 255, and both pyramid buffers reused 130 times
     - top_hunt_many_frames
     -
   * - top_hunt_narrow_rate
     - Two 17 x 512 frames at L = 4, W = 11, K = 1 with a line period of 104 cycles against a
       LINE_CYCLES of 71, memory latency fixed at 20 cycles without backpressure
     - No stream backpressure, as the Schedule rate section of doc/interface.rst gives
       while LINE_CYCLES is below the line period
     - top_hunt_narrow_rate
     -
   * - top_stream_rate
     - Three frames of 17 x 96, 32 x 96 and 64 x 96 at L = 4, W = 11, K = 1, and 17 x 96 at
       K = 2, memory latency fixed at 20 cycles without backpressure. Frame 0 runs at the
       default line period, and frames 1 and 2 at LINE_CYCLES plus 1 %, with LINE_CYCLES
       read from its register once the back end has taken frame 0
     - No stream backpressure in any frame, and the worst row latency of frame 2 no more
       than half a line period above that of frame 1, because the front end can run a
       frame ahead while the back end falls behind. Every word, pyramid row and counter
     - top_stream_rate_17x96_l4_w11_k1, top_stream_rate_32x96_l4_w11_k1,
       top_stream_rate_64x96_l4_w11_k1 and top_stream_rate_17x96_l4_w11_k2. The 17 and
       32 pixel frames at K = 1 fail with a growing row latency and no backpressure
       (dv/known_issues.txt). param_width320_stream_rate_17x96 runs the 17 pixel frames
       at K = 1 in the MAX_WIDTH 320 build with a memory latency of 20 to 120 cycles and
       fails with backpressure in frame 2 (dv/known_issues.txt)
     -
   * - top_rate_rule
     - Frames of 17, 24, 32, 48 and 100 x 96 at L = 4, W = 11, K = 1, 40 x 64 at
       L = 3, W = 7, K = 2 and 24 x 48 at L = 2, W = 5, K = 3 in the MAX_WIDTH 320 build,
       32 x 128 at L = 5 in the MAX_LEVELS 5 build, 16 x 48 at L = 1, W = 5 and 17 x 48 at
       L = 2, W = 11 in the MAX_LEVELS 2 build, 32 x 96 at L = 4 in the WARP_ROWS 1 build,
       24 x 64 at L = 3 in the WARP_ROWS 2 build, 17 x 96 at L = 4 in the V_RANGE 7 and
       MAX_WIDTH 3840 builds and in the default build, K = 1 and W = 11 where not given,
       memory latency 20 to 120 cycles, eight frames where a frame is short and four
       otherwise. Frame 0 runs at the default line period. Once it has ended, the later
       frames run at LINE_CYCLES plus one cycle per line with 16 line periods of blanking
     - No cycle with ``s_axis_tvalid`` high and ``s_axis_tready`` low, counted at the port,
       and BP_CYCLES equal to that count for every frame. LINE_CYCLES 0 before frame 0 and
       then equal to the formula of doc/interface.rst (Schedule rate) with the pass length
       of doc/algorithm.rst, computed by the test. The worst row latency of every frame after
       the middle one no more than half a line period plus the spread of the memory latency
       above that of the middle frame.
       Every word, pyramid row and counter
     - param_*_rate_rule_* and top_rate_rule_*. The 17, 24 and 32 x 96 frames at L = 4
       fail in every build that runs them but the WARP_ROWS 1 build, and both
       configurations of the MAX_LEVELS 2 build fail (dv/known_issues.txt)
     -
   * - top_issue_times
     - Three frames each of 64 x 16 at L = 2, W = 5, K = 1, of 96 x 64 at L = 3, W = 7,
       K = 2 and of 160 x 90 at L = 4, W = 9, K = 1, memory latency fixed at 20 cycles. A
       probe writes the scheduler's frame starts, ring pointers, flow row credits and
       every pixel-iteration issue to a trace, which the schedule model reads at the end
       of the run
     - Every issue at a slot start of its frame's timeline, slot 0 being 22 cycles after
       the back end takes the frame. In every group the first pass in increasing slots,
       every later pass at exactly the slots that Slots and groups of doc/algorithm.rst
       gives from the group's first slot and the idle slots of its first pass, groups in
       raster order per level without overlap, and every pixel issued K times. At the
       first issue of every row, its I rows present and its J rows resident by the ring
       pointers of the trace and its coarse rows complete, and every level-0 row started
       with one of the two flow row buffers free by the credits of the trace. The slot
       of each group's first issue is checked only for these rules, because the model
       does not compute the issue queue of doc/algorithm.rst (Issue)
     - top_issue_times_64x16_l2_w5_k1, top_issue_times_96x64_l3_w7_k2 and
       top_issue_times_160x90_l4_w9_k1
     -
   * - top_hunt_irq_back_to_back
     - Three 96 x 64 frames with no blanking between them, ROW_IRQ of 64 (HEIGHT) and of
       1, ROW cleared only together with FRAME
     - At every FRAME interrupt INT_STATUS.ROW is already set by the frame's last row
       event, every row event raises ``irq_row``, and every word and pyramid row
     - top_hunt_irq_back_to_back_height and top_hunt_irq_back_to_back_rows
     -
   * - top_hunt_row_irq_above_height
     - Three 64 x 16 frames with a ROW_IRQ interval of 17
     - ``irq_row`` never rises and INT_STATUS.ROW stays clear, because ROWS never reaches a
       multiple of the interval
     - top_hunt_row_irq_above_height
     -
   * - top_hunt_abort_states
     - The sequence of top_abort_states at seeds 302 and 308
     - As top_abort_states, and at the end every frame started has exactly one outcome
     - top_hunt_abort_states_302 and top_hunt_abort_states_308. Both seeds once started a
       second frame after the ABORT with only the front end busy, because the ABORT came
       while the frame's own start beat was still at the head of the line buffer and the
       drain ended before the beat was dropped. top_abort_states and top_hunt_abort_states
       were then run outside CI at seeds 301 to 320 and passed at every seed
     -
   * - top_dp_extremes
     - Full-scale content: random 2 x 2 blocks of 0 and 4095 (32 x 24, L = 4, W = 11,
       K = 3), 3 x 3 blocks of 0 and 255 in 8-bit mode with the median (48 x 24, L = 3),
       single full-scale pixels on black at columns 0, 15, 16, 31, 32 and the last and on
       rows 0, 7, 8 and the last (64 x 16, L = 2 and 4), and full-scale steps on every
       16-pixel group edge and every eighth row (48 x 24, L = 3, K = 3)
     - Every word, pyramid row and tile mean against the model. The blocks reach the vertical
       clamp, the spots leave most words invalid with a coarse guess
     - top_dp_blocks12_l4, top_dp_blocks8_l3, top_dp_spots_l2, top_dp_spots8_l4 and
       top_dp_steps_l3
     -
   * - top_dp_small_tensor
     - Textures of a few codes (8-bit around mid grey, 12-bit of about one code), spots of
       one code on black so that G holds a few units and det_n is a power of two (R = 2^15),
       and spots and steps of one code that flash between the bottom and the top of the range,
       so that It is near full scale and the flows of every level run far past both clamps.
       The flashing steps also run at 256 x 16 (L = 4, W = 11), where flows at both
       horizontal clamps read J 127 pixels away inside the row, in the V_RANGE 7 and
       MAX_LEVELS 5 builds, and once with band reads held for 8 line periods at a memory
       latency of 600 to 1,150 cycles
     - Every word, pyramid row and tile mean against the model, with confidences of 122 to
       183 and traces below 16 among the valid words
     - top_dp_low_contrast8_l3, top_dp_low_contrast_l2, top_dp_faint_spots_l1,
       top_dp_faint_spots8_l3, top_dp_faint_steps_l3, top_dp_faint_wide_l4,
       top_dp_vrange7_faint, top_dp_levels5_faint and top_dp_faint_band_stall
     -
   * - top_dp_singular_edges
     - Planes of 13 codes per column and 6.5 per row, where det is 0 while G normalized to
       15 bits keeps a positive det_n, and of 40 and 19.9 codes, where det is positive while
       det_n is not (48 x 16, L = 2, W = 11, threshold 0)
     - Both kinds of pixel invalid, as the threshold of 0 acting as 1 and the singular test
       of doc/algorithm.rst give, every word against the model
     - top_dp_ramp_l2 and top_dp_ramp_steep_l2
     - cp_singular
   * - top_dp_clamp
     - Blocks of 8 pixels moving 44 rows per frame, beyond V_RANGE (32 x 48, L = 4)
     - Words at both vertical clamps of level 0, every word against the model
     - top_dp_clamp_l4
     - cp_flow_clamp
   * - top_dp_window_sweep
     - Nine frames per run with FLOW_CFG rewritten once the frame before has its first row
       accepted: every window at K = 2 and at K = 3, the median on in four of them, at L = 1
       to 4 (32 x 12), at 33 x 9 (L = 3, a one-pixel group at levels 0 and 1), 16 x 8 (L = 4,
       level 3 of 2 x 1) and 17 x 9 (L = 4), and at L = 2 and 3 in the WARP_ROWS 1 and 2
       builds
     - Every word, pyramid row and tile mean of every frame against the model run with that
       frame's configuration and the pyramid of the frame before
     - top_dp_sweep_l1 to top_dp_sweep_l4, top_dp_sweep_33x9_l3, top_dp_sweep_16x8_l4,
       top_dp_sweep_17x9_l4, top_dp_rows1_sweep_l2 and top_dp_rows2_sweep_l3
     - cp_partial_group, cp_short_slot_wait
   * - top_dp_line_cycles
     - The 33 x 9 sweep ending at W = 11 and K = 3, and 33 x 64 frames at L = 3, W = 11,
       K = 3 with a line period of 300 cycles and a fixed memory latency
     - LINE_CYCLES equal to the formula of doc/interface.rst for a pass length P of 16 or
       more, and a back-end rate over the middle rows no faster than the formula at P = 16
     - top_dp_line_cycles_partial_k3 and top_dp_line_rate_partial_k3 pass: LINE_CYCLES
       reads 551, the formula at P = 16, and the back end runs 546.6 cycles per input line.
       Every word of both runs matches
     -
   * - top_dp_levels_change
     - Eight 48 x 16 frames with LEVELS 1, 1, 3, 3, 2, 4, 4, 2 and other fields changed with
       them, each LEVELS change written once the engine is idle
     - Every frame after a LEVELS change without a reference (zero words, outcome no
       reference), the frame after it valid against it, every pyramid at its own level count
     - top_dp_levels
     -
   * - top_dp_thresholds
     - Full-scale 32 x 16 blocks with CONF_THRESHOLD 243, 244, 245, 246, 255, 1 and 240 in
       turn, INPUT_12BIT and MEDIAN_EN switched between frames, once more with every reserved
       bit of the configuration registers written as one
     - Every word against the model: the largest confidence of these frames is 245, so 245
       keeps 60 valid words and 246 and 255 none
     - top_dp_thresholds and top_dp_thresholds_reserved
     -
   * - top_dp_far_layout
     - Pyramid level offsets above 0xF0000000 with buffer 1 at 0xFE30000000 (its base plus
       offset carries into bits 39:32), buffer 0 rows crossing 2^39, the last flow row in the
       last 64 KB of the 40-bit space, a source row across a 4 GB boundary, and the largest
       pitch of 0xFFC0 for level 0, flow and source, from the stream (L = 2 and 4) and from
       DRAM
     - Every word, pyramid row and burst shape as in top_hunt_shapes, and every configuration
       register written with its reserved bits and address bits 5:0 set reads back its
       fields only
     - top_dp_far_layout, top_dp_far_layout_l4 and top_dp_far_memory
     -
   * - top_dp_memory_source
     - Memory-source frames with random values in the ignored bits of every pixel (full-scale
       12-bit blocks and flashing 8-bit spots), and 17 x 9 frames at the smallest source
       pitch of 64 bytes
     - Every word, pyramid row and burst shape as in top_hunt_shapes
     - top_dp_memory_noisy_12bit, top_dp_memory_noisy_8bit and top_dp_memory_tight_odd
     -
   * - top_dp_layout_change
     - Twelve 16 x 8 frames (L = 2) with one change while idle before each: FLOW_BASE and
       FLOW_PITCH, the offsets and pitches of levels 2 and 3, SRC_BASE, SRC_PITCH and
       ROW_IRQ, and WIDTH, LEVELS and PYR_PITCH(0) written away and back, then PYR_PITCH(1),
       PYR_OFFSET(0), PYR_BASE0 and PYR_BASE1_HI, once more with reserved bits set
     - The reference kept after each of the first four changes and dropped for one frame
       after each of the last four, words at the new flow placement, every pyramid at its own
       layout and the counters of each outcome
     - top_dp_layout_change and top_dp_layout_change_reserved
     -
   * - top_dp_schedule
     - The three frames of one configuration (48 x 16, L = 3, W = 9, K = 3) with two different
       contents at a fixed memory latency: full-scale blocks against flashing one-code spots
       whose flows reach the clamps, and at a threshold of 200 valid blocks against planes
       that are invalid at every pixel
     - Every word of both contents, and every row completing at the same cycle after its
       frame start with either content
     - top_dp_schedule_faint and top_dp_schedule_invalid
     -
   * - top_if_fields
     - top_random_51, top_memory_source_back_to_back, top_hunt_abort_states and
       top_interrupts again, the first two with the read-only registers also read in the
       background
     - Every read of a mapped register: bits outside its fields read 0, STATUS.BUSY is set
       exactly when FRONT_BUSY, BACK_BUSY, PENDING or DRAINING is, PENDING never comes
       with FRONT_BUSY, NEXT_FRAME never decreases, LAST_FRAME holds outcome 0 to 5 and a
       valid AXI_ERR_INFO holds SLVERR or DECERR
     - top_if_fields_random_51, top_if_fields_memory_source, top_if_fields_abort_states
       and top_if_fields_interrupts
     -
   * - top_if_ro_writes
     - The sequence of top_malformed_stream or an SLVERR on a band read, then writes of 0,
       all ones, a pattern and the inverse of the value to every read-only register, zeros
       to INT_STATUS and ones to the read-only fields of AXI_ERR_INFO and undefined CMD bits
     - No register changes and no write returns ``pslverr``. Each INT_STATUS bit clears
       alone, and clearing AXI_ERR_INFO.VALID keeps the client, response, count and address
     - top_if_ro_writes_malformed and top_if_ro_writes_axi_error
     -
   * - top_if_tuser_tlast
     - ``s_axis_tuser`` in the last pixel of a middle row and of the last row, with
       ``s_axis_tlast`` on the same beat (a one-pixel first line) or on the next, at
       L = 2 and L = 4
     - The cut frame ends truncated with the cut row padded from its pixel WIDTH - 2, the
       next frame starts with its first line padded, SHORT_LINES and INT LINE count that
       line, and every word is zero (no usable reference)
     - top_if_tuser_tlast, top_if_tuser_tlast_l4 and top_if_tuser_two_pixel_line.
       ingest_one_pixel_first_line and ingest_cut_last_pixel at the unit level
     -
   * - top_if_apb_back_to_back
     - APB transfers with ``psel`` high from one access phase into the next setup phase
     - No wait state, every write seen by the read in the next transfer, strobes, and
       ``pslverr`` only on the unmapped offsets
     - top_if_apb_back_to_back
     -
   * - top_if_read_error_beats
     - SLVERR or DECERR on the first, the last, the middle or every odd beat of a read
       burst only, on source reads (every client busy) and band reads
     - One abort, AXI_ERR_INFO with the burst address, client, response and a count of 1,
       then a frame without a reference and a valid one
     - top_if_source_error_first_beat, top_if_source_error_last_beat,
       top_if_source_error_odd_beats and top_if_band_error_middle_beat
     -
   * - top_if_min_reset
     - Each reset pin held low for three cycles, the shortest allowed, in the sequences of
       top_engine_reset_all_busy, top_register_reset_mid_traffic, top_reset_release and
       top_register_reset_in_access
     - As those tests
     - top_if_min_reset_engine, top_if_min_reset_register, top_if_min_reset_release and
       top_if_min_reset_in_access
     - DR-14
   * - top_if_interlock
     - Frames back to back at 64 x 16 and 96 x 64, a band stall of 6 line periods, and
       pyramid writes held until the stream stalls at 160 x 90 (L = 4)
     - No band read is issued while a pyramid write of one of its bytes waits for its
       response, and no pyramid write while a band read of one of its bytes waits for its
       last beat
     - top_if_interlock_back_to_back, top_if_interlock_96x64,
       top_if_interlock_band_stall and top_if_interlock_slow_pyramid
     - DR-2
   * - top_if_wrap
     - The flow region, and pyramid buffer 1 at L = 4, placed so that rows from the middle
       of the frame on run past 2^40
     - Every word and pyramid row at the wrapped addresses, no AXI error
     - top_if_wrap_flow and top_if_wrap_pyramid
     -
   * - top_if_overlap
     - Three 64 x 16 frames with the flow region placed over level 0 of pyramid buffer 0
     - Every frame ends with its outcome (no reference, then complete), ROW_PROGRESS shows
       every row of the last frame, and no AXI error. Words and pyramids are not compared,
       because the overlap may corrupt them
     - top_if_overlap
     -
   * - top_random_sweep
     - The random test over seeds outside CI, each case written by ``dof_gen.py`` when
       named (dv/random/README.rst)
     - As top_random
     - not in CI. Seeds 53 to 202 ran once in the simulator on the release RTL and all 150
       passed
     -
   * - top_prior_cases
     - Every frame of each ``prior_`` case with PRIOR_ENABLE set: translation beyond the
       capture range, rotation, two objects, the 240-word map, one level, and a frame cut
       after 21 rows followed by the same frame whole
     - Every flow word, prior word, statistic and pyramid row, LAST_FRAME.PRIOR of every
       frame, FRAMES_PRIOR and STATUS.PRIOR_VALID at the end, every prior read after the
       write response of its row and in row order, one pass of prior reads for each frame
       that uses the map and none for the others
     - top_prior_translate60_160x96_l3_w7, top_prior_translate8_128x64_l2_w5,
       top_prior_rotate_160x96_l4_w11, top_prior_two_object_160x96_l3_w9,
       top_prior_limit_480x16_l2, top_prior_l1_64x16, top_prior_cut_96x64_l3
     -
   * - top_prior_runs
     - Four-frame runs with the map at L = 1 to 4, W = 5 to 11 and K = 1 to 3 on small frames
     - As top_prior_cases
     - top_prior_run_32x16_l1_w7_k3, top_prior_run_64x16_l2_w11_k1,
       top_prior_run_48x32_l3_w5_k2, top_prior_run_48x24_l4_w9_k3
     -
   * - top_prior_switch
     - PRIOR_ENABLE cleared in frame 3 of six and set again, WINDOW and ITERATIONS changed
       under the map
     - As top_prior_cases. Frame 3 writes no map, frame 4 runs without one and frame 5
       uses the map of frame 4
     - top_prior_switch
     -
   * - top_prior_no_reference
     - ENABLE cleared and set while idle before frame 3 of six, or PRIOR_OFFSET moved while
       idle before it
     - As top_prior_cases. Frame 3 has no reference and writes a zero map at its own
       offset, frame 4 runs without the map and frame 5 reads the map of frame 4 at the
       new offset
     - top_prior_no_reference, top_prior_layout_change
     -
   * - top_prior_memory_source
     - Four frames with the map in memory-source mode, started by START
     - As top_prior_cases
     - top_prior_memory_source
     -
   * - top_prior_fault
     - A prior run of case frames 0 to 2 from the stream with two lines of blanking, a
       fault in frame 3, which uses the map of frame 2, then case frames 0 to 3 again. The
       faults are an ABORT at the middle row of frame 3, an ABORT with frame 4 pending behind
       frame 3 (its last flow responses held), frame 4 cut to two rows while frame 3 holds the
       back end and dropped by the next start, an SLVERR on the middle row of the map that
       frame 3 writes and a DECERR on the middle row of the map that it reads
     - Every flow and prior word of every frame that ends complete or without a reference,
       LAST_FRAME.PRIOR of every frame (the dropped and aborted ones included), FRAMES_PRIOR,
       STATUS.REF_VALID and PRIOR_VALID after the fault and at the end, and AXI_ERR_INFO with
       client 1 or 2 and the address of the failed prior row. The first frame after the fault
       has no reference, the second runs without the map and the third uses it
     - top_prior_abort, top_prior_abort_pending, top_prior_drop and
       top_prior_write_slverr (prior_run_64x16_l2_w11_k1), top_prior_abort_l1
       (prior_l1_64x16), top_prior_abort_l3 and top_prior_read_decerr
       (prior_run_48x32_l3_w5_k2)
     - DR-27, DR-29
   * - top_prior_write_stall
     - Every frame of prior_cut_96x64_l3 from DRAM, with the ready of the flow-write ID held
       at 0 for 23,000 cycles (40 us) from the first ROW_PROGRESS read that shows frame 2,
       the first frame that uses the map
     - Every flow and prior word, LAST_FRAME.PRIOR and FRAMES_PRIOR. Frame 2 must not end
       during the stall. The prior reads and flow bursts accepted during the stall are
       printed
     - top_prior_write_stall
     - DR-28
   * - top_prior_config
     - Memory-source starts with the engine idle at MAX_WIDTH and every level count, with and
       without PRIOR_ENABLE, at 960 and 961 pixels with LEVELS 3, and with PRIOR_PITCH at
       4 x W(L-1) and one 64-byte step below, each accepted start aborted at once
     - A start with PRIOR_ENABLE and W(L-1) above PRIOR_MAX_WIDTH, or PRIOR_PITCH below
       4 x W(L-1), counts in FRAMES_REJECTED and sets INT_STATUS.INVALID_CONFIG. Every other
       start counts in FRAMES_STARTED, leaves INVALID_CONFIG clear and ends with
       LAST_FRAME.PRIOR clear. In the default build LEVELS 1 to 3 at 1920 pixels are
       rejected and LEVELS 4 is accepted
     - top_prior_config
     - DR-30
   * - cp_pending_frame
     - Cover point
     - A frame is pending while the back end runs
     - hit: PENDING in top_abort_pending, top_abort_states and the
       abort-at-frame-end tests, START_HELD in top_memory_source_back_to_back
       and the source-read error tests. top_register_reset_running does not
       hit PENDING, because its second frame is still in the front end while
       the first is in the back end (simulator run of that test)
     - DR-4
   * - cp_interlock_wait
     - Cover point
     - Each interlock waits at least once (small frames, slow band reads or
       slow writes)
     - counted in sched for I rows, J rows, coarse rows and the row buffers:
       all four hit in top_smoke and top_flow_l2_w7_12bit (simulator runs)
     - DR-2
   * - cp_i_store_full
     - Cover point
     - ``s_axis_tready`` low because the I stores are full
     - counted as stream stalls: hit in top_slow_pyramid_writes (7,938
       cycles) and top_stream_after_engine_reset
     - DR-13
   * - cp_abort_in_state
     - Cover point
     - Abort with front only, front and back, pending, and idle
     - hit: every state in top_abort_states, pending also in
       top_abort_pending and the abort-at-frame-end tests, draining also in
       top_abort_during_drain. Aborts of the other recovery tests are
       unclassified, because no STATUS read precedes them
     - DR-1
   * - cp_event_clear_same_cycle
     - Cover point
     - W1C and event in one cycle, for FRAME, ROW, AXI_ERROR
     - hit: FRAME in top_frame_clear_same_cycle, ROW in
       top_row_irq_every_row and several top_random tests, AXI_ERROR in
       top_axi_error_clear_same_cycle, where the clear two cycles after the
       second response's handshake keeps the bit. That test enables AXI_ERROR
       alone and prints its own cover line, because elsewhere ``irq_error``
       does not show which of its seven bits a W1C met
     -
   * - cp_copy_same_cycle
     - Cover point
     - Configuration write in the cycle of a frame start
     - hit: a configuration write and a CTRL write in top_copy_same_cycle
     - DR-12
   * - cp_error_each_client
     - Cover point
     - SLVERR and DECERR on each of the four IDs
     - hit: every client and response, in the error tests of the
       axi_error_drain row, top_source_error_restart and
       top_reset_in_drain_engine and _register
     - DR-6
   * - cp_partial_group
     - Cover point
     - A row end with a group of fewer than 16 pixels, for K = 1 and K > 1
     - hit: K = 1 in 24 tests, K > 1 in eight, among them
       top_flow_l4_w11_k3, top_flow_w9_k3, the rotate statistics tests and
       top_odd_17x33_l4
     -
   * - cp_short_slot_wait
     - Cover point
     - K > 1 with 2-cycle slots, where sched waits for the iteration spacing
     - counted in sched: hit in top_statistics_median (W = 7, K = 2), the only
       top-level test with 2-cycle slots and K > 1 (simulator run)
     -
   * - cp_flow_clamp
     - Cover point
     - Flow reaches the horizontal and the vertical clamp at every level
     - counted at level 0 only, where both are hit in top_flow_clamp
       (stripes moving 100 px at K = 3). The vertical clamp is also hit by
       top_flow_1920x8 and two random seeds. The coarser levels are not
       visible at the ports
     -
   * - cp_singular
     - Cover point
     - Singular G and confidence below the threshold
     - counted at level 0: threshold 0 (top_flow_l2_w7_12bit) and a set
       threshold (top_flow_l4_w11_k3, top_statistics_rotate) both hit
     - DR-11
   * - cp_coarse_store_full
     - Cover point
     - A coarse row not ready only because its store is full
     - counted in sched: hit in top_smoke and top_flow_l2_w7_12bit (simulator
       runs)
     - DR-7
   * - cp_ring_wrap
     - Cover point
     - The ring row counter wraps past 2^16 (in the proof, from an
       unconstrained starting count)
     - counted in sched, but no test runs the 2^16 rows it takes from reset.
       Covered by the ``reach`` task of the scheduler proof (``make formal``)
     - DR-2
   * - cp_reset_in_state
     - Cover point
     - Each reset alone while idle, during a frame, during a drain
     - hit: each reset alone while idle and during a frame in the reset
       tests, during a drain in top_reset_in_drain_engine and
       top_reset_in_drain_register
     - DR-14

Status
------

The Test column names tests that exist. A test named there passes unless the
row says that it fails, in which case it is listed with its first failure in
dv/known_issues.txt. Everything marked planned has no test yet.

The last full run was ``.ci/run`` on a clone of 0be423c, whose RTL, tests
and proofs are those of the release: lint, elaboration, the deliberate test
bugs, every line of every tests.list and of formal/tests.list, line and branch
coverage with the cover counts, and every task of ``make formal``. The top-level tests and the parameter corners ran in
the simulator, and the top-level tests of the default build ran again under
Verilator for coverage. Every failure of that run is listed with its first
failure in dv/known_issues.txt. Two failures were found
by the first coverage runs under Verilator, top_abort_pending and
top_reset_in_drain_register. Both pass since the fixes of STATUS.PENDING and of
the aborted frame's record across ``presetn``. Their lines, with the seeds that
had failed as lines of their own, pass in the simulator and under Verilator with
the build options of ``make coverage``, and 32 further seeds of each passed in
the simulator.

``make ci`` leaves out the tasks of ``make formal-long`` and ``make
formal-axi-full``, ``make measure-1080p``, ``make accuracy``, ``make synth``,
``make pnr``, ``make equivalence``, ``make gate-sim`` and the seeds of
top_random_sweep. Their last runs are described with their results in
formal/README.rst and README.md, and the rows above that name them say where
they have not completed.

The cover counts in the rows above come from one simulator run of every
top-level test of dv/tb/tests.list (without the ``_sim`` repeats) and of
dv/random/tests.list, each with the plusargs and seed of its line, on the RTL
of the design at the time. Every test of that run passed except
top_engine_reset_mid_traffic, top_truncated_in_tail,
top_abort_at_frame_end_before and top_abort_at_frame_end_same, which failed
then and pass now. Every counted bin was hit by at least one test. The
AXI_ERROR case of ``cp_event_clear_same_cycle`` is not a bin of that count,
and is reported by top_axi_error_clear_same_cycle, which was added after that
run.
``cp_interlock_wait``, ``cp_short_slot_wait``, ``cp_coarse_store_full`` and
``cp_ring_wrap`` are counted inside sched and were added after that run, so
their rows name the simulator runs that hit them.

Coverage
--------

``make coverage``, which ``make ci`` runs after ``make test``, measures line and
branch coverage of rtl/ under Verilator over the unit tests and the passing
top-level tests of the default build (dv/tb/tests.list and
dv/random/tests.list). It also adds up the cover bins that every top-level run
prints, among them the four that sched flags on its own cover signals
(``cp_interlock_wait``, ``cp_short_slot_wait``, ``cp_coarse_store_full`` and
``cp_ring_wrap``). The step fails below 90 % of the lines or of the branches of
rtl/, and when a cover point of the table above has a bin that no run hit and
that dv/coverage_exclusions.txt does not list with its reason. Only
``cp_ring_wrap`` is listed there, because its 2^16 rows are reached only by the
proof. The exact rules are in dv/README.rst.

Unit tests
----------

Every unit has its own testbench, which checks the unit against the reference
model's cases or an independent model in the testbench and runs with
assertions enabled. The tests are registered in ``dv/*/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Tests
     - Checks
   * - generic blocks
     - fifo_*, skid, arbiter*, ram_*, reset_sync*
     - FIFOs and the skid buffer against a scoreboard, flushes of the flop
       FIFO from full and at random (fifo_flush, fifo_flush_one), round-robin
       order and
       locked bursts, the RAM wrapper and its macro choice, the reset
       synchronizer at every phase of the pin edge (``dv/README.rst``)
   * - dof_csr
     - csr_* (28 tests)
     - reset values and access types, W1C, frame-start copy and rejection,
       CFG_HOLD, row progress, frame-end records, error capture, commands,
       each reset around a frame start and a frame-end event, accesses in the
       first cycle after a reset, an aborted frame's record across
       ``presetn``, STATUS.PENDING, and the prior registers, their
       configuration check and frame records. csr_status_events reads STATUS
       and the records around a start, a drop, a drain end, an error response,
       an ABORT write, a cut and a row, and every field of one event must
       change in one read. csr_status_take, csr_status_abort,
       csr_status_enable, csr_status_reject_drop, csr_status_reset,
       csr_status_error, csr_status_late_record, csr_status_abort_error,
       csr_status_take_drain, csr_status_take_reject and
       csr_status_error_short hold STATUS and ROW_PROGRESS to the rules of
       Status (engine state) at the take of a pending frame, an ABORT write, a
       CTRL write that clears ENABLE, a rejected stream start, ``rst_n``, an
       error drain, a frame recorded after its drain (BUSY 1 until its
       record), an error response in the cycle of an ABORT write, a drain in
       the idle cycle before a take or in the back end's last cycle, a start
       rejected as the back end ends a frame, and an error drain that ends
       before the error is recorded. csr_stats_across_reset lets
       ``rst_n`` fall between the stage edge and the record edge of a
       statistics event, and every TILE_MEAN register must still hold the
       frame's tiles
   * - dof_axi
     - axi_* (13 tests)
     - row writes and reads against a memory model that checks the AXI rules,
       random latency, backpressure, the outstanding limits, SLVERR, DECERR,
       abort and reset in mid-traffic, full-width flow rows, the prior flag
       in every response tag
   * - dof_ingest
     - ingest_* (38 tests)
     - 12-bit, 8-bit and mixed input, short and long lines, cut frames, extra
       rows, early pixels, a rejected start, a full line buffer, output
       backpressure and abort. With a two-cycle drain, a start beat accepted
       during the abort, an abort before an early start's beat reaches the
       head, and a start beat held behind the padding of the aborted line
       (ingest_abort_start_short_drain, ingest_abort_started_short_drain and
       ingest_abort_start_in_pad). With a one-cycle drain, an abort at each of the
       ten cycles after an accepted start beat, each followed by a clean frame
       (ingest_abort_first_cycle), and a start beat that cuts a line and is still
       buffered at the abort, which is dropped as stray (ingest_abort_buffered_start).
       An abort at each of 20 cycles around the end of a short line, a cut in
       mid-line and a cut at a line start, so that it lands in the padding
       and at the end marker, where every frame in flight must end aborted
       and only the clean frame after the drain may start
       (ingest_abort_in_short_line_pad, ingest_abort_in_cut_pad,
       ingest_abort_in_end_marker and ingest_abort_line_end_long_drain).
       With the ABORT write seen at the port one cycle before the state
       machine, as in the register file, an abort on a beat after reset, while
       dropping, after a complete frame, inside a frame and in the padding, on
       every beat of three cut or short streams and at every cycle after a
       memory-source START, in the MAX_WIDTH 320, 1920 and 3840 builds
       (ingest_abort_cycle_*)
   * - dof_line_store
     - line_store_random, line_store_random_seed7
     - window and word ports against a reference array, with every read due
       exactly STORE_READ_LATENCY cycles after acceptance
   * - dof_pyr
     - pyr_* (20 tests)
     - pyramid rows against the model's cases at odd sizes, a cut frame, a
       full ring, end markers with no frame open (pyr_stray_markers_*), the
       frame of every row completion, and the MAX_LEVELS 2 and 5 and
       MAX_WIDTH 320 builds
   * - dof_grad
     - grad_* (16 tests)
     - G, confidence and context of every pixel against the model at W = 5 to
       11, narrow and odd widths, stripes, the full-scale checkerboard, the
       row rate at W = 11 and 5, a small build and aborts. In
       grad_dropped_frames_w11 three frames start and are dropped while each
       frame runs, and the next frame starts before them. The grad_entering
       tests read the entering Ix/Iy row of each tensor's window back in the
       cycle after the tensor, while window reads of the slot being written
       hold the store's write port for up to 40 cycles
   * - dof_band
     - band_* (27 tests)
     - J rows read back through the window port, no read of a row before its
       write has completed, rows of the next frame filled ahead of its start,
       the wrap of the ring counter, cut, dropped and aborted frames, and read
       errors in the middle, near the end and on the last row of a frame.
       The band_prior_* tests (10) check every prior beat against the map that
       the testbench wrote to DRAM before ``prior_start``, rows read in order
       from row 0 at the map address with PRIOR_STORE_ROWS (4) reached under
       releases up to 500 cycles late, J reads of the next frame between the
       prior reads, the padding beats of the last block dropped, L = 4, 2 and 1,
       addresses that carry past 4 GB, a cut frame whose reads past the cut
       answer after the frame end and after the next frame on the map has
       started, a dropped frame, an abort with a prior read outstanding, an
       abort in the cycle a read is presented, and a read error on a prior row
   * - dof_warp
     - warp_* (9 tests)
     - bx and by of every pixel-iteration against the model, due exactly
       WARP_LATENCY cycles after the last cycle of the slot, in the
       WARP_ROWS 4, 2 and 1, MAX_LEVELS 5 and 2, V_RANGE 7 and MAX_WIDTH
       320 and 3840 builds, also with the columns past each level width
       filled from elsewhere in the row (warp_rows4_pad_fill)
   * - dof_solve
     - solve_* (12 tests)
     - updates against the model at K = 1 and 3, with a confidence threshold,
       stripes, the checkerboard and the V_RANGE 7 build, each due exactly
       SOLVE_B_LATENCY cycles after its mismatch, reciprocals at both ends of
       their range (2^14 and 2^15), tensors at the full rate with no wait for
       a divider, and aborts
   * - dof_sched
     - sched_* (117 tests)
     - with stand-ins for the other units: readiness of every issued row,
       iteration order and interleave, the guess from the coarse store,
       releases, LINE_CYCLES against the formula, the rate of a paced frame,
       the cycles per input line against LINE_CYCLES at every W of 5 to 11, K of
       1 to 3 and L of 1 to 4 (sched_line_rate_*, L = 5 in its own build, of which
       the two at L = 1, K = 1 with 2-cycle slots fail because the stand-in frees
       flow row buffers up to 299 cycles late, and pass with buffers back within
       199 cycles in sched_line_rate_buffer_*),
       truncated and aborted frames, and the WARP_ROWS, V_RANGE, MAX_LEVELS
       and MAX_WIDTH builds. With the prior map (sched_prior_*): the flow words
       and prior words of four prior cases frame by frame, among them one level
       and a cut frame, the coarsest-level guesses of every frame that uses the
       map against the map that the post stand-in wrote, readiness terms 6 and 7
       at every row choice, the prior flag of every frame report (a dropped
       frame in sched_prior_drop), and frame ends only after every prior write
       response (late ones in sched_prior_write_wait). sched_prior_buffer_wait
       frees the prior row buffers 1,500 cycles late and fails unless a
       coarsest row waits on one, and sched_prior_abort aborts a frame that uses
       the map and follows it with a frame without a reference, one without the
       map and one with the new map (sched_prior_abort_early aborts while
       coarsest rows are chosen and unfinished). Every prior row buffer must be
       free or due from the post stand-in when the back end takes a frame.
       sched_prior_line_rate_* measure the cycles
       per input line against LINE_CYCLES at L of 1 to 4 with a frame that uses
       the map. With the map on, the testbench drives ENABLE,
       every frame start and the front outcome, so that the scheduler's own
       flags choose the frames that use the map, and these are compared with the
       case
   * - dof_post
     - post_* (28 tests)
     - flow words and row writes, an abort in mid-frame, prior map rows at
       one to four levels beside the flow rows, a long write stall while the
       map arrives, aborts with prior rows queued, prior credits only after
       the last beat
   * - dof_sched_coarse with its prior store
     - coarse_prior_* (8 tests)
     - the guess of every coarsest-level pixel against the map that the
       testbench sent (random words, some outside the clamps, and the prior
       maps of three model cases, at one, two and four levels and 240 words a
       row), with random beat timing, rows delivered before the frame start and
       a frame start in the cycle of a row's last beat, prior_rows in every
       cycle, every release in its cycle, the build length, the zero guesses
       of a frame without the map, and an abort in the middle of a row
   * - reference model
     - model_selftest, model_cases_match, model_accuracy_320x180
     - the model's own checks (the row schedule and the issue trace check among
       them), every stored case regenerated and compared,
       and the fixed-point model against a float64 model on 320 x 180 scenes
