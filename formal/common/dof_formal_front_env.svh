  localparam int unsigned COUNT_W = 8;

  typedef logic [ROWS_W-1:0] rows_t;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // frame configuration, held while a frame runs
  logic          [  LEVELS_W-1:0]             held_levels;
  logic          [           2:0]             held_half;
  logic          [   WIDTH_W-1:0]             held_width;
  logic          [  HEIGHT_W-1:0]             held_height;
  dof_ring_ptr_t                              held_base;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] held_base_slot;
  dof_frame_t                                 held_frame;

  always_ff @(posedge clk) begin
    held_levels    <= levels;
    held_half      <= half;
    held_width     <= width;
    held_height    <= height;
    held_base      <= i_base;
    held_base_slot <= i_base_slot;
    held_frame     <= frame;
  end

  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_widths[level]  = WIDTH_W'(level_size(32'(width), level));
      level_heights[level] = HEIGHT_W'(level_size(32'(height), level));
    end
  end

  // The prior terms are closed unless the including harness takes them as
  // inputs, in builds with DOF_FORMAL_PRIOR.
`ifndef DOF_FORMAL_PRIOR
  logic prior_enable;
  logic prior_use;
  logic prior_arrive;
  logic prior_credit;
  logic prior_row_sent;

  assign prior_enable   = 1'b0;
  assign prior_use      = 1'b0;
  assign prior_arrive   = 1'b0;
  assign prior_credit   = 1'b0;
  assign prior_row_sent = 1'b0;
`endif

  logic               held_prior_enable;
  logic               held_prior_use;
  logic [LEVEL_W-1:0] coarsest;

  logic               frame_prior;
  logic [LEVEL_W-1:0] frame_coarsest;

  assign coarsest = LEVEL_W'(levels - 1'b1);

  always_ff @(posedge clk) begin
    if (!started || frame_start) begin
      frame_prior    <= prior_enable;
      frame_coarsest <= coarsest;
    end
  end

  always_ff @(posedge clk) begin
    held_prior_enable <= prior_enable;
    held_prior_use    <= prior_use;
  end

  // A frame runs from its frame start to the first cycle of hold, which ends
  // or aborts it. The configuration changes only while no frame runs and
  // before the next frame's rows arrive, and settles before the frame start.
  logic       running;
  logic [1:0] hold_cycles;
  logic [1:0] config_age;
  logic       config_held;
  logic       restored;

  assign config_held = levels == held_levels && half == held_half && width == held_width
      && height == held_height && i_base == held_base && i_base_slot == held_base_slot
      && frame == held_frame && prior_enable == held_prior_enable && prior_use == held_prior_use;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= FRAMES == 0;
      hold_cycles <= '0;
      config_age  <= '0;
      restored    <= 1'b0;
    end else begin
      if (frame_start) begin
        running <= 1'b1;
      end else if (hold) begin
        running <= 1'b0;
      end
      hold_cycles <= !hold ? '0 : (hold_cycles == 2'd3) ? hold_cycles : hold_cycles + 1'b1;
      config_age  <= !config_held ? '0 : (config_age == 2'd3) ? config_age : config_age + 1'b1;
      if (frame_start) begin
        restored <= 1'b0;
      end else if (credit_restore) begin
        restored <= 1'b1;
      end
    end
  end

  // I and J rows present past the base, advancing up to the level height
  rows_t         [MAX_LEVELS-1:0] i_have;
  rows_t         [MAX_LEVELS-1:0] j_have;
  dof_ring_ptr_t                  i_write_ptr;
  dof_ring_ptr_t                  j_resident_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n || running && hold) begin
      i_have <= '0;
      j_have <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        i_have[level] <= i_have[level] + rows_t'(i_arrive[level]);
        j_have[level] <= j_have[level] + rows_t'(j_arrive[level]);
      end
    end
  end

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      i_write_ptr[level]    = i_base[level] + RING_W'(i_have[level]);
      j_resident_ptr[level] = i_base[level] + RING_W'(j_have[level]);
    end
  end

  // prior rows present since the frame start, sent to post and held there
  rows_t prior_have;
  rows_t prior_sent;
  rows_t prior_held;

  always_ff @(posedge clk) begin
    if (!rst_n || running && hold || frame_start) begin
      prior_have <= '0;
    end else begin
      prior_have <= prior_have + rows_t'(prior_arrive);
    end
    if (!rst_n || frame_start) begin
      prior_sent <= '0;
    end else begin
      prior_sent <= prior_sent + rows_t'(prior_row_sent);
    end
    if (!rst_n) begin
      prior_held <= '0;
    end else begin
      prior_held <= prior_held + rows_t'(prior_row_sent) - rows_t'(prior_credit);
    end
  end

  // coarsest rows chosen and not yet freed by post
  rows_t prior_open;
  int unsigned prior_taken;

  assign prior_open = (frame_prior && !restored) ?
      rows_t'(u_ready.next_row[frame_coarsest]) - prior_sent : '0;
  assign prior_taken = 32'(prior_open) + 32'(prior_held);

  // ready and group units of the scheduler
  logic                                         row_valid;
  logic                                         row_ready;
  logic       [   LEVEL_W-1:0]                  row_level;
  logic       [       Y_W-1:0]                  row_index;
  logic       [MAX_LEVELS-1:0][   HEIGHT_W-1:0] done_rows;
  logic                                         frame_done;
  logic                                         group_valid;
  dof_group_t                                   group;
  logic       [TABLE_ROWS-1:0][     SLOT_W-1:0] group_i_slot;
  logic       [TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] group_grad_slot;

  // The issue queue is outside these proofs, so early rows may be allowed in
  // any cycle. The input is left undriven and becomes free.
  logic early_allowed;

  dof_sched_ready u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (frame_start),
      .hold          (hold),
      .early_allowed (early_allowed),
      .levels        (levels),
      .half          (half),
      .level_heights (level_heights),
      .i_base        (i_base),
      .j_base        (i_base),
      .i_write_ptr   (i_write_ptr),
      .j_resident_ptr(j_resident_ptr),
      .row_done      (row_done),
      .flow_credit   (flow_credit),
      .credit_restore(credit_restore),
      .prior_enable  (prior_enable),
      .prior_use     (prior_use),
      .prior_rows    (HEIGHT_W'(prior_have)),
      .prior_credit  (prior_credit),
      .prior_row_sent(prior_row_sent),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row_level     (row_level),
      .row_index     (row_index),
      .done_rows     (done_rows),
      .frame_done    (frame_done)
  );

  dof_sched_group u_group (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      // the scheduler flushes only on an abort, but outside an abort hold
      // finds the group unit idle
      .flush          (hold),
      .half           (half),
      .level_widths   (level_widths),
      .level_heights  (level_heights),
      .i_base         (i_base),
      .i_base_slot    (i_base_slot),
      .frame          (frame),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_level      (row_level),
      .row_index      (row_index),
      .group_valid    (group_valid),
      .group_ready    (group_ready),
      .group          (group),
      .group_i_slot   (group_i_slot),
      .group_grad_slot(group_grad_slot)
  );

  // rows taken by the group unit, rows whose last group was accepted, and
  // flow row buffers freed by post
  logic                   take;
  logic                   group_accept;
  logic                   row_end;
  rows_t [MAX_LEVELS-1:0] taken_rows;
  rows_t [MAX_LEVELS-1:0] ended_rows;
  rows_t                  post_rows;
  logic  [   LEVEL_W-1:0] active_level;
  logic  [       Y_W-1:0] active_row;
  logic                   active;
  logic  [   COUNT_W-1:0] active_groups;
  logic  [   COUNT_W-1:0] active_age;

  assign take         = row_valid && row_ready;
  assign group_accept = group_valid && group_ready;
  assign row_end      = group_accept && group.row_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_rows    <= '0;
      ended_rows    <= '0;
      active        <= 1'b0;
      active_level  <= '0;
      active_row    <= '0;
      active_groups <= '0;
      active_age    <= '0;
    end else if (frame_start) begin
      taken_rows <= '0;
      ended_rows <= '0;
      active     <= 1'b0;
    end else begin
      if (hold) begin
        active <= 1'b0;
      end else if (take) begin
        taken_rows[row_level] <= taken_rows[row_level] + 1'b1;
        active                <= 1'b1;
        active_level          <= row_level;
        active_row            <= row_index;
        active_groups         <= '0;
        active_age            <= '0;
      end else if (active) begin
        if (active_age != '1) begin
          active_age <= active_age + 1'b1;
        end
        if (group_accept) begin
          active_groups <= active_groups + 1'b1;
        end
        if (row_end) begin
          active <= 1'b0;
          ended_rows[active_level] <= ended_rows[active_level] + 1'b1;
        end
      end
    end
  end

  // done level-0 rows that post still holds, across frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_rows <= '0;
    end else begin
      post_rows <= post_rows + rows_t'(row_done[0] && !frame_start) - rows_t'(flow_credit);
    end
  end

  // A row is done only after its last group was accepted, and post frees a
  // row buffer only for a done level-0 row. A frame starts three cycles or
  // more into hold, and only once the credits of an aborted frame's open
  // level-0 rows have been restored.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (config_held || !running && !frame_start && i_have == '0 && j_have == '0);
    end
    if (FRAMES == 0) begin
      assume (!hold && !frame_start && !credit_restore);
    end
    if (frame_start) begin
      assume (!running && !hold && hold_cycles == 2'd3 && config_age >= 2'd2);
      assume (restored || u_ready.next_row[0] == done_rows[0]);
      assume (restored || prior_open == '0);
      assume (row_done == '0);
    end else if (!running) begin
      assume (hold);
    end
    assume (!credit_restore || hold && !restored && !frame_start);
    assume (!row_done[0] || !hold);
    assume (levels != '0 && 32'(levels) <= MAX_LEVELS);
    assume (half != '0 && 32'(half) <= HALF_MAX);
    assume (width >= WIDTH_W'(16) && 32'(width) <= MAX_WIDTH);
    assume (height >= HEIGHT_W'(8) && height <= HEIGHT_W'(16));
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      assume (!i_arrive[level] || i_have[level] < rows_t'(level_heights[level]));
      assume (!j_arrive[level] || j_have[level] < rows_t'(level_heights[level]));
      assume (!row_done[level] || rows_t'(done_rows[level]) < ended_rows[level]);
    end
    assume (!flow_credit || post_rows != '0);
    assume (!prior_use || prior_enable);
    assume (!prior_arrive || prior_use && !hold && prior_have < rows_t'(level_heights[coarsest]));
    assume (!prior_row_sent || prior_enable && !hold && !frame_start
            && prior_sent < ended_rows[coarsest]);
    assume (!prior_credit || prior_held != '0);
    // The map settings of a frame stay until its open prior rows are
    // accounted for, at its end or by the restore after an abort.
    if (started && (prior_enable != frame_prior || coarsest != frame_coarsest)) begin
      assume (!credit_restore && prior_open == '0);
    end
  end

  // inputs of each level's next row, from the current counts
  function automatic rows_t smaller(rows_t value, logic [HEIGHT_W-1:0] limit);
    return (value < rows_t'(limit)) ? value : rows_t'(limit);
  endfunction

  logic  [MAX_LEVELS-1:0] open;
  logic  [MAX_LEVELS-1:0] early_open;
  logic  [MAX_LEVELS-1:0] rules_met;
  rows_t [MAX_LEVELS-1:0] next_row;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      rows_t row;
      logic  i_ok;
      logic  j_ok;
      logic  coarse_ok;
      logic  chosen_ok;
      logic  free_ok;
      logic  prior_ok;
      row = rows_t'(u_ready.next_row[level]);
      next_row[level] = row;
      i_ok = i_have[level] >= smaller(row + rows_t'(half) + 2'd2, level_heights[level]);
      j_ok = j_have[level] >=
          smaller(row + rows_t'(half) + rows_t'(v_rows(level) + 2), level_heights[level]);
      coarse_ok = 1'b1;
      chosen_ok = 1'b1;
      if (level + 1 < MAX_LEVELS) begin
        if (level + 1 < int'(levels)) begin
          coarse_ok = rows_t'(done_rows[level+1]) >=
              smaller((row + 1'b1) / 2 + 1'b1, level_heights[level+1]);
          chosen_ok = rows_t'(u_ready.next_row[level+1]) >=
              smaller((row + 1'b1) / 2 + 1'b1, level_heights[level+1]);
        end
      end
      if (level == 0) begin
        free_ok = u_ready.credit != '0;
      end else begin
        free_ok = rows_t'(done_rows[level-1]) >= smaller(
          (row < rows_t'(COARSE_ROWS)) ? '0 : 2 * row - rows_t'(2 * COARSE_ROWS - 2),
          level_heights[level-1]
        );
      end
      prior_ok = LEVEL_W'(level) != coarsest
          || !(prior_use && prior_have <= row) && !(prior_enable && prior_taken >= PRIOR_ROW_BUFFERS);
      rules_met[level] = i_ok && j_ok && (coarse_ok || early_allowed && chosen_ok) && free_ok
          && prior_ok;
      open[level] = level < int'(levels) && row < rows_t'(level_heights[level]) && rules_met[level];
      early_open[level] = level < int'(levels) && row < rows_t'(level_heights[level]) && i_ok
          && j_ok && chosen_ok && free_ok && prior_ok;
    end
  end

  // grant and first group waits while some level's next row has its inputs
  logic               grant;
  logic [COUNT_W-1:0] grant_wait;
  logic [COUNT_W-1:0] front_wait;
  logic               front_busy;

  assign grant = u_ready.grant;
  assign front_busy = open != '0 || row_valid || active && u_group.settle != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_wait <= '0;
      front_wait <= '0;
    end else begin
      grant_wait <= (open != '0 && !row_valid && !grant && !hold && !frame_start) ?
          grant_wait + 1'b1 : '0;
      front_wait <= (front_busy && !group_valid && !hold && !frame_start) ? front_wait + 1'b1 : '0;
    end
  end

  // lemmas
  p_grant_rules :
  assert property (@(posedge clk) disable iff (!rst_n) !grant || open[u_ready.pick]);
  p_prior_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant || u_ready.pick != coarsest || !prior_use || prior_have > next_row[coarsest]);
  p_prior_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant || u_ready.pick != coarsest || !prior_enable || prior_taken < PRIOR_ROW_BUFFERS);
  p_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n) grant_wait <= COUNT_W'(GRANT_WAIT));
  p_front_wait :
  assert property (@(posedge clk) disable iff (!rst_n) front_wait <= COUNT_W'(FRONT_WAIT));

  logic [  COUNT_W-1:0] row_groups;
  logic [  WIDTH_W-1:0] row_width;
  logic [  WIDTH_W-1:0] group_end;
  logic [GROUP_IDX_W:0] group_count;

  always_comb begin
    row_width = level_widths[active_level];
    row_groups = COUNT_W'((row_width + WIDTH_W'(GROUP_PIX - 1)) >> GROUP_IDX_W);
    group_end = WIDTH_W'(group.x) + WIDTH_W'(GROUP_PIX);
    group_count = (group_end >= row_width) ? (GROUP_IDX_W + 1)'(row_width - WIDTH_W'(group.x))
                                            : (GROUP_IDX_W + 1)'(GROUP_PIX);
  end

  // rows of a level granted while d rows of the level below are done
  for (genvar level = 1; level < MAX_LEVELS; level++) begin : g_ahead
    rows_t limit;

    assign limit = (rows_t'(done_rows[level-1]) + rows_t'(2 * COARSE_ROWS - 2)) / 2 + 1'b1;

    p_coarse_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || 32'(levels) <= level || done_rows[level-1] == level_heights[level-1]
        || next_row[level] <= rows_t'(COARSE_ROWS) || next_row[level] <= limit);
  end

  p_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !take || rows_t'(row_index) == taken_rows[row_level] && LEVELS_W'(row_level) < levels);
  p_group_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      !group_valid || active && group.level == active_level && group.row == active_row
      && group.x == X_W'(active_groups * GROUP_PIX) && group.count == group_count
      && group.row_first == (active_groups == '0)
      && group.row_last == (active_groups + 1'b1 == row_groups));
  p_group_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active || hold || group_valid == (active_age >= COUNT_W'(4)));
  p_wait_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active || row_valid || front_wait <= grant_wait)
      && (active || !row_valid || front_wait <= COUNT_W'(GRANT_WAIT + 1))
      && (!active || front_wait + COUNT_W'(u_group.settle) <= COUNT_W'(FRONT_WAIT)));
  p_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_ready == !active);

  // invariants that carry the induction
  localparam int unsigned HOLDOFF = 4;

  // the sum registers of the ready unit show the reset rows from the second
  // cycle after reset
  logic [1:0] since_reset;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 2'd2) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign settled = since_reset == 2'd2;

  p_holdoff_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ready.holdoff <= HOLDOFF && since_reset <= 2'd2 && (FRAMES != 0 || running));
  p_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_t'(u_ready.credit) + (restored ? '0 : next_row[0] - rows_t'(done_rows[0])) + post_rows
      == rows_t'(FLOW_GRANT_ROWS) && rows_t'(done_rows[0]) <= next_row[0]
      && u_ready.credit <= FLOW_GRANT_ROWS && post_rows <= rows_t'(FLOW_GRANT_ROWS)
      && (FRAMES != 0 || post_rows <= rows_t'(done_rows[0])) && (!restored || !running));
  p_prior_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_ready.prior_credits) + prior_taken == PRIOR_ROW_BUFFERS
      && rows_t'(u_ready.prior_sent) == prior_sent
      && (!frame_prior || restored || prior_sent <= ended_rows[frame_coarsest])
      && (!running || frame_prior == prior_enable && frame_coarsest == coarsest
      && prior_have <= rows_t'(level_heights[coarsest])));
  p_active_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active || u_group.settle == ((active_age >= COUNT_W'(4)) ? 3'd0 : 3'(4 - active_age)));
  p_active_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      active == u_group.row_active && (!active || u_group.level == active_level
      && u_group.row == active_row && u_group.x == X_W'(active_groups * GROUP_PIX)
      && u_group.width == row_width && u_group.height == level_heights[active_level]
      && active_groups < row_groups && LEVELS_W'(active_level) < levels && running));
  p_row_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !row_valid || running && LEVELS_W'(row_level) < levels
      && rows_t'(row_index) + 1'b1 == next_row[row_level]
      && rows_t'(row_index) == taken_rows[row_level]);

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    p_rows_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows_t'(done_rows[level]) <= ended_rows[level] && ended_rows[level] <= taken_rows[level]
        && taken_rows[level] <= next_row[level]
        && ended_rows[level] + (active && active_level == LEVEL_W'(level)) <= taken_rows[level]
        && i_have[level] <= rows_t'(level_heights[level])
        && j_have[level] <= rows_t'(level_heights[level])
        && (!running || next_row[level] == taken_rows[level]
        + (row_valid && row_level == LEVEL_W'(level))
        && taken_rows[level] == ended_rows[level] + (active && active_level == LEVEL_W'(level))
        && next_row[level] <= rows_t'(level_heights[level])
        && (32'(level) < 32'(levels) || next_row[level] == '0 && done_rows[level] == '0)));
    p_sums_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        !settled || !config_held || u_ready.holdoff > 3'd3 || u_ready.i_sum[level] == next_row[level] + rows_t'(half) + 2'd2
        && u_ready.j_sum[level] == next_row[level] + rows_t'(half) + rows_t'(v_rows(
        level
    ) + 2) && u_ready.coarse_sum[level] == (next_row[level] + 1'b1) / 2 + 1'b1 && u_ready.free_sum[
        level] == ((next_row[level] < rows_t'(COARSE_ROWS)) ? '0 :
                   2 * next_row[level] - rows_t'(2 * COARSE_ROWS - 2)) && u_ready.pending[level] ==
        (32'(level) < 32'(levels) && next_row[level] < rows_t'(level_heights[level])));
    p_have_behind :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || u_ready.i_have[level] <= i_have[level] && u_ready.j_have[level] <= j_have[level]);
    p_ready_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || u_ready.holdoff > 3'd2 || !u_ready.ready[level] || open[level]);
    p_early_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || u_ready.holdoff > 3'd2 || !u_ready.early[level] || early_open[level]);
  end
