module dof_sched_ready
  import dof_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         frame_start,
    input  logic                                         hold,
    input  logic          [  LEVELS_W-1:0]               levels,
    input  logic          [           2:0]               half,
    input  logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights,
    input  dof_ring_ptr_t                                i_base,
    input  dof_ring_ptr_t                                j_base,
    input  dof_ring_ptr_t                                i_write_ptr,
    input  dof_ring_ptr_t                                j_resident_ptr,
    input  logic          [MAX_LEVELS-1:0]               row_done,
    input  logic                                         flow_credit,
    input  logic                                         credit_restore,
    input  logic                                         early_allowed,
    input  logic                                         prior_enable,
    input  logic                                         prior_use,
    input  logic          [  HEIGHT_W-1:0]               prior_rows,
    input  logic                                         prior_credit,
    input  logic                                         prior_row_sent,
    output logic                                         row_valid,
    input  logic                                         row_ready,
    output logic          [   LEVEL_W-1:0]               row_level,
    output logic          [       Y_W-1:0]               row_index,
    output logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0] done_rows,
    output logic                                         frame_done
);

  localparam int unsigned KEY_W = Y_W + MAX_LEVELS;
  localparam int unsigned CREDIT_W = $clog2(FLOW_GRANT_ROWS + 1);
  localparam int unsigned HOLDOFF = 4;
  localparam int unsigned HOLDOFF_W = $clog2(HOLDOFF + 1);
  localparam int unsigned NEED_W = HEIGHT_W + 1;

  typedef logic [HEIGHT_W-1:0] rows_t;
  typedef logic [NEED_W-1:0] need_t;

  rows_t [MAX_LEVELS-1:0] next_row;
  logic  [  CREDIT_W-1:0] credit;
  logic  [ HOLDOFF_W-1:0] holdoff;
  logic                   grant;

  // prior rows and prior row buffers of the coarsest level
  localparam int unsigned PRIOR_CREDIT_W = $clog2(PRIOR_ROW_BUFFERS + 1);

  logic [       LEVEL_W-1:0] coarsest;
  logic [PRIOR_CREDIT_W-1:0] prior_credits;
  logic [      HEIGHT_W-1:0] prior_sent;
  logic                      prior_take;

  assign coarsest = LEVEL_W'(levels - 1'b1);

  // rows of a ring present past a frame base, saturated at zero
  function automatic need_t ring_rows(logic [RING_W-1:0] pointer, logic [RING_W-1:0] base);
    logic [RING_W-1:0] difference;
    difference = pointer - base;
    if (difference[RING_W-1]) begin
      return '0;
    end else if (difference >= RING_W'(1 << HEIGHT_W)) begin
      return need_t'(1 << HEIGHT_W);
    end
    return need_t'(difference);
  endfunction

  function automatic need_t min_need(need_t value, rows_t limit);
    return (value < need_t'(limit)) ? value : need_t'(limit);
  endfunction

  // thresholds of each level's next row
  need_t [MAX_LEVELS-1:0] i_sum;
  need_t [MAX_LEVELS-1:0] j_sum;
  need_t [MAX_LEVELS-1:0] coarse_sum;
  need_t [MAX_LEVELS-1:0] free_sum;
  need_t [MAX_LEVELS-1:0] i_have;
  need_t [MAX_LEVELS-1:0] j_have;
  logic [MAX_LEVELS-1:0] pending;
  logic [MAX_LEVELS-1:0][MAX_LEVELS-1:0] key_not_above;
  logic [MAX_LEVELS-1:0] prior_missing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_sum         <= '0;
      j_sum         <= '0;
      coarse_sum    <= '0;
      free_sum      <= '0;
      i_have        <= '0;
      j_have        <= '0;
      pending       <= '0;
      key_not_above <= '0;
      prior_missing <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        i_sum[level] <= need_t'(next_row[level]) + need_t'(half) + need_t'(2);
        j_sum[level] <= need_t'(next_row[level]) + need_t'(half) + need_t'(v_rows(level) + 2);
        coarse_sum[level] <= need_t'(next_row[level][HEIGHT_W-1:1]) + need_t'(next_row[level][0]) +
            need_t'(1);
        free_sum[level] <= (next_row[level] < rows_t'(COARSE_ROWS)) ? '0 :
            need_t'({next_row[level], 1'b0}) - need_t'(2 * COARSE_ROWS - 2);
        i_have[level] <= ring_rows(i_write_ptr[level], i_base[level]);
        j_have[level] <= ring_rows(j_resident_ptr[level], j_base[level]);
        pending[level] <= (level < int'(levels)) && (next_row[level] < level_heights[level]);
        prior_missing[level] <= prior_use && LEVEL_W'(level) == coarsest &&
            prior_rows <= next_row[level];
        for (int unsigned other = 0; other < MAX_LEVELS; other++) begin
          key_not_above[level][other] <= (KEY_W'(next_row[level]) << level) <=
              (KEY_W'(next_row[other]) << other);
        end
      end
    end
  end

  // readiness of every level
  // When no row is ready and the issue queue runs short, a row whose coarse
  // rows are chosen but not yet complete is taken by the same rule, and its
  // guess build waits for them. dof_grad then prepares the row while the
  // coarse rows issue. With a longer queue the early row would only hold up
  // rows behind it at the head of the queue.
  // A level-0 row whose only missing condition is a free flow row buffer is
  // taken ahead of its buffer when no other row is ready.
  localparam int unsigned AHEAD_ROWS = FLOW_GRANT_ROWS - POST_ROW_BUFFERS;

  logic [MAX_LEVELS-1:0] ready;
  logic [MAX_LEVELS-1:0] early;
  logic                  ahead;
  logic                  ahead_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= '0;
      early <= '0;
      ahead <= 1'b0;
      ahead_early <= 1'b0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        logic i_ok;
        logic j_ok;
        logic coarse_ok;
        logic chosen_ok;
        logic free_ok;
        logic prior_ok;
        i_ok = i_have[level] >= min_need(i_sum[level], level_heights[level]);
        j_ok = j_have[level] >= min_need(j_sum[level], level_heights[level]);
        coarse_ok = 1'b1;
        chosen_ok = 1'b1;
        free_ok = 1'b1;
        prior_ok = !prior_missing[level] &&
            !(prior_enable && LEVEL_W'(level) == coarsest && prior_credits == '0);
        if (level + 1 < MAX_LEVELS) begin
          if (level + 1 < int'(levels)) begin
            coarse_ok = need_t'(done_rows[level+1]) >=
                min_need(coarse_sum[level], level_heights[level+1]);
            chosen_ok = need_t'(next_row[level+1]) >=
                min_need(coarse_sum[level], level_heights[level+1]);
          end
        end
        if (level == 0) begin
          free_ok = credit > CREDIT_W'(AHEAD_ROWS);
          ahead <= pending[0] && i_ok && j_ok && coarse_ok && prior_ok && credit != '0;
          ahead_early <= pending[0] && i_ok && j_ok && chosen_ok && prior_ok && credit != '0;
        end else begin
          free_ok = need_t'(done_rows[level-1]) >=
              min_need(free_sum[level], level_heights[level-1]);
        end
        ready[level] <= pending[level] && i_ok && j_ok && coarse_ok && free_ok && prior_ok;
        early[level] <= pending[level] && i_ok && j_ok && chosen_ok && free_ok && prior_ok;
      end
    end
  end

  // oldest dependent level-0 row first, coarse level on a tie
  // Every pair of keys is compared as the keys are taken, so the pick is a
  // single level of gates on registers rather than a chain of compares.
  logic [   LEVEL_W-1:0] pick;
  logic                  pick_valid;
  logic [MAX_LEVELS-1:0] wins;
  logic [MAX_LEVELS-1:0] candidates;

  assign candidates = (ready != '0) ? ready : early_allowed ? early : '0;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      wins[level] = candidates[level];
      for (int unsigned other = 0; other < MAX_LEVELS; other++) begin
        if (other < level && candidates[other] && !key_not_above[level][other]) begin
          wins[level] = 1'b0;
        end
        if (other > level && candidates[other] && key_not_above[other][level]) begin
          wins[level] = 1'b0;
        end
      end
    end
    if (candidates == '0) begin
      wins[0] = early_allowed ? ahead_early : ahead;
    end
    pick = '0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (wins[level]) begin
        pick = LEVEL_W'(level);
      end
    end
    pick_valid = |wins;
  end

  assign grant = pick_valid && !row_valid && holdoff == '0 && !hold && !frame_start;

  // granted row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_level <= '0;
      row_index <= '0;
    end else if (frame_start || hold) begin
      row_valid <= 1'b0;
    end else if (grant) begin
      row_valid <= 1'b1;
      row_level <= pick;
      row_index <= Y_W'(next_row[pick]);
    end else if (row_ready) begin
      row_valid <= 1'b0;
    end
  end

  // the readiness pipeline still shows the granted row for a few cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff <= '0;
    end else if (grant || frame_start) begin
      holdoff <= HOLDOFF_W'(HOLDOFF);
    end else if (holdoff != '0) begin
      holdoff <= holdoff - 1'b1;
    end
  end

  // row pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row  <= '0;
      done_rows <= '0;
    end else if (frame_start) begin
      next_row  <= '0;
      done_rows <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        if (grant && pick == LEVEL_W'(level)) begin
          next_row[level] <= next_row[level] + 1'b1;
        end
        if (row_done[level]) begin
          done_rows[level] <= done_rows[level] + 1'b1;
        end
      end
    end
  end

  // flow row buffer credits
  // A level-0 row is chosen ahead of the buffer that its first group takes at
  // its start, so that its tensors are solved while the rows before it issue.
  // An aborted frame gets back the credits of its unfinished level-0 rows,
  // because post drops their partial rows without a credit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(FLOW_GRANT_ROWS);
    end else begin
      logic [CREDIT_W-1:0] returned;
      returned = credit_restore ? CREDIT_W'(next_row[0] - done_rows[0]) : '0;
      credit <= credit + returned + CREDIT_W'(flow_credit) - CREDIT_W'(grant && pick == '0);
    end
  end

  assign prior_take = grant && pick == coarsest && prior_enable;

  // prior row buffer credits
  // A coarsest row of a frame with prior_enable set takes one as it is
  // chosen. An aborted frame gets back the credits of the rows whose results
  // did not all reach post, because post drops a partial prior row without one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_credits <= PRIOR_CREDIT_W'(PRIOR_ROW_BUFFERS);
    end else begin
      logic [PRIOR_CREDIT_W-1:0] returned;
      returned = (credit_restore && prior_enable) ?
          PRIOR_CREDIT_W'(next_row[coarsest] - prior_sent) : '0;
      prior_credits <= prior_credits + returned + PRIOR_CREDIT_W'(prior_credit)
          - PRIOR_CREDIT_W'(prior_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_sent <= '0;
    end else if (frame_start) begin
      prior_sent <= '0;
    end else if (prior_row_sent) begin
      prior_sent <= prior_sent + 1'b1;
    end
  end

  // frame completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done <= 1'b0;
    end else if (frame_start) begin
      frame_done <= 1'b0;
    end else begin
      logic complete;
      complete = 1'b1;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        if (level < int'(levels) && done_rows[level] != level_heights[level]) begin
          complete = 1'b0;
        end
      end
      frame_done <= complete;
    end
  end

`ifndef SYNTHESIS
  logic [MAX_LEVELS-1:0][KEY_W-1:0] check_key;
  logic [LEVEL_W-1:0] check_pick;

  always_ff @(posedge clk) begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      check_key[level] <= KEY_W'(next_row[level]) << level;
    end
  end

  always_comb begin
    logic [KEY_W-1:0] best;
    logic found;
    check_pick = '0;
    found = 1'b0;
    best = '0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (candidates[level] && (!found || check_key[level] <= best)) begin
        check_pick = LEVEL_W'(level);
        found = 1'b1;
        best = check_key[level];
      end
    end
  end

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick == check_pick);

  a_pick_single :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $onehot(wins));

  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_ready && !hold && !frame_start |=> row_valid && $stable(
      {row_level, row_index}
  ));

  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(FLOW_GRANT_ROWS));

  a_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_credit |-> credit < CREDIT_W'(FLOW_GRANT_ROWS) || (grant && pick == '0));

  a_prior_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_credits <= PRIOR_CREDIT_W'(PRIOR_ROW_BUFFERS));

  a_prior_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_credit |-> prior_credits < PRIOR_CREDIT_W'(PRIOR_ROW_BUFFERS) || prior_take);

  a_prior_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) prior_take |-> prior_credits != '0);

  // The row counters belong to the frame last started, and the next frame's
  // configuration is taken before its start, so the coarsest level of the
  // counted frame is kept from its start.
  logic [LEVEL_W-1:0] check_sent_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_sent_level <= '0;
    end else if (frame_start) begin
      check_sent_level <= coarsest;
    end
  end

  a_prior_sent_behind_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_start |-> prior_sent <= next_row[check_sent_level]);

  a_prior_row_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && pick == coarsest && prior_use |-> prior_rows > next_row[coarsest]);

  a_prior_sent_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) prior_row_sent |-> prior_enable);

  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> LEVELS_W'(row_level) < levels);

  a_done_behind_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_done != '0 |-> (row_done & ~((MAX_LEVELS)'((1 << levels) - 1))) == '0);

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_checks
    a_done_not_past_issue :
    assert property (@(posedge clk) disable iff (!rst_n) done_rows[level] <= next_row[level]);

    a_done_not_past_height :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_done[level] |-> done_rows[level] < level_heights[level]);
  end
`endif

  // grant wait
`ifndef SYNTHESIS
  localparam int unsigned CHECK_GRANT_WAIT = 3;

  logic [MAX_LEVELS-1:0] check_open;
  logic [           3:0] check_wait;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      need_t row;
      logic  rules;
      row = need_t'(next_row[level]);
      rules = ring_rows(i_write_ptr[level], i_base[level]) >=
          min_need(row + need_t'(half) + need_t'(2), level_heights[level]) &&
          ring_rows(j_resident_ptr[level], j_base[level]) >=
          min_need(row + need_t'(half) + need_t'(v_rows(level) + 2), level_heights[level]);
      if (level + 1 < MAX_LEVELS) begin
        if (level + 1 < int'(levels)) begin
          rules = rules && (early_allowed ? need_t'(next_row[level+1]) : need_t'(done_rows[level+1]))
              >= min_need((row + 1'b1) / 2 + 1'b1, level_heights[level+1]);
        end
      end
      if (LEVEL_W'(level) == coarsest) begin
        rules = rules && !(prior_use && prior_rows <= next_row[level]) &&
            !(prior_enable && prior_credits == '0);
      end
      if (level == 0) begin
        rules = rules && credit != '0;
      end else begin
        rules = rules && need_t'(done_rows[level-1]) >= min_need(
          (row < need_t'(COARSE_ROWS)) ? '0 : 2 * row - need_t'(2 * COARSE_ROWS - 2),
          level_heights[level-1]
        );
      end
      check_open[level] = level < int'(levels) && next_row[level] < level_heights[level] && rules;
    end
  end

  // The cycle after a grant or a frame start is not counted, because the
  // hold-off then still covers the readiness of the previous rows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_wait <= '0;
    end else if (check_open != '0 && !row_valid && !grant && !hold && !frame_start &&
                 holdoff != HOLDOFF_W'(HOLDOFF)) begin
      check_wait <= check_wait + 1'b1;
    end else begin
      check_wait <= '0;
    end
  end

  a_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> check_open[pick]);

  a_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n) check_wait <= 4'(CHECK_GRANT_WAIT));

  // rows of a level granted against the rows done on the level below
  for (genvar level = 1; level < MAX_LEVELS; level++) begin : g_ahead
    need_t check_limit;

    assign check_limit = ((need_t'(done_rows[level-1]) + need_t'(2 * COARSE_ROWS - 2)) >> 1) + 1'b1;

    a_coarse_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        !hold && !frame_start && level < int'(levels)
        && done_rows[level-1] != level_heights[level-1] |->
        need_t'(next_row[level]) <= need_t'(COARSE_ROWS) || need_t'(next_row[level]) <= check_limit)
    else $error("level %0d granted ahead of %0d rows done below", level, done_rows[level-1]);
  end
`endif

endmodule
