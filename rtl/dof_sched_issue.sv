module dof_sched_issue
  import dof_pkg::*;
#(
    localparam int unsigned TABLE_ROWS = SLOT_MAX * WARP_ROWS + 1,
    localparam int unsigned GRAD_SLOT_W = $clog2(GRAD_ROWS),
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_MAX + 1),
    localparam int unsigned LOOP_SLOTS_W = 6,
    localparam int unsigned GUESS_BUFFER_W = 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   frame_start,
    input  logic                                                   flush,
    input  logic                                                   abort,
    input  logic        [       SLOT_COUNT_W-1:0]                  slot_length,
    input  logic        [       LOOP_SLOTS_W-1:0]                  loop_slots,
    input  logic        [       LOOP_SLOTS_W-1:0]                  pass_slots,
    input  logic        [             ITER_W-1:0]                  iterations,
    input  logic        [         MAX_LEVELS-1:0][    WIDTH_W-1:0] level_widths,
    input  logic        [           HEIGHT_W-1:0]                  height,
    input  logic                                                   prior_enable,
    input  logic        [            LEVEL_W-1:0]                  prior_level,
    input  logic        [           HEIGHT_W-1:0]                  prior_height,
    input  logic                                                   group_accept,
    input  dof_group_t                                             group_in,
    input  logic        [         TABLE_ROWS-1:0][     SLOT_W-1:0] group_i_slot,
    input  logic        [         TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] group_grad_slot,
    output logic                                                   next_free,
    output logic                                                   queue_short,
    output logic                                                   prepare_valid,
    output logic        [     GUESS_BUFFER_W-1:0]                  prepare_buffer,
    output dof_group_t                                             prepare_group,
    input  logic                                                   prepare_ready,
    input  logic        [            LEVEL_W-1:0]                  coarsest,
    input  logic        [         MAX_LEVELS-1:0][   HEIGHT_W-1:0] level_heights,
    input  logic        [         MAX_LEVELS-1:0][   HEIGHT_W-1:0] done_rows,
    input  logic        [(1<<GUESS_BUFFER_W)-1:0]                  guess_ready,
    output logic        [     GUESS_BUFFER_W-1:0]                  guess_buffer,
    output logic        [        GROUP_IDX_W-1:0]                  guess_index,
    input  dof_flow_t                                              guess_flow,
    input  logic        [         (1<<CTX_W)-1:0]                  context_ready,
    input  logic                                                   buffer_free,
    output logic                                                   buffer_take,
    output logic                                                   issue_valid,
    output logic                                                   issue_first,
    output dof_issue_t                                             issue,
    input  logic                                                   update_valid,
    input  dof_update_t                                            update,
    output logic                                                   result_valid,
    output dof_result_t                                            result,
    output logic                                                   prior_result_valid,
    output dof_result_t                                            prior_result,
    output logic                                                   coarse_valid,
    output logic        [            LEVEL_W-1:0]                  coarse_level,
    output logic        [                    1:0]                  coarse_row_mod,
    output logic        [                X_W-1:0]                  coarse_x,
    output logic                                                   coarse_row_last,
    output dof_flow_t                                              coarse_flow,
    output logic                                                   row_done,
    output logic                                                   busy,
    output logic                                                   fill_allowed
);

  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned SLOT_INDEX_W = $clog2(GROUP_PIX);
  localparam int unsigned PASS_W = LOOP_SLOTS_W + 1;

  typedef struct packed {
    dof_group_t                             group;
    logic [GUESS_BUFFER_W-1:0]              buffer;
    logic [CTX_W-1:0]                       base;
    logic [TABLE_ROWS-1:0][SLOT_W-1:0]      i_slot;
    logic [TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] grad_slot;
  } entry_t;

  // slot timeline, 16 slots then one maintenance cycle
  logic [SLOT_COUNT_W-1:0] phase;
  logic [SLOT_INDEX_W-1:0] slot_index;
  logic                    maintenance;
  logic                    slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= '0;
      slot_index  <= '0;
      maintenance <= 1'b0;
    end else if (frame_start) begin
      phase       <= '0;
      slot_index  <= '0;
      maintenance <= 1'b0;
    end else if (maintenance) begin
      maintenance <= 1'b0;
      phase       <= '0;
    end else if (phase >= slot_length - 1'b1) begin
      phase      <= '0;
      slot_index <= slot_index + 1'b1;
      if (slot_index == SLOT_INDEX_W'(GROUP_PIX - 1)) begin
        maintenance <= 1'b1;
      end
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign slot_start = !maintenance && phase == '0;

  // Groups are announced up to eight ahead of the issuing one, so that
  // dof_grad and the G side of the solver prepare the first group of a row
  // while earlier groups issue. Narrow rows need the depth, because a group
  // takes about 90 cycles from its announcement to its first solved tensor.
  // The coarse guesses of the next two groups are built ahead into buffers of
  // their own, so that a group after a short one does not wait for its build.
  localparam int unsigned ANNOUNCED = 8;
  localparam int unsigned QUEUED_W = $clog2(ANNOUNCED + 1);
  localparam int unsigned QUEUE_INDEX_W = $clog2(ANNOUNCED);
  localparam int unsigned PREPARED_AHEAD = 2;
  localparam int unsigned SHORT_QUEUE = 4;

  entry_t    [     ANNOUNCED-1:0] queue;
  logic      [      QUEUED_W-1:0] queued;
  entry_t                         next_entry;
  logic                           next_valid;
  logic                           next_prepared;
  logic      [      QUEUED_W-1:0] prepared;
  logic      [GUESS_BUFFER_W-1:0] accept_buffer;
  logic      [         CTX_W-1:0] accept_base;
  entry_t                         current;
  logic                           current_valid;
  logic      [        ITER_W-1:0] iteration;
  logic      [        PASS_W-1:0] pass_slot;
  logic      [      CONTEXTS-1:0] pending;
  logic      [      CONTEXTS-1:0] final_iteration;
  dof_flow_t [      CONTEXTS-1:0] context_flow;

  logic                           promote;
  logic                           selected_valid;
  entry_t                         selected;
  logic      [        ITER_W-1:0] selected_iteration;
  logic      [        PASS_W-1:0] selected_pass;
  logic      [        PASS_W-1:0] pass_length;
  logic                           pass_end;
  logic                           do_issue;
  logic                           last_iteration;
  logic      [         CTX_W-1:0] issue_context;
  logic      [        PASS_W-1:0] count;
  logic                           tensor_wait;
  logic      [         CTX_W-1:0] wait_context;
  logic      [         CTX_W-1:0] next_context;
  logic                           next_row_start;

  // A pixel waits in its first pass until its own G side is solved. Waiting
  // for the whole group at promotion would expose the tensor latency of
  // dof_grad and the G side once per group.
  assign wait_context = current.base + CTX_W'(pass_slot);
  assign next_context = next_entry.base;
  assign tensor_wait = current_valid && iteration == ITER_W'(1) &&
      pass_slot < PASS_W'(current.group.count) &&
      (!context_ready[wait_context] || pending[wait_context]);

  assign next_row_start = next_entry.group.level == '0 && next_entry.group.row_first;
  assign promote = slot_start && !current_valid && next_valid && next_prepared && !flush &&
      context_ready[next_context] && !pending[next_context] && guess_ready[next_entry.buffer] &&
      (!next_row_start || buffer_free);
  assign buffer_take = promote && next_row_start;
  assign selected_valid = slot_start && !flush && (current_valid && !tensor_wait || promote);
  assign selected = current_valid ? current : next_entry;
  assign selected_iteration = current_valid ? iteration : ITER_W'(1);
  assign selected_pass = current_valid ? pass_slot : '0;
  assign count = PASS_W'(selected.group.count);
  assign last_iteration = selected_iteration == iterations;

  // a pass that is not the last waits out the loop latency and a full group
  assign pass_length = last_iteration ? count : PASS_W'(pass_slots);

  assign pass_end = selected_pass + 1'b1 == pass_length;
  assign do_issue = selected_valid && selected_pass < count;
  assign issue_context = selected.base + CTX_W'(selected_pass);
  assign guess_buffer = selected.buffer;
  assign guess_index = GROUP_IDX_W'(selected_pass);

  // announced groups
  entry_t accepted;

  always_comb begin
    accepted.group     = group_in;
    accepted.buffer    = accept_buffer;
    accepted.base      = accept_base;
    accepted.i_slot    = group_i_slot;
    accepted.grad_slot = group_grad_slot;
  end

  assign next_entry = queue[0];
  assign next_valid = queued != '0;
  assign next_prepared = prepared != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue         <= '0;
      queued        <= '0;
      prepared      <= '0;
      accept_buffer <= '0;
    end else if (flush) begin
      queued   <= '0;
      prepared <= '0;
    end else begin
      entry_t [ANNOUNCED-1:0] next_queue;
      logic   [ QUEUED_W-1:0] next_queued;
      next_queue  = queue;
      next_queued = queued;

      prepared <= prepared + QUEUED_W'(prepare_valid) - QUEUED_W'(promote);

      if (promote) begin
        for (int unsigned index = 0; index + 1 < ANNOUNCED; index++) begin
          next_queue[index] = queue[index+1];
        end
        next_queued = next_queued - 1'b1;
      end

      if (group_accept) begin
        for (int unsigned index = 0; index < ANNOUNCED; index++) begin
          if (next_queued == QUEUED_W'(index)) begin
            next_queue[index] = accepted;
          end
        end
        next_queued = next_queued + 1'b1;
        accept_buffer <= accept_buffer + 1'b1;
      end

      queue  <= next_queue;
      queued <= next_queued;
    end
  end

  assign next_free   = queued != QUEUED_W'(ANNOUNCED);
  assign queue_short = queued < QUEUED_W'(SHORT_QUEUE);

  // Contexts are taken from a ring in the order in which groups are accepted.
  // The solver numbers tensors by the same count, and both restart it at an
  // abort, when neither dof_grad nor the solver holds a tensor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_base <= '0;
    end else if (abort) begin
      accept_base <= '0;
    end else if (group_accept) begin
      accept_base <= accept_base + CTX_W'(group_in.count);
    end
  end

  // coarse guesses of the next groups, in queue order, once their coarse rows are complete
  logic [HEIGHT_W-1:0] coarse_done;
  logic [HEIGHT_W-1:0] coarse_height;
  logic                coarse_complete;

  assign coarse_done = done_rows[prepare_group.level+1'b1];
  assign coarse_height = level_heights[prepare_group.level+1'b1];
  assign coarse_complete = prepare_group.level == coarsest || coarse_done == coarse_height ||
      coarse_done > HEIGHT_W'(prepare_group.row >> 1) + HEIGHT_W'(prepare_group.row[0]);

  assign prepare_valid = queued > prepared && prepared < QUEUED_W'(PREPARED_AHEAD) &&
      prepare_ready && !flush && coarse_complete;
  // prepared never exceeds PREPARED_AHEAD, so the low bits index the queue
  assign prepare_buffer = queue[QUEUE_INDEX_W'(prepared)].buffer;
  assign prepare_group = queue[QUEUE_INDEX_W'(prepared)].group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current       <= '0;
      iteration     <= '0;
      pass_slot     <= '0;
    end else if (flush || frame_start) begin
      current_valid <= 1'b0;
    end else if (selected_valid) begin
      if (promote) begin
        current <= next_entry;
      end
      if (pass_end) begin
        pass_slot     <= '0;
        iteration     <= selected_iteration + 1'b1;
        current_valid <= !last_iteration;
      end else begin
        pass_slot     <= selected_pass + 1'b1;
        iteration     <= selected_iteration;
        current_valid <= 1'b1;
      end
    end
  end

  // issue, held for the cycles of the slot with the rows of each cycle
  logic [  TABLE_ROWS-1:0][     SLOT_W-1:0] slot_i_table;
  logic [  TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] slot_grad_table;
  logic [SLOT_COUNT_W-1:0]                  issue_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid     <= 1'b0;
      issue_first     <= 1'b0;
      issue           <= '0;
      issue_cycle     <= '0;
      slot_i_table    <= '0;
      slot_grad_table <= '0;
    end else if (do_issue) begin
      issue_valid <= 1'b1;
      issue_first <= 1'b1;
      issue_cycle <= '0;
      slot_i_table <= selected.i_slot;
      slot_grad_table <= selected.grad_slot;
      issue.ctx <= issue_context;
      issue.iteration <= selected_iteration;
      issue.last_iteration <= last_iteration;
      issue.level <= selected.group.level;
      issue.x <= selected.group.x + X_W'(selected_pass);
      issue.y <= selected.group.row;
      issue.flow <= (selected_iteration == ITER_W'(1)) ? guess_flow : context_flow[issue_context];
      issue.reference_ok <= selected.group.frame.reference_ok;
      for (int unsigned row = 0; row < WIN_READ_ROWS; row++) begin
        issue.i_slot[row]    <= selected.i_slot[row];
        issue.grad_slot[row] <= SLOT_W'(selected.grad_slot[row]);
      end
    end else if (issue_valid && issue_cycle + 1'b1 < slot_length) begin
      issue_first <= 1'b0;
      issue_cycle <= issue_cycle + 1'b1;
      for (int unsigned row = 0; row < WIN_READ_ROWS; row++) begin
        int unsigned entry;
        entry = (int'(issue_cycle) + 1) * WARP_ROWS + row;
        if (entry < TABLE_ROWS) begin
          issue.i_slot[row]    <= slot_i_table[entry];
          issue.grad_slot[row] <= SLOT_W'(slot_grad_table[entry]);
        end
      end
    end else begin
      issue_valid <= 1'b0;
      issue_first <= 1'b0;
    end
  end

  assign fill_allowed = !issue_valid;

  // pixel contexts
  logic update_final;

  assign update_final = final_iteration[update.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending         <= '0;
      final_iteration <= '0;
    end else begin
      if (update_valid) begin
        pending[update.ctx] <= 1'b0;
      end
      if (do_issue) begin
        pending[issue_context] <= 1'b1;
        final_iteration[issue_context] <= last_iteration;
      end
    end
  end

  // pixel of each context, written at its first issue and read at its updates
  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [Y_W-1:0]     row;
    logic [X_W-1:0]     x;
  } owner_t;

  owner_t [CONTEXTS-1:0] context_owner;

  always_ff @(posedge clk) begin
    if (update_valid && !update_final) begin
      context_flow[update.ctx] <= update.flow;
    end
    if (do_issue && selected_iteration == ITER_W'(1)) begin
      context_owner[issue_context] <= '{
          level: selected.group.level,
          row: selected.group.row,
          x: selected.group.x + X_W'(selected_pass)
      };
    end
  end

  // finished pixels
  owner_t           owner;
  logic   [X_W-1:0] update_x;
  logic             update_row_last;

  assign owner           = context_owner[update.ctx];
  assign update_x        = owner.x;
  assign update_row_last = WIDTH_W'(update_x) == level_widths[owner.level] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid    <= 1'b0;
      result          <= '0;
      row_done        <= 1'b0;
      coarse_valid    <= 1'b0;
      coarse_level    <= '0;
      coarse_row_mod  <= '0;
      coarse_x        <= '0;
      coarse_row_last <= 1'b0;
      coarse_flow     <= '0;
    end else begin
      result_valid <= 1'b0;
      row_done     <= 1'b0;
      coarse_valid <= 1'b0;
      if (update_valid && update_final && !flush) begin
        if (owner.level == '0) begin
          result_valid     <= 1'b1;
          result.flow      <= update.flow;
          result.valid     <= update.valid;
          result.conf      <= update.conf;
          result.line_end  <= update_row_last;
          result.frame_end <= update_row_last && owner.row == Y_W'(height - 1'b1);
          row_done         <= update_row_last;
        end else begin
          coarse_valid    <= 1'b1;
          coarse_level    <= owner.level;
          coarse_row_mod  <= owner.row[1:0];
          coarse_x        <= update_x;
          coarse_row_last <= update_row_last;
          coarse_flow     <= update.flow;
        end
      end
    end
  end

  // coarsest-level results for the prior map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_result_valid <= 1'b0;
      prior_result       <= '0;
    end else begin
      prior_result_valid <= 1'b0;
      if (update_valid && update_final && !flush && prior_enable && owner.level == prior_level) begin
        prior_result_valid     <= 1'b1;
        prior_result.flow      <= update.flow;
        prior_result.valid     <= update.valid;
        prior_result.conf      <= update.conf;
        prior_result.line_end  <= update_row_last;
        prior_result.frame_end <= update_row_last && owner.row == Y_W'(prior_height - 1'b1);
      end
    end
  end

  assign busy = current_valid || next_valid || pending != '0;

`ifndef SYNTHESIS
  a_update_expected :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> pending[update.ctx]);

  a_loop_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_issue && selected_iteration != ITER_W'(1) |-> !pending[issue_context]);

  a_context_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_issue && selected_iteration == ITER_W'(1) |-> !pending[issue_context]);

  a_accept_into_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_accept |-> 32'(queued) < ANNOUNCED || flush);

  for (genvar index = 0; index + 1 < ANNOUNCED; index++) begin : g_queue_buffer
    a_queue_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queued) > index + 1 |-> queue[index+1].buffer == queue[index].buffer + 1'b1);
  end

  for (genvar index = 0; index + 1 < ANNOUNCED; index++) begin : g_queue_ring
    a_queue_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queued) > index + 1 |->
        queue[index+1].base == queue[index].base + CTX_W'(queue[index].group.count));
  end

  a_accept_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid |-> accept_base == queue[queued-1'b1].base +
      CTX_W'(queue[queued-1'b1].group.count) || flush);

  a_next_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid && current_valid |->
      next_entry.base == current.base + CTX_W'(current.group.count));

  a_next_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid && current_valid |-> next_entry.buffer == current.buffer + 1'b1);

  a_promote_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) promote |-> next_prepared);

  a_prepared_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      prepared <= queued && 32'(prepared) <= PREPARED_AHEAD);

  a_prepare_once :
  assert property (@(posedge clk) disable iff (!rst_n) prepare_valid |=> next_prepared || flush);

  a_issue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_first |-> !do_issue || slot_length == SLOT_COUNT_W'(1));

  a_iteration_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_issue |-> selected_iteration != '0 && selected_iteration <= iterations);

  a_update_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |=> !update_valid || slot_length == SLOT_COUNT_W'(1));

  a_prior_result_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) prior_result_valid |-> prior_enable);

  a_prior_result_with_level0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_result_valid && prior_level == '0 |-> result_valid && result.flow == prior_result.flow);

  a_idle_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !busy);
`endif

  // group slots, queue wait and context wait
`ifndef SYNTHESIS
  localparam int unsigned CHECK_W = 12;
  // A group may also wait for the last update of its coarse rows, which
  // returns at most 40 cycles after their last slot.
  localparam int unsigned CHECK_GAP_CYCLES = 48 + 40;

  logic [CHECK_W-1:0] check_offset;
  logic [CHECK_W-1:0] check_this_offset;
  logic [CHECK_W-1:0] check_gap;
  logic [CHECK_W-1:0] check_last_offset;
  logic               check_waiting;
  logic [CHECK_W-1:0] check_group_age;
  logic               check_context_wait;

  assign check_context_wait = current_valid && tensor_wait && pending[wait_context];
  assign check_this_offset = promote ? '0 : check_offset + 1'b1;
  assign check_waiting = next_valid && !current_valid && !promote && !flush &&
      context_ready[next_context] && (!next_row_start || buffer_free);

  assign check_last_offset = CHECK_W'(iterations - 1'b1) * CHECK_W'(pass_slots) +
      CHECK_W'(selected.group.count) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_offset    <= '0;
      check_gap       <= '0;
      check_group_age <= '0;
    end else begin
      if (selected_valid) begin
        check_offset <= check_this_offset;
      end
      check_gap <= check_waiting ? check_gap + 1'b1 : '0;
      if (promote) begin
        check_group_age <= '0;
      end else if (check_group_age != '1) begin
        check_group_age <= check_group_age + 1'b1;
      end
    end
  end

  a_group_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_issue && last_iteration && pass_end |-> check_this_offset == check_last_offset);

  a_group_gap :
  assert property (@(posedge clk) disable iff (!rst_n) check_gap <= CHECK_W'(CHECK_GAP_CYCLES));

  a_context_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_context_wait |-> check_group_age < CHECK_W'(loop_slots) * CHECK_W'(slot_length));
`endif

endmodule
