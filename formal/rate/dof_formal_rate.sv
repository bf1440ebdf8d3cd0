module dof_formal_rate
  import dof_pkg::*;
#(
    parameter  int unsigned LATENCY_MAX  = 16,
    parameter  int unsigned GAP_CYCLES   = 48,
    localparam int unsigned LATENCY_W    = $clog2(LATENCY_MAX + 1),
    localparam int unsigned TABLE_ROWS   = SLOT_MAX * WARP_ROWS + 1,
    localparam int unsigned GRAD_SLOT_W  = $clog2(GRAD_ROWS),
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_MAX + 1),
    localparam int unsigned LOOP_SLOTS_W = 6
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic        [SLOT_COUNT_W-1:0]                  slot_length,
    input logic        [LOOP_SLOTS_W-1:0]                  loop_slots,
    input logic        [      ITER_W-1:0]                  iterations,
    input logic        [    LEVELS_W-1:0]                  levels,
    input logic        [     WIDTH_W-1:0]                  width,
    input logic        [    HEIGHT_W-1:0]                  height,
    input logic                                            group_offer,
    input dof_group_t                                      group_in,
    input logic        [  TABLE_ROWS-1:0][     SLOT_W-1:0] group_i_slot,
    input logic        [  TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] group_grad_slot,
    input dof_update_t                                     update_payload,
    input logic        [   LATENCY_W-1:0]                  latency
);

  localparam int unsigned HISTORY = LATENCY_MAX;
  localparam int unsigned COUNT_W = 12;
  // depth of the issue queue of dof_sched_issue
  localparam int unsigned QUEUE_GROUPS = 8;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // configuration held for the trace
  logic [SLOT_COUNT_W-1:0] held_slot_length;
  logic [LOOP_SLOTS_W-1:0] held_loop_slots;
  logic [      ITER_W-1:0] held_iterations;
  logic [    LEVELS_W-1:0] held_levels;
  logic [     WIDTH_W-1:0] held_width;
  logic [    HEIGHT_W-1:0] held_height;
  logic [   LATENCY_W-1:0] held_latency;

  always_ff @(posedge clk) begin
    held_slot_length <= slot_length;
    held_loop_slots  <= loop_slots;
    held_iterations  <= iterations;
    held_levels      <= levels;
    held_width       <= width;
    held_height      <= height;
    held_latency     <= latency;
  end

  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_widths[level]  = WIDTH_W'(level_size(32'(width), level));
      level_heights[level] = HEIGHT_W'(level_size(32'(height), level));
    end
  end

  // groups of whole rows of a level, cut at multiples of 16 pixels
  logic           group_accept;
  logic           next_free;
  logic [WIDTH_W:0] group_room;

  assign group_accept = group_offer && next_free;
  assign group_room   = (WIDTH_W + 1)'(level_widths[group_in.level]) - (WIDTH_W + 1)'(group_in.x);

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (slot_length == held_slot_length && loop_slots == held_loop_slots
              && iterations == held_iterations && levels == held_levels
              && width == held_width && height == held_height && latency == held_latency);
    end
    assume (slot_length == SLOT_COUNT_W'(2) || slot_length == SLOT_COUNT_W'(3));
    assume (iterations != '0 && 32'(iterations) <= MAX_ITER);
    assume (levels != '0 && 32'(levels) <= MAX_LEVELS);
    assume (width >= WIDTH_W'(16) && 32'(width) <= MAX_WIDTH);
    assume (height >= HEIGHT_W'(8) && height <= HEIGHT_W'(16));
    assume (loop_slots >= LOOP_SLOTS_W'(2) && loop_slots <= LOOP_SLOTS_W'(20));
    // the solver answers inside the loop, as LOOP_CYCLES requires
    assume (latency != '0 && 32'(latency) <= LATENCY_MAX);
    assume (32'(latency) + 32'(slot_length) <= 32'(loop_slots) * 32'(slot_length));
    if (group_offer) begin
      assume (LEVELS_W'(group_in.level) < levels);
      assume (group_in.row < Y_W'(level_heights[group_in.level]));
      assume (group_in.x[GROUP_IDX_W-1:0] == '0 && group_room > '0);
      assume ((WIDTH_W + 1)'(group_in.count) ==
              ((group_room < (WIDTH_W + 1)'(GROUP_PIX)) ? group_room : (WIDTH_W + 1)'(GROUP_PIX)));
    end
  end

  // solver with a fixed latency from the first cycle of the slot
  logic                          issue_valid;
  logic                          issue_first;
  dof_issue_t                    issue;
  logic                          update_valid;
  dof_update_t                   update;
  logic [HISTORY-1:0]            issued;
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

  // issue unit with the coarse store that prepares its guesses
  logic                                  prepare_valid;
  logic        [                    1:0] prepare_buffer;
  dof_group_t                            prepare_group;
  logic                                  prepare_ready;
  logic        [                    3:0] guess_ready;
  logic        [                    1:0] guess_buffer;
  logic        [        GROUP_IDX_W-1:0] guess_index;
  dof_flow_t                             guess_flow;
  logic                                  result_valid;
  dof_result_t                           result;
  logic                                  coarse_valid;
  logic        [            LEVEL_W-1:0] coarse_level;
  logic        [                    1:0] coarse_row_mod;
  logic        [                X_W-1:0] coarse_x;
  logic                                  coarse_row_last;
  dof_flow_t                             coarse_flow;
  logic                                  level0_row_done;
  logic                                  busy;
  logic                                  fill_allowed;
  logic        [         MAX_LEVELS-1:0] coarse_row_done;

  logic [COUNT_W-1:0] pass_minimum;
  // Flow row buffers are outside this proof. Every coarse row counts as
  // complete, because the environment offers groups of any row.
  logic               buffer_take;

  dof_sched_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (1'b0),
      .flush          (1'b0),
      .abort          (1'b0),
      .slot_length    (slot_length),
      .loop_slots     (loop_slots),
      .pass_slots     (LOOP_SLOTS_W'(pass_minimum)),
      .iterations     (iterations),
      .level_widths   (level_widths),
      .height         (height),
      .group_accept   (group_accept),
      .group_in       (group_in),
      .group_i_slot   (group_i_slot),
      .group_grad_slot(group_grad_slot),
      .next_free      (next_free),
      .prepare_valid  (prepare_valid),
      .prepare_buffer (prepare_buffer),
      .prepare_group  (prepare_group),
      .prepare_ready  (prepare_ready),
      .coarsest       (LEVEL_W'(levels - 1'b1)),
      .level_heights  (level_heights),
      .done_rows      (level_heights),
      .guess_ready    (guess_ready),
      .guess_buffer   (guess_buffer),
      .guess_index    (guess_index),
      .guess_flow     (guess_flow),
      .context_ready  ('1),
      .buffer_free    (1'b1),
      .buffer_take    (buffer_take),
      .issue_valid    (issue_valid),
      .issue_first    (issue_first),
      .issue          (issue),
      .update_valid   (update_valid),
      .update         (update),
      .result_valid   (result_valid),
      .result         (result),
      .coarse_valid   (coarse_valid),
      .coarse_level   (coarse_level),
      .coarse_row_mod (coarse_row_mod),
      .coarse_x       (coarse_x),
      .coarse_row_last(coarse_row_last),
      .coarse_flow    (coarse_flow),
      .row_done       (level0_row_done),
      .busy           (busy),
      .fill_allowed   (fill_allowed)
  );

  dof_sched_coarse u_coarse (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (1'b0),
      .flush         (1'b0),
      .frame_end       (1'b0),
      .levels        (levels),
      .level_widths  (level_widths),
      .level_heights (level_heights),
      .write_valid   (coarse_valid),
      .write_level   (coarse_level),
      .write_row_mod (coarse_row_mod),
      .write_x       (coarse_x),
      .write_row_last(coarse_row_last),
      .write_flow    (coarse_flow),
      .prepare_valid (prepare_valid),
      .prepare_buffer(prepare_buffer),
      .prepare_group (prepare_group),
      .prepare_ready (prepare_ready),
      .guess_ready   (guess_ready),
      .read_buffer   (guess_buffer),
      .read_index    (guess_index),
      .read_flow     (guess_flow),
      .row_done      (coarse_row_done),
      .prior_use       (1'b0),
      .prior_beat_valid(1'b0),
      .prior_beat      ('0),
      .prior_rows      (),
      .prior_release   ()
  );

  // cycles in which a queued group waits while no group issues
  logic [COUNT_W-1:0] gap_cycles;
  logic               waiting;

  assign waiting = u_issue.next_valid && !u_issue.current_valid && !u_issue.promote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_cycles <= '0;
    end else begin
      gap_cycles <= waiting ? gap_cycles + 1'b1 : '0;
    end
  end

  // slot offsets inside the current group, from 0 at its first slot
  logic [COUNT_W-1:0] slot_offset;
  logic [COUNT_W-1:0] this_offset;
  logic [COUNT_W-1:0] pass_slots;
  logic [COUNT_W-1:0] group_count;
  logic [COUNT_W-1:0] last_offset;
  logic               last_issue;

  assign this_offset = u_issue.promote ? '0 : slot_offset + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_offset <= '0;
    end else if (u_issue.selected_valid) begin
      slot_offset <= this_offset;
    end
  end

  // pass length of the schedule, max(n, P) with P = max(16, loop slots)
  assign pass_minimum = (loop_slots > LOOP_SLOTS_W'(GROUP_PIX)) ? COUNT_W'(loop_slots) :
      COUNT_W'(GROUP_PIX);

  always_comb begin
    group_count = COUNT_W'(u_issue.selected.group.count);
    pass_slots = (pass_minimum > group_count) ? pass_minimum : group_count;
    last_offset = COUNT_W'(iterations - 1'b1) * pass_slots + group_count - 1'b1;
  end

  assign last_issue = u_issue.do_issue && u_issue.last_iteration && u_issue.pass_end;

  // A pixel of a first pass waits for a context that the group two before it
  // still has in the loop only in the first LATENCY_MAX cycles of its group,
  // because every such context was issued before the group started.
  logic [COUNT_W-1:0] group_age;

  always_ff @(posedge clk) begin
    if (!rst_n || u_issue.promote) begin
      group_age <= '0;
    end else if (group_age != '1) begin
      group_age <= group_age + 1'b1;
    end
  end

  p_context_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_issue.current_valid && u_issue.tensor_wait) || group_age < COUNT_W'(LATENCY_MAX));

  p_group_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_issue || this_offset == last_offset);
  p_group_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_cycles <= COUNT_W'(GAP_CYCLES));

  // invariants that carry the induction
  logic [COUNT_W-1:0] current_count;
  logic [COUNT_W-1:0] current_pass;

  always_comb begin
    current_count = COUNT_W'(u_issue.current.group.count);
    current_pass = (pass_minimum > current_count) ? pass_minimum : current_count;
  end

  p_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_issue.current_valid || slot_offset + 1'b1 ==
      COUNT_W'(u_issue.iteration - 1'b1) * current_pass + COUNT_W'(u_issue.pass_slot));
  p_pass_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_issue.current_valid || u_issue.iteration != '0 && u_issue.iteration <= iterations
      && COUNT_W'(u_issue.pass_slot) < ((u_issue.iteration == iterations) ? current_count : current_pass));
  p_current_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_issue.current_valid || current_count != '0 && current_count <= COUNT_W'(GROUP_PIX));
  for (genvar index = 0; index < QUEUE_GROUPS; index++) begin : g_queue
    p_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_issue.queued) <= index || u_issue.queue[index].group.count != '0
        && 32'(u_issue.queue[index].group.count) <= GROUP_PIX);
  end
  p_queued_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_issue.queued) <= QUEUE_GROUPS);

  // The solver answers every outstanding context, and a guess in preparation
  // belongs to the head of the queue. The proof's reader cannot name the enum
  // constants of dof_sched_coarse through the hierarchy, so its fetch states
  // are written as their codes (0 idle, 2 build).
  for (genvar context_index = 0; context_index < (1 << CTX_W); context_index++) begin : g_pending
    logic answered;

    always_comb begin
      answered = issue_valid && issue_first && issue.ctx == CTX_W'(context_index);
      for (int delay = 0; delay < HISTORY; delay++) begin
        if (delay < 32'(latency) && issued[delay] && issued_ctx[delay] == CTX_W'(context_index)) begin
          answered = 1'b1;
        end
      end
    end

    p_pending_answered :
    assert property (@(posedge clk) disable iff (!rst_n) !u_issue.pending[context_index] || answered);
  end

  // Contexts follow the ring in queue order, and in a first pass every issue
  // since the group started took a context below the next pixel's, so a pending
  // context of the next pixel was issued before the group started.
  p_next_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_issue.current_valid || !u_issue.next_valid
      || u_issue.next_entry.base == u_issue.current.base + CTX_W'(u_issue.current.group.count));
  for (genvar index = 0; index + 1 < QUEUE_GROUPS; index++) begin : g_queue_ring
    p_queue_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(u_issue.queued) <= index + 1 || u_issue.queue[index+1].base ==
        u_issue.queue[index].base + CTX_W'(u_issue.queue[index].group.count));
  end
  p_accept_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.queued == '0 && (!u_issue.current_valid || u_issue.accept_base ==
      u_issue.current.base + CTX_W'(u_issue.current.group.count)) || u_issue.queued != '0
      && u_issue.accept_base == u_issue.queue[u_issue.queued-1'b1].base
      + CTX_W'(u_issue.queue[u_issue.queued-1'b1].group.count));
  p_issue_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_issue.current_valid || u_issue.iteration != ITER_W'(1) || !(issue_valid && issue_first)
      || COUNT_W'(CTX_W'(issue.ctx - u_issue.current.base)) < COUNT_W'(u_issue.pass_slot));
  for (genvar delay = 0; delay < HISTORY; delay++) begin : g_history_in_pass
    p_history_in_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_issue.current_valid || u_issue.iteration != ITER_W'(1) || !issued[delay]
        || COUNT_W'(delay) >= group_age
        || COUNT_W'(CTX_W'(issued_ctx[delay] - u_issue.current.base)) < COUNT_W'(u_issue.pass_slot));
  end

  // a group may start at its first guess, while the rest of its build goes on
  p_fetch_for_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.fetch_state == 2'd0 || u_issue.next_prepared
      && u_coarse.fetch_buffer == u_issue.queue[u_issue.prepared-1'b1].buffer
      || u_coarse.fetch_state == 2'd2 && u_coarse.guess_ready[u_coarse.fetch_buffer]
      && !u_issue.next_prepared
      && (!u_issue.next_valid || u_issue.next_entry.buffer != u_coarse.fetch_buffer));
  p_prepared_with_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.prepared <= u_issue.queued && u_issue.prepared <= 2);
  p_guess_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_issue.next_valid || !u_issue.next_prepared
      || u_coarse.guess_ready[u_issue.next_entry.buffer] || u_coarse.fetch_state != 2'd0)
      && (u_issue.prepared < 2 || u_coarse.guess_ready[u_issue.next_entry.buffer]));
  p_window_returning :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.fetch_state != 2'd2 || u_coarse.window_complete
      || u_coarse.read_returned && u_coarse.returned_tag == 2'd3
      || u_coarse.read_staged && u_coarse.staged_tag == 2'd3);
  p_build_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.fetch_state != 2'd2 || 32'(u_coarse.build_index) <= 32'(u_coarse.fetch_count) + 3
      && u_coarse.fetch_count != '0 && 32'(u_coarse.fetch_count) <= GROUP_PIX);
  p_fetch_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.fetch_state != 2'd3 && (u_coarse.fetch_state == 2'd0 || u_coarse.fetch_count != '0
      && 32'(u_coarse.fetch_count) <= GROUP_PIX) && (u_coarse.fetch_state != 2'd1
      || u_coarse.build_index == '0));

  // reach: a group of three passes and a long wait for a guess
  c_three_passes :
  cover property (@(posedge clk) disable iff (!rst_n) last_issue && iterations == ITER_W'(3));
  c_long_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap_cycles == COUNT_W'(GAP_CYCLES / 2));

endmodule
