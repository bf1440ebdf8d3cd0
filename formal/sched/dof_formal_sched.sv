module dof_formal_sched
  import dof_pkg::*;
#(
    parameter  int unsigned LATENCY_MAX = 6,
    parameter  int unsigned FRAMES      = 0,
    parameter  int unsigned PRIOR       = 0,
    localparam int unsigned LATENCY_W   = $clog2(LATENCY_MAX + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input dof_cfg_t                       cfg,
    input dof_cmd_t                       cmd,
    input dof_cfg_t                       cfg_front,
    input logic                           front_valid,
    input dof_frame_t                     front_frame,
    input dof_ring_ptr_t                  front_base,
    input logic                           front_rows_valid,
    input dof_ring_ptr_t                  i_write_ptr,
    input dof_ring_ptr_t                  i_saved_ptr,
    input dof_ring_ptr_t                  j_resident_ptr,
    input logic                           band_frame_ready,
    input logic                           group_ready,
    input logic          [(1<<CTX_W)-1:0] context_ready,
    input dof_update_t                    update_payload,
    input logic                           flow_credit,
    input logic                           flow_row_done,
    input logic                           stats_done,
    input logic                           prior_offered,
    input dof_prior_beat_t                prior_payload,
    input logic                           prior_credit,
    input logic                           prior_row_done,
    input logic          [ LATENCY_W-1:0] latency,
    input logic          [   LEVEL_W-1:0] watch_level,
    input logic          [       X_W-1:0] watch_x,
    input logic          [       Y_W-1:0] watch_y,
    input logic          [   LEVEL_W-1:0] coarse_level,
    input logic          [       X_W-1:0] coarse_x,
    input logic          [       Y_W-1:0] coarse_y
);

  localparam int unsigned HISTORY = LATENCY_MAX;

  typedef logic [RING_W-1:0] ring_t;

  logic                            front_busy;
  dof_frame_t                      front_tag;
  logic          [FRAME_CNT_W-1:0] next_frame;
  logic                            ref_valid;
  logic                            front_ready;
  logic                            frame_drop;
  logic                            report_valid;
  dof_outcome_e                    report_outcome;
  logic          [FRAME_CNT_W-1:0] report_frame;
  logic                            back_start;
  logic                            back_end;
  logic                            back_aborted;
  logic                            back_busy;
  logic                            back_pending;
  dof_frame_t                      back_frame;
  logic          [   HEIGHT_W-1:0] back_rows;
  dof_ring_ptr_t                   i_release_ptr;
  dof_ring_ptr_t                   grad_release_ptr;
  dof_ring_ptr_t                   j_release_ptr;
  logic                            fill_allowed;
  logic                            band_frame_valid;
  dof_front_t                      band_frame;
  dof_front_t                      front;
  logic                            back_flushed;
  logic                            back_written;
  logic                            group_valid;
  dof_group_t                      group;
  logic                            issue_valid;
  logic                            issue_first;
  dof_issue_t                      issue;
  logic                            update_valid;
  dof_update_t                     update;
  logic                            result_valid;
  dof_result_t                     result;
  logic          [           23:0] line_cycles;
  logic                            report_prior;
  logic                            prior_valid;
  logic                            prior_start;
  logic                            prior_buffer;
  logic                            prior_release;
  logic                            prior_beat_valid;
  dof_prior_beat_t                 prior_beat;
  logic                            prior_result_valid;
  dof_result_t                     prior_result;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                            started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // One frame, or with FRAMES set any number of frames one after another,
  // each queued once the frame before has ended. The configuration is held.
  logic front_push;
  logic pushed;
  logic rows_reported;
  logic front_waiting;
  dof_cfg_t held_cfg;
  dof_frame_t held_frame;
  dof_ring_ptr_t held_base;
  logic [LATENCY_W-1:0] held_latency;

  assign front_push  = front_valid && front_ready;
  assign front.frame = front_frame;
  assign front.base  = front_base;
  assign front.rows  = cfg.height;

  always_ff @(posedge clk) begin
    held_cfg      <= cfg;
    held_frame    <= front_frame;
    held_base     <= front_base;
    held_latency  <= latency;
    front_waiting <= front_valid && !front_ready;
    if (!rst_n) begin
      pushed        <= 1'b0;
      rows_reported <= 1'b0;
    end else begin
      if (front_push) begin
        pushed        <= 1'b1;
        rows_reported <= 1'b0;
      end else if (FRAMES != 0 && back_end) begin
        pushed <= 1'b0;
      end
      if (front_rows_valid) begin
        rows_reported <= 1'b1;
      end
    end
  end

  // ring pointers of the neighbours
  dof_ring_ptr_t held_i_write;
  dof_ring_ptr_t held_i_saved;
  dof_ring_ptr_t held_j_resident;
  dof_ring_ptr_t frame_base;

  always_ff @(posedge clk) begin
    held_i_write    <= i_write_ptr;
    held_i_saved    <= i_saved_ptr;
    held_j_resident <= j_resident_ptr;
    if (front_push) begin
      frame_base <= front_base;
    end
  end

  // Across frames each frame starts every level at the multiple of eight
  // after the rows of the frame before, as the pyramid places them.
  dof_ring_ptr_t next_base;
  logic          base_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_known <= 1'b0;
    end else if (front_push) begin
      base_known <= 1'b1;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        next_base[level] <= (32'(level) < 32'(cfg.levels)) ? (front_base[level] + ring_t'(
            level_size(32'(cfg.height), level)) + ring_t'(7)) & ~ring_t'(7) : front_base[level];
      end
    end
  end

  function automatic logic ahead(ring_t pointer, ring_t reference, int unsigned limit);
    ring_t difference;
    difference = pointer - reference;
    return 32'(difference) <= limit;
  endfunction

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg && latency == held_latency);
      assume (!front_waiting || front_valid && front_frame == held_frame && front_base == held_base);
    end
    assume (cfg.width >= WIDTH_W'(16) && cfg.width <= WIDTH_W'(MAX_WIDTH));
    assume (cfg.height >= HEIGHT_W'(8) && cfg.height <= HEIGHT_W'(16));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    assume (cfg.window_sel == '0);
    assume (cfg.iterations != '0 && 32'(cfg.iterations) <= MAX_ITER);
    assume (32'(latency) >= 1 && 32'(latency) <= LATENCY_MAX);
    assume (!pushed || !front_valid);
    assume (!front_rows_valid || pushed && !rows_reported);
    if (FRAMES != 0 && base_known) begin
      assume (front_base == next_base);
    end
    for (int level = 0; level < MAX_LEVELS; level++) begin
      int unsigned rows;
      rows = level_size(32'(cfg.height), level);
      if (!pushed) begin
        // nothing of the frame is written before it is queued
        assume (i_write_ptr[level] == front_base[level]
                && i_saved_ptr[level] == front_base[level]
                && j_resident_ptr[level] == front_base[level]);
      end else begin
        assume (ahead(i_write_ptr[level], held_i_write[level], rows));
        assume (ahead(i_saved_ptr[level], held_i_saved[level], rows));
        assume (ahead(j_resident_ptr[level], held_j_resident[level], rows));
        assume (ahead(i_write_ptr[level], frame_base[level], rows));
        assume (ahead(j_resident_ptr[level], frame_base[level], rows));
        assume (ahead(i_saved_ptr[level], frame_base[level], rows));
        assume (ahead(i_write_ptr[level], i_saved_ptr[level], rows));
        // the writers never pass the rows that sched still holds
        assume (ahead(i_write_ptr[level], i_release_ptr[level], i_rows(level)));
        assume (ahead(j_resident_ptr[level], j_release_ptr[level], j_rows(level)));
      end
    end
  end

  // solver with a fixed latency from the first cycle of the slot
  logic [HISTORY-1:0] issued;
  logic [HISTORY-1:0][CTX_W-1:0] issued_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[HISTORY-2:0], issue_valid && issue_first};
    end
    issued_ctx <= {issued_ctx[HISTORY-2:0], issue.ctx};
  end

  always_comb begin
    update_valid = 1'b0;
    update       = update_payload;
    for (int delay = 1; delay <= HISTORY; delay++) begin
      if (32'(latency) == delay) begin
        update_valid = issued[delay-1];
        update.ctx   = issued_ctx[delay-1];
      end
    end
  end

  // post takes a row before it frees a buffer or writes it
  logic [HEIGHT_W-1:0] credits_owed;
  logic [HEIGHT_W-1:0] writes_owed;
  logic                row_emitted;

  assign row_emitted = result_valid && result.line_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_owed <= '0;
      writes_owed  <= '0;
    end else begin
      credits_owed <= credits_owed + HEIGHT_W'(row_emitted) - HEIGHT_W'(flow_credit);
      writes_owed  <= writes_owed + HEIGHT_W'(row_emitted) - HEIGHT_W'(flow_row_done);
    end
  end

  always_comb begin
    assume (!flow_credit || credits_owed != '0);
    assume (!flow_row_done || writes_owed != '0);
  end

  // Without PRIOR the map is off and its ports are idle. With it, band
  // reads the map of the back frame from prior_start in row order, at most
  // PRIOR_STORE_ROWS rows ahead of the releases, and post frees and writes
  // only prior rows that it has received. Band drops the padding beats of
  // the last 64-byte block of a row.
  localparam int unsigned PRIOR_COUNT_W = HEIGHT_W + 1;

  typedef logic [PRIOR_COUNT_W-1:0] prior_count_t;

  logic [LEVEL_W-1:0] prior_level;
  prior_count_t prior_height;
  logic [WIDTH_W-1:0] prior_beats;
  logic prior_reading;
  prior_count_t prior_sent;
  prior_count_t prior_released;
  logic [WIDTH_W-1:0] prior_beat_index;
  prior_count_t prior_credits_owed;
  prior_count_t prior_writes_owed;
  logic prior_row_emitted;
  logic held_front_prior;

  always_ff @(posedge clk) begin
    held_front_prior <= cfg_front.prior_enable;
  end

  assign prior_level = LEVEL_W'(cfg.levels - 1'b1);
  assign prior_height = PRIOR_COUNT_W'(level_size(32'(cfg.height), 32'(prior_level)));
  assign prior_beats = WIDTH_W'((level_size(32'(cfg.width), 32'(prior_level))
      + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS);
  assign prior_row_emitted = prior_result_valid && prior_result.line_end;
  assign prior_beat_valid = prior_offered && prior_reading && prior_sent < prior_height
      && prior_sent < prior_released + PRIOR_COUNT_W'(PRIOR_STORE_ROWS);
  assign prior_beat.words = prior_payload.words;
  assign prior_beat.last = prior_beat_index == prior_beats - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_reading      <= 1'b0;
      prior_sent         <= '0;
      prior_released     <= '0;
      prior_beat_index   <= '0;
      prior_credits_owed <= '0;
      prior_writes_owed  <= '0;
    end else begin
      if (prior_start) begin
        prior_reading <= 1'b1;
      end
      if (prior_beat_valid) begin
        prior_beat_index <= prior_beat.last ? '0 : prior_beat_index + 1'b1;
        if (prior_beat.last) begin
          prior_sent <= prior_sent + 1'b1;
        end
      end
      if (prior_release) begin
        prior_released <= prior_released + 1'b1;
      end
      prior_credits_owed <= prior_credits_owed + PRIOR_COUNT_W'(prior_row_emitted)
          - PRIOR_COUNT_W'(prior_credit);
      prior_writes_owed <= prior_writes_owed + PRIOR_COUNT_W'(prior_row_emitted)
          - PRIOR_COUNT_W'(prior_row_done);
    end
  end

  always_comb begin
    if (PRIOR == 0) begin
      assume (!cfg.prior_enable && !prior_offered && !prior_credit && !prior_row_done);
    end else begin
      assume (cfg.prior_enable || !cfg_front.prior_enable);
      if (started) begin
        assume (cfg_front.prior_enable == held_front_prior);
      end
      assume (32'(level_size(32'(cfg.width), 32'(prior_level))) <= PRIOR_MAX_WIDTH);
      assume (!prior_credit || prior_credits_owed != '0);
      assume (!prior_row_done || prior_writes_owed != '0);
    end
  end

  dof_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cmd             (cmd),
      .cfg_front       (cfg_front),
      .start_request   (1'b0),
      .start_accept    (1'b0),
      .start_reject    (1'b0),
      .front_busy      (front_busy),
      .front_tag       (front_tag),
      .next_frame      (next_frame),
      .ref_valid       (ref_valid),
      .front_valid     (front_valid),
      .front_ready     (front_ready),
      .front           (front),
      .front_rows_valid(front_rows_valid),
      .front_rows      (cfg.height),
      .front_outcome   (OUTCOME_COMPLETE),
      .frame_abort     (1'b0),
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
      .report_prior      (report_prior),
      .prior_valid       (prior_valid),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .prior_credit      (prior_credit),
      .prior_row_done    (prior_row_done),
      .stats_done      (stats_done),
      .line_cycles     (line_cycles)
  );

  dof_formal_sched_check u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .front_push    (front_push),
      .front_base    (front_base),
      .i_write_ptr   (i_write_ptr),
      .j_resident_ptr(j_resident_ptr),
      .i_release_ptr (i_release_ptr),
      .j_release_ptr (j_release_ptr),
      .issue_valid   (issue_valid),
      .issue_first   (issue_first),
      .issue         (issue),
      .update        (update),
      .result        (result),
      .update_valid  (update_valid),
      .result_valid  (result_valid),
      .flow_credit   (flow_credit),
      .back_end      (back_end),
      .back_aborted  (back_aborted)
  );

  if (PRIOR != 0) begin : g_prior
    dof_formal_sched_prior u_prior (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg               (cfg),
        .back_frame        (back_frame),
        .issue             (issue),
        .prior_beat        (prior_beat),
        .prior_result      (prior_result),
        .uses_prior        (u_sched.u_frame.front_prior),
        .back_start        (back_start),
        .back_end          (back_end),
        .back_aborted      (back_aborted),
        .prior_start       (prior_start),
        .prior_buffer      (prior_buffer),
        .prior_release     (prior_release),
        .prior_beat_valid  (prior_beat_valid),
        .issue_valid       (issue_valid),
        .issue_first       (issue_first),
        .prior_result_valid(prior_result_valid),
        .prior_credit      (prior_credit),
        .prior_row_done    (prior_row_done)
    );
  end

  // watched pixels, held for the trace and inside the frame
  if (FRAMES != 0) begin : g_watch
    logic [LEVEL_W-1:0] held_watch_level;
    logic [    X_W-1:0] held_watch_x;
    logic [    Y_W-1:0] held_watch_y;
    logic [LEVEL_W-1:0] held_coarse_level;
    logic [    X_W-1:0] held_coarse_x;
    logic [    Y_W-1:0] held_coarse_y;

    always_ff @(posedge clk) begin
      held_watch_level  <= watch_level;
      held_watch_x      <= watch_x;
      held_watch_y      <= watch_y;
      held_coarse_level <= coarse_level;
      held_coarse_x     <= coarse_x;
      held_coarse_y     <= coarse_y;
    end

    always_comb begin
      if (started) begin
        assume (watch_level == held_watch_level && watch_x == held_watch_x
                && watch_y == held_watch_y && coarse_level == held_coarse_level
                && coarse_x == held_coarse_x && coarse_y == held_coarse_y);
      end
      assume (32'(watch_level) < 32'(cfg.levels) && 32'(coarse_level) < 32'(cfg.levels));
      assume (32'(watch_x) < level_size(32'(cfg.width), 32'(watch_level)));
      assume (32'(watch_y) < level_size(32'(cfg.height), 32'(watch_level)));
      assume (32'(coarse_x) < level_size(32'(cfg.width), 32'(coarse_level)));
      assume (32'(coarse_y) < level_size(32'(cfg.height), 32'(coarse_level)));
    end

    // strengthening of the induction over frames
    logic buffer_taken;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_taken <= 1'b0;
      end else begin
        buffer_taken <= u_sched.buffer_take;
      end
    end

    always_comb begin
      if (started && rst_n) begin
        assert (32'(u_sched.row_buffers) <= POST_ROW_BUFFERS);
        assert (32'(u_watch.open_rows) + 32'(u_sched.row_buffers) + 32'(buffer_taken)
                == POST_ROW_BUFFERS);
        assert (32'(credits_owed) <= 32'(u_watch.open_rows));
      end
    end

    dof_formal_sched_watch u_watch (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg),
        .base          (frame_base),
        .i_write_ptr   (i_write_ptr),
        .j_resident_ptr(j_resident_ptr),
        .i_release_ptr (i_release_ptr),
        .j_release_ptr (j_release_ptr),
        .back_start    (back_start),
        .back_end      (back_end),
        .back_aborted  (back_aborted),
        .issue_valid   (issue_valid),
        .issue_first   (issue_first),
        .issue         (issue),
        .update        (update),
        .result        (result),
        .update_valid  (update_valid),
        .result_valid  (result_valid),
        .flow_credit   (flow_credit),
        .watch_level   (watch_level),
        .watch_x       (watch_x),
        .watch_y       (watch_y),
        .coarse_level  (coarse_level),
        .coarse_x      (coarse_x),
        .coarse_y      (coarse_y)
    );
  end

  // reach of the bounded proofs, and a ring counter that wraps inside a frame
  logic wrapped;

  always_comb begin
    wrapped = 1'b0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (pushed && i_write_ptr[level] < frame_base[level]) begin
        wrapped = 1'b1;
      end
    end
  end

  c_coarse_issue :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_first && issue.level != '0);
  c_level0_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_first && issue.level == '0);
  c_result :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid);
  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) wrapped && issue_valid && issue_first);

endmodule
