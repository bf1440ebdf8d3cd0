Design review
=============

Each row below is a fault found in the plan before design started, worked
through as a concrete failing case, and the change that removed it. DR-1 to
DR-11 come from the review of the first plan. DR-12 to DR-16 come from a
second pass over the revised plan and are settled in doc/interface.rst. The
covering tests are listed in doc/test_plan.rst. A test marked planned does
not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - The first frame after enable has no J in DRAM. The band waits for
       write responses of rows that were never written, level 3 row 0 never
       becomes ready and the engine deadlocks at every power-up, and again
       after every abort.
     - A frame without a usable reference marks each J row resident without a
       read and reports it to the first interlock as fetched.
     - planned: top_first_frame, top_abort_then_clean,
       formal_no_reference_progress
   * - DR-2
     - high
     - I slots addressed as row mod depth. At level 0, 1080 mod 88 = 24, so
       row j of frame N+1 lands on row 1056 + j of frame N while frame N still
       reads rows 1052 to 1061. About 29 output rows are corrupted in every
       frame.
     - Each level is a ring whose row counter runs on across frames, each frame
       starts at the next multiple of 8, and rows are written only into
       released slots.
     - planned: top_back_to_back_frames, formal_ring_two_frames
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
     - planned: top_truncated_then_clean, top_rejected_between_frames
   * - DR-4
     - high
     - Frame N+1 cut short during frame N's tail. Frame N+2 would put the
       front end two frames ahead, so either the stream stalls for about 9
       line periods or frame N+2 overwrites frame N+1's configuration copy.
     - A frame start while a frame is pending drops the pending frame, and the
       new frame runs without a usable reference.
     - planned: top_truncated_in_tail
   * - DR-5
     - high
     - Height changed between frames in flight (1080 to 1066 rows in memory
       mode). Frame N+1's level-1 area overlaps J rows that frame N has not
       fetched, and neither interlock sees it.
     - A start whose geometry or layout differs from a frame in flight is
       rejected. With nothing in flight it is accepted without a usable
       reference.
     - planned: top_geometry_change
   * - DR-6
     - high
     - Source select changed from memory to stream: the shadowed copy keeps
       memory mode, ``s_axis_tready`` never rises and no frame ever starts. A
       DECERR on a source read aborts into a drop that waits for a
       ``s_axis_tuser`` that never comes. Both hang until reset.
     - ENABLE, SOURCE_MEMORY, START and ABORT are live commands. In memory
       mode the drop after an abort ends at the next START.
     - planned: top_mode_switch, top_source_error_restart
   * - DR-7
     - high
     - Level-0 row 57 waits on a slow J read while level-1 rows 29 to 32 are
       issued. Row 32 evicts row 28 from the 4-row coarse store although row
       57 still needs it.
     - A level-l row (l >= 1) is ready only when its coarse flow store has a
       free row. The proofs include the condition.
     - planned: top_coarse_store_stall, formal_coarse_store
   * - DR-8
     - medium
     - Writes were not budgeted. Flow and pyramid writes average 828 MB/s and
       peak at 1.1 GB/s, but 16 x 64 B outstanding give 512 MB/s at 2 us, so
       a flow row drains in 15 us against 10.2 us to produce it and the
       schedule slips. Source reads in the band pool need 579 MB/s.
     - Writes use bursts up to 256 B with 16 outstanding. Source reads have
       their own limit of 8.
     - planned: top_full_hd_latency
   * - DR-9
     - medium
     - The 1 MB figure counted data bits. With 16 banks per level the stores
       map to 1.23 to 1.55 MB in 457 to 1,138 macros, and small levels and
       most of the MAX_WIDTH 640 build fall into about 218k flops.
     - One set of 16 banks per store kind shared by all levels, trimmed ring
       depths (I 80/48/24/16, J 80/48/32/24), bank shapes from the macro
       list. The budget is macro capacity and count.
     - planned: syn_default_macros, syn_layout_flops
   * - DR-10
     - medium
     - The next frame's band prefill waited for the current frame's tail. At
       512 MB/s 210 KB takes 27.7 line periods, so with almost no vertical
       blanking the level-0 I store needs 98 rows against 88 and the stream
       stalls for about 10 line periods.
     - Frame N+1's band fills each level's rows as frame N releases them. The
       minimum vertical blanking is specified as 16 line periods.
     - planned: top_min_blanking
   * - DR-11
     - low
     - Full-scale 12-bit checkerboard at W = 11. trace(G) = 4,058,104,050
       wraps as a signed 32-bit value and corrupts the confidence, and b
       overflows 32 bits once It keeps fraction bits.
     - trace(G) is unsigned 32-bit, It is an integer and b is 32-bit signed,
       which holds the largest sum.
     - planned: top_checkerboard
   * - DR-12
     - high
     - Software writes the low half of a 40-bit pyramid base, a ``tuser``
       arrives, then the high half is written. The frame starts on a base
       that was never programmed and writes its pyramid to a wrong address.
     - CTRL.CFG_HOLD (reset 0). While it is set a frame start reuses the
       previous configuration, so a frame runs on the old or the new
       configuration, never a mix.
     - planned: csr_cfg_hold, top_cfg_hold
   * - DR-13
     - high
     - An I row released once no pixel references it, before dof_axi has
       taken its pyramid write data. With write backpressure the slot is
       refilled and the pyramid row in DRAM is taken from the next frame's
       data.
     - An I row is released only when no pixel references it and dof_axi has
       accepted all of its pyramid write data. The I stores fill and
       ``s_axis_tready`` falls.
     - planned: top_slow_pyramid_writes
   * - DR-14
     - high
     - One reset asserts while the other domain is in mid-transfer. A frame
       start copies a half-reset configuration, or a frame-end event lands in
       a register file that is leaving reset, and the two halves disagree on
       the frame count.
     - Each internal reset asserts and releases synchronously through
       ``dof_reset_sync``. Copies, commands, events and status between the
       domains are blocked from one cycle before either internal reset
       asserts. Port handshakes are gated directly from the pins.
     - planned: top_engine_reset_mid_traffic,
       top_register_reset_mid_traffic
   * - DR-15
     - medium
     - Level sizes were not defined for odd sizes. Halving rounded down drops
       the last column and row of a level, the coarse flow index of the last
       row runs past the coarse level, and the DRAM space of a level is
       undersized by one row.
     - Each level is half the level below, rounded up, for configured and
       truncated frames. Coarse row indices are clamped to the last row. The
       DRAM space per level follows the same rule.
     - planned: top_odd_sizes
   * - DR-16
     - medium
     - An APB access completes while the engine's reset is still in its
       synchronizer release cycles. A START written then reaches an engine
       that cannot act on it and is lost.
     - ``pready`` is held low while either internal reset is asserted,
       including the release cycles, so the access completes only when the
       engine can act on it.
     - planned: top_access_after_engine_reset,
       top_access_after_register_reset
