module dof_formal_ring_slots
  import dof_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input dof_cfg_t                        cfg,
    input dof_cmd_t                        cmd,
    input dof_cfg_t                        cfg_front,
    input logic                            start_request,
    input logic                            start_accept,
    input logic                            start_reject,
    input logic                            front_valid,
    input dof_front_t                      front,
    input logic                            front_rows_valid,
    input logic          [   HEIGHT_W-1:0] front_rows,
    input dof_outcome_e                    front_outcome,
    input logic                            frame_abort,
    input dof_ring_ptr_t                   i_write_ptr,
    input dof_ring_ptr_t                   i_saved_ptr,
    input dof_ring_ptr_t                   j_resident_ptr,
    input logic                            band_frame_ready,
    input logic                            group_ready,
    input logic          [ (1<<CTX_W)-1:0] context_ready,
    input logic                            update_valid,
    input dof_update_t                     update,
    input logic                            flow_credit,
    input logic                            flow_row_done,
    input logic                            stats_done
);

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic                                 front_busy;
  dof_frame_t                           front_tag;
  logic          [   FRAME_CNT_W-1:0]   next_frame;
  logic                                 ref_valid;
  logic                                 front_ready;
  logic                                 frame_drop;
  logic                                 report_valid;
  dof_outcome_e                         report_outcome;
  logic          [   FRAME_CNT_W-1:0]   report_frame;
  logic                                 back_start;
  logic                                 back_end;
  logic                                 back_aborted;
  logic                                 back_flushed;
  logic                                 back_written;
  logic                                 back_busy;
  logic                                 back_pending;
  dof_frame_t                           back_frame;
  logic          [      HEIGHT_W-1:0]   back_rows;
  dof_ring_ptr_t                        i_release_ptr;
  dof_ring_ptr_t                        grad_release_ptr;
  dof_ring_ptr_t                        j_release_ptr;
  logic                                 fill_allowed;
  logic                                 band_frame_valid;
  dof_front_t                           band_frame;
  logic                                 group_valid;
  dof_group_t                           group;
  logic                                 issue_valid;
  logic                                 issue_first;
  dof_issue_t                           issue;
  logic                                 result_valid;
  dof_result_t                          result;
  logic          [              23:0]   line_cycles;

  dof_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cmd             (cmd),
      .cfg_front       (cfg_front),
      .start_request   (start_request),
      .start_accept    (start_accept),
      .start_reject    (start_reject),
      .front_busy      (front_busy),
      .front_tag       (front_tag),
      .next_frame      (next_frame),
      .ref_valid       (ref_valid),
      .front_valid     (front_valid),
      .front_ready     (front_ready),
      .front           (front),
      .front_rows_valid(front_rows_valid),
      .front_rows      (front_rows),
      .front_outcome   (front_outcome),
      .frame_abort     (frame_abort),
      .frame_drop      (frame_drop),
      .report_valid    (report_valid),
      .report_outcome  (report_outcome),
      .report_frame    (report_frame),
      .back_start      (back_start),
      .back_end        (back_end),
      .back_aborted    (back_aborted),
      .back_flushed    (back_flushed),
      .back_written    (back_written),
      .back_busy       (back_busy),
      .back_pending    (back_pending),
      .back_frame      (back_frame),
      .back_rows       (back_rows),
      .i_write_ptr     (i_write_ptr),
      .i_saved_ptr     (i_saved_ptr),
      .j_resident_ptr  (j_resident_ptr),
      .i_release_ptr   (i_release_ptr),
      .grad_release_ptr(grad_release_ptr),
      .j_release_ptr   (j_release_ptr),
      .fill_allowed    (fill_allowed),
      .band_frame_valid(band_frame_valid),
      .band_frame_ready(band_frame_ready),
      .band_frame      (band_frame),
      .group_valid     (group_valid),
      .group_ready     (group_ready),
      .group           (group),
      .context_ready   (context_ready),
      .issue_valid     (issue_valid),
      .issue_first     (issue_first),
      .issue           (issue),
      .update_valid    (update_valid),
      .update          (update),
      .result_valid    (result_valid),
      .result          (result),
      .flow_credit     (flow_credit),
      .flow_row_done   (flow_row_done),
      .report_prior      (),
      .prior_valid       (),
      .prior_start       (),
      .prior_buffer      (),
      .prior_release     (),
      .prior_beat_valid  (1'b0),
      .prior_beat        ('0),
      .prior_result_valid(),
      .prior_result      (),
      .prior_credit      (1'b0),
      .prior_row_done    (1'b0),
      .stats_done      (stats_done),
      .line_cycles     (line_cycles)
  );

  // A frame offered to the back end is held until it is taken, starts are
  // at least two cycles apart, and a start request is answered in the next
  // cycle, though an answer may also come without one. Every frame starts each level at most
  // 4,096 rows after the frame offered before it, and the first one at most
  // 4,096 rows after counter 0, as the pyramid places frames of up to 4,095
  // rows from counter 0 after reset.
  // Frames are offered at least 16 cycles apart, the length of the shortest
  // frame at the pyramid.
  // Everything else is free, including aborts and drops. The proof script
  // cuts the frame done and busy flags of the wavefront units, so that a
  // frame can end at any time.
  localparam int unsigned BASE_STEP = 4096;

  logic          front_waiting;
  dof_front_t    held_front;
  logic          accepted;
  logic          requested;
  dof_ring_ptr_t offered_base;
  logic [3:0]    offer_age;

  always_ff @(posedge clk) begin
    front_waiting <= front_valid && !front_ready;
    held_front    <= front;
    accepted      <= start_accept;
    requested     <= start_request;
    if (!rst_n) begin
      offered_base <= '0;
      offer_age    <= '1;
    end else if (front_valid && front_ready) begin
      offered_base <= front.base;
      offer_age    <= '0;
    end else if (offer_age != '1) begin
      offer_age <= offer_age + 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (!front_waiting || front_valid && front == held_front);
      assume (!(start_accept && accepted));
      assume (!requested || start_accept || start_reject);
    end
    assume (!(start_accept && start_reject));
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (front_valid) begin
        assume (RING_W'(front.base[level] - offered_base[level]) <= RING_W'(BASE_STEP));
        assume (offer_age == '1);
      end
    end
  end

  // The slot of a ring counter is the slot of an earlier counter plus the
  // rows between the two, taken modulo the ring depth, from slot 0 at
  // counter 0 after reset. The counters wrap at 2^16, so the slot cannot be
  // taken from the counter alone. The checker follows the bases of every
  // frame offered, in order, and takes the slot of a starting frame back
  // from the newest one, which is at most two frames later.
  dof_ring_ptr_t                              model_base;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] model_slot;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] offered_slot;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] expected_slot;
  logic                                       frames;

  // A starting frame is at most three offers behind the newest, so the
  // differences fit in STEP_W bits, which keeps the remainders small.
  localparam int unsigned STEP_W = 14;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      logic [STEP_W-1:0] ahead;
      logic [STEP_W-1:0] back;
      ahead = STEP_W'(model_slot[level]) + STEP_W'(front.base[level] - model_base[level]);
      offered_slot[level] = SLOT_W'(ahead % STEP_W'(i_rows(level)));
      back = STEP_W'(model_base[level] - u_sched.i_base[level]) % STEP_W'(i_rows(level));
      expected_slot[level] = SLOT_W'((STEP_W'(model_slot[level]) + STEP_W'(i_rows(level)) - back)
          % STEP_W'(i_rows(level)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_base <= '0;
      model_slot <= '0;
      frames     <= 1'b0;
    end else begin
      if (front_valid && front_ready) begin
        model_base <= front.base;
        model_slot <= offered_slot;
      end
      if (u_sched.frame_start) begin
        frames <= 1'b1;
      end
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    p_base_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_sched.frame_start || u_sched.i_base_slot[level] == expected_slot[level]);
  end

  // reach: a second frame start after a frame dropped or aborted
  logic skipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped <= 1'b0;
    end else if (frame_abort || u_sched.frame_drop) begin
      skipped <= 1'b1;
    end
  end

  c_second_start :
  cover property (@(posedge clk) disable iff (!rst_n) u_sched.frame_start && frames && skipped);

endmodule
