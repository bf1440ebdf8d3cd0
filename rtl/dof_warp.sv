module dof_warp
  import dof_pkg::*;
#(
    parameter type issue_t = dof_issue_t,
    parameter type mismatch_t = dof_mismatch_t,
    parameter type window_req_t = dof_window_req_t,
    localparam int unsigned GRAD_PIX_W = 2 * GRAD_W
) (
    input logic clk,
    input logic rst_n,

    // only the width and the window are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [  HEIGHT_W-1:0]             frame_rows,
    input logic     [MAX_LEVELS-1:0][SLOT_W-1:0] j_base_slot,

    input logic   issue_valid,
    input logic   issue_first,
    // the iteration fields are read by the solver only
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                                       i_window_valid,
    output window_req_t                                                i_window_req,
    input  logic                                                       i_window_rsp_valid,
    input  logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] i_window_rsp,

    output logic                                                            grad_window_valid,
    output window_req_t                                                     grad_window_req,
    input  logic                                                            grad_window_rsp_valid,
    input  logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][GRAD_PIX_W-1:0] grad_window_rsp,

    output logic                                                       j_window_valid,
    output window_req_t                                                j_window_req,
    input  logic                                                       j_window_rsp_valid,
    input  logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] j_window_rsp,

    output logic      mismatch_valid,
    output mismatch_t mismatch
);

  // pipeline timeline, in cycles after the issue cycle
  localparam int unsigned J_REQUEST_CYCLE = 4;
  localparam int unsigned J_DATA_CYCLE = J_REQUEST_CYCLE + STORE_READ_LATENCY;
  localparam int unsigned VERTICAL_CYCLE = J_DATA_CYCLE + 2;
  localparam int unsigned TEMPORAL_CYCLE = J_DATA_CYCLE + 4;
  localparam int unsigned I_REQUEST_CYCLE = TEMPORAL_CYCLE - TEMPLATE_READ_LATENCY;
  localparam int unsigned PARTIAL_CYCLE = TEMPORAL_CYCLE + 1;
  localparam int unsigned PRODUCT_CYCLE = PARTIAL_CYCLE + 1;
  localparam int unsigned GRAD_REQUEST_CYCLE = PARTIAL_CYCLE - TEMPLATE_READ_LATENCY;
  localparam int unsigned TREE_CYCLE = PRODUCT_CYCLE + 1;
  localparam int unsigned TREE_TERMS = WARP_ROWS * WIN_LANES;
  localparam int unsigned TREE_LEVELS = $clog2(TREE_TERMS);
  localparam int unsigned ACCUMULATE_CYCLE = TREE_CYCLE + TREE_LEVELS;

  // from the last issue cycle of a slot to its mismatch
  localparam int unsigned WARP_LATENCY = ACCUMULATE_CYCLE + 1;

  localparam int unsigned ROW_W = Y_W + 2;
  localparam int unsigned VALUE_W = Y_W + 1;
  localparam int unsigned GROUP_W = VALUE_W - 3;
  localparam int unsigned MOD_SHIFT = 16;
  localparam int unsigned MULT_W = MOD_SHIFT + 1;
  localparam int unsigned REM_W = SLOT_W - 3;
  localparam int unsigned DELTA_W = $clog2(WARP_ROWS + 1);
  localparam int unsigned PHASE_W = $clog2(SLOT_MAX + 1);
  localparam int unsigned WINDOW_SELECTS = 4;

  typedef logic [WINDOW_SELECTS-1:0][PHASE_W-1:0] slot_table_t;

  // slot length per window select, fixed at elaboration
  /* verilator coverage_off */  // constant function, evaluated at elaboration
  function automatic slot_table_t slot_table();
    slot_table_t table_out;
    for (int unsigned select = 0; select < WINDOW_SELECTS; select++) begin
      table_out[select] = PHASE_W'(slot_cycles(2'(select)));
    end
    return table_out;
  endfunction
  /* verilator coverage_on */

  localparam slot_table_t SLOT_LENGTHS = slot_table();
  localparam int unsigned WINDOW_W = $clog2(WIN_MAX + 1);
  localparam int unsigned PRODUCT_W = 2 * GRAD_W;
  localparam int unsigned SPLIT = 7;
  localparam int unsigned LOW_PARTIAL_W = GRAD_W + SPLIT;
  localparam int unsigned HIGH_PARTIAL_W = GRAD_W + IT_W - SPLIT;
  localparam int unsigned TREE_W = PRODUCT_W + TREE_LEVELS;

  typedef logic signed [ROW_W-1:0] row_t;
  typedef logic [MAX_LEVELS-1:0][MULT_W-1:0] mult_table_t;
  typedef logic [MAX_LEVELS-1:0][REM_W:0] groups_table_t;

  // The ring slot (base + row) mod depth is formed as
  // 8 * ((value >> 3) mod (depth / 8)) + (value & 7), with a multiplicative
  // modulus in place of a divider.
  /* verilator coverage_off */  // constant functions, evaluated at elaboration
  function automatic int unsigned ring_groups(int unsigned level);
    return store_rows(STORE_J, level) / STORE_ROW_BANKS;
  endfunction

  function automatic mult_table_t mult_table();
    mult_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] =
          MULT_W'(((1 << MOD_SHIFT) + ring_groups(level) - 1) / ring_groups(level));
    end
    return table_value;
  endfunction

  function automatic groups_table_t groups_table();
    groups_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] = (REM_W + 1)'(ring_groups(level));
    end
    return table_value;
  endfunction

  function automatic bit modulus_exact();
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      longint unsigned multiplier;
      multiplier = ((1 << MOD_SHIFT) + 64'(ring_groups(level)) - 1) / 64'(ring_groups(level));
      if (store_rows(STORE_J, level) % STORE_ROW_BANKS != 0) return 1'b0;
      for (longint unsigned value = 0; value < (1 << GROUP_W); value++) begin
        longint unsigned fraction;
        fraction = (value * multiplier) % (1 << MOD_SHIFT);
        if ((fraction * 64'(ring_groups(
                level
            ))) >> MOD_SHIFT != value % 64'(ring_groups(
                level
            ))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
  /* verilator coverage_on */

  localparam mult_table_t MOD_MULT = mult_table();
  localparam groups_table_t RING_GROUPS = groups_table();

  if (!modulus_exact()) begin : g_modulus_check
    $error("J ring depth not reachable by the multiplicative modulus");
  end

  // level geometry of the frame in flight
  logic [MAX_LEVELS-1:0][WIDTH_W-1:0] width_of_level;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] height_of_level;
  logic [MAX_LEVELS-1:0][SLOT_W-1:0] base_slot;
  logic [MAX_LEVELS-1:0][VALUE_W-1:0] base_last;
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] half;
  logic [PHASE_W-1:0] slot_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_of_level <= '0;
      height_of_level <= '0;
      base_slot <= '0;
      base_last <= '0;
    end else begin
      width_of_level[0]  <= cfg.width;
      height_of_level[0] <= frame_rows;
      for (int level = 1; level < MAX_LEVELS; level++) begin
        width_of_level[level]  <= WIDTH_W'(level_size(32'(cfg.width), level));
        height_of_level[level] <= HEIGHT_W'(level_size(32'(frame_rows), level));
      end
      base_slot <= j_base_slot;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        base_last[level] <= VALUE_W'(base_slot[level]) + VALUE_W'(height_of_level[level]) - 1'b1;
      end
    end
  end

  assign window = WINDOW_W'(window_size(cfg.window_sel));
  assign half = (window - 1'b1) >> 1;
  assign slot_length = SLOT_LENGTHS[cfg.window_sel];

  // cycle of the slot
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W-1:0] issue_phase;
  logic issue_last;

  assign issue_phase = issue_first ? '0 : phase + 1'b1;
  assign issue_last  = issue_phase == slot_length - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (issue_valid) begin
      phase <= issue_phase;
    end
  end

  // data carried along the pipeline
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [CTX_W-1:0]       ctx;
    logic                   reference_ok;
    logic [LEVEL_W-1:0]     level;
    logic [FLOW_FRAC-1:0]   fx;
    logic [FLOW_FRAC-1:0]   fy;
    logic signed [SX_W-1:0] j_x;
    logic [WARP_ROWS-1:0]   row_mask;
    logic [WIN_LANES-1:0]   lane_mask;
  } meta_t;

  typedef struct packed {
    logic [LEVEL_W-1:0]                   level;
    logic [WIN_READ_ROWS-1:0][SLOT_W-1:0] i_slot;
    logic [WIN_READ_ROWS-1:0][SLOT_W-1:0] grad_slot;
    logic signed [SX_W-1:0]               x;
  } template_t;

  logic        [ACCUMULATE_CYCLE:1] stage_valid;
  meta_t                            meta         [  1:ACCUMULATE_CYCLE];
  template_t                        template_q   [1:GRAD_REQUEST_CYCLE];
  meta_t                            meta_in;
  template_t                        template_in;

  // issue fields
  logic signed [         ROW_W-1:0] row_offset;
  logic signed [         ROW_W-1:0] flow_rows;
  logic signed [          SX_W-1:0] flow_columns;
  logic signed [          SX_W-1:0] template_x;

  assign row_offset = ROW_W'(issue_phase * WARP_ROWS) - ROW_W'(half);
  assign flow_rows = ROW_W'(issue.flow.y >>> FLOW_FRAC);
  assign flow_columns = SX_W'(issue.flow.x >>> FLOW_FRAC);
  assign template_x = SX_W'(issue.x) - SX_W'(half);

  always_comb begin
    meta_in.first = issue_first;
    meta_in.last = issue_last;
    meta_in.ctx = issue.ctx;
    meta_in.reference_ok = issue.reference_ok;
    meta_in.level = issue.level;
    meta_in.fx = issue.flow.x[FLOW_FRAC-1:0];
    meta_in.fy = issue.flow.y[FLOW_FRAC-1:0];
    meta_in.j_x = template_x + flow_columns;
    for (int row = 0; row < WARP_ROWS; row++) begin
      meta_in.row_mask[row] = 32'(issue_phase) * WARP_ROWS + 32'(row) < 32'(window);
    end
    for (int lane = 0; lane < WIN_LANES; lane++) begin
      meta_in.lane_mask[lane] = 32'(lane) < 32'(window);
    end
    template_in.level = issue.level;
    template_in.i_slot = issue.i_slot;
    template_in.grad_slot = issue.grad_slot;
    template_in.x = template_x;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[ACCUMULATE_CYCLE-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    meta[1] <= meta_in;
    for (int stage = 2; stage <= ACCUMULATE_CYCLE; stage++) begin
      meta[stage] <= meta[stage-1];
    end
    template_q[1] <= template_in;
    for (int stage = 2; stage <= GRAD_REQUEST_CYCLE; stage++) begin
      template_q[stage] <= template_q[stage-1];
    end
  end

  // J rows: first row of the cycle and its distances to the frame edges
  row_t j_row;
  row_t j_gap;
  logic [VALUE_W-1:0] j_value;
  logic [VALUE_W-1:0] j_base;
  logic [VALUE_W-1:0] j_base_last;

  always_ff @(posedge clk) begin
    j_row <= row_t'(issue.y) + row_offset + flow_rows;
    j_gap <= row_t'(height_of_level[issue.level]) - row_t'(2) - row_t'(issue.y) - row_offset - flow_rows;
    j_value <= VALUE_W'(base_slot[issue.level]) + VALUE_W'(issue.y) + VALUE_W'(row_offset)
        + VALUE_W'(flow_rows);
    j_base <= VALUE_W'(base_slot[issue.level]);
    j_base_last <= base_last[issue.level];
  end

  // clamp, multiplicative modulus and the steps of the clamped rows
  logic [VALUE_W-1:0] clamped_value;
  logic [GROUP_W-1:0] value_group;
  logic [MOD_SHIFT-1:0] fraction;
  logic [2:0] value_low;
  logic [WIN_READ_ROWS-1:0][DELTA_W-1:0] j_delta;

  always_comb begin
    if (j_row < 0) begin
      clamped_value = j_base;
    end else if (j_gap < 0) begin
      clamped_value = j_base_last;
    end else begin
      clamped_value = j_value;
    end
  end

  assign value_group = clamped_value[VALUE_W-1:3];

  always_ff @(posedge clk) begin
    logic [WARP_ROWS-1:0] step;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (meta[1].level == LEVEL_W'(level)) begin
        fraction <= MOD_SHIFT'(MULT_W'(value_group) * MOD_MULT[level]);
      end
    end
    value_low <= clamped_value[2:0];
    for (int row = 0; row < WARP_ROWS; row++) begin
      step[row] = j_row >= -row_t'(row) && j_gap >= row_t'(row);
    end
    j_delta[0] <= '0;
    for (int row = 1; row < WIN_READ_ROWS; row++) begin
      logic [DELTA_W-1:0] count;
      count = '0;
      for (int index = 0; index < row; index++) begin
        count += DELTA_W'(step[index]);
      end
      j_delta[row] <= count;
    end
  end

  // slot of the first row
  logic [SLOT_W-1:0] slot_first;
  logic [WIN_READ_ROWS-1:0][DELTA_W-1:0] j_delta_q;
  logic signed [WIN_READ_ROWS-1:0][SLOT_W:0] j_delta_wrap;

  always_ff @(posedge clk) begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (meta[2].level == LEVEL_W'(level)) begin
        logic [MOD_SHIFT+REM_W:0] product;
        product = (MOD_SHIFT + REM_W + 1)'(fraction) * (MOD_SHIFT + REM_W + 1)'(RING_GROUPS[level]);
        slot_first <= {REM_W'(product >> MOD_SHIFT), value_low};
        for (int row = 0; row < WIN_READ_ROWS; row++) begin
          j_delta_wrap[row] <= (SLOT_W + 1)'(j_delta[row]) -
              (SLOT_W + 1)'(store_rows(STORE_J, level));
        end
      end
    end
    j_delta_q <= j_delta;
  end

  // J window request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_window_valid <= 1'b0;
    end else begin
      j_window_valid <= stage_valid[J_REQUEST_CYCLE-1];
    end
  end

  always_ff @(posedge clk) begin
    j_window_req.level <= meta[J_REQUEST_CYCLE-1].level;
    j_window_req.x <= meta[J_REQUEST_CYCLE-1].j_x;
    j_window_req.width <= width_of_level[meta[J_REQUEST_CYCLE-1].level];
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      logic signed [SLOT_W:0] wrapped;
      wrapped = $signed({1'b0, slot_first}) + $signed(j_delta_wrap[row]);
      if (wrapped >= 0) begin
        j_window_req.slot[row] <= wrapped[SLOT_W-1:0];
      end else begin
        j_window_req.slot[row] <= slot_first + SLOT_W'(j_delta_q[row]);
      end
    end
  end

  // template requests, timed to meet the warped J samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_window_valid <= 1'b0;
      grad_window_valid <= 1'b0;
    end else begin
      i_window_valid <= stage_valid[I_REQUEST_CYCLE-1];
      grad_window_valid <= stage_valid[GRAD_REQUEST_CYCLE-1];
    end
  end

  always_ff @(posedge clk) begin
    i_window_req.level <= template_q[I_REQUEST_CYCLE-1].level;
    i_window_req.slot <= template_q[I_REQUEST_CYCLE-1].i_slot;
    i_window_req.x <= template_q[I_REQUEST_CYCLE-1].x;
    i_window_req.width <= width_of_level[template_q[I_REQUEST_CYCLE-1].level];
    grad_window_req.level <= template_q[GRAD_REQUEST_CYCLE-1].level;
    grad_window_req.slot <= template_q[GRAD_REQUEST_CYCLE-1].grad_slot;
    grad_window_req.x <= template_q[GRAD_REQUEST_CYCLE-1].x;
    grad_window_req.width <= width_of_level[template_q[GRAD_REQUEST_CYCLE-1].level];
  end

  // bilinear samples
  logic [WARP_ROWS-1:0][WIN_LANES-1:0][PIX_W-1:0] warped;

  dof_warp_bilinear u_bilinear (
      .clk     (clk),
      .samples (j_window_rsp),
      .fx_early(meta[J_DATA_CYCLE-1].fx),
      .fy_early(meta[VERTICAL_CYCLE-1].fy),
      .warped  (warped)
  );

  // temporal difference, zero outside the window and without a reference
  logic signed [WARP_ROWS-1:0][WIN_LANES-1:0][IT_W-1:0] temporal;

  always_ff @(posedge clk) begin
    for (int row = 0; row < WARP_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        if (meta[TEMPORAL_CYCLE].row_mask[row] && meta[TEMPORAL_CYCLE].lane_mask[lane]
            && meta[TEMPORAL_CYCLE].reference_ok) begin
          temporal[row][lane] <= IT_W'(i_window_rsp[row][lane]) - IT_W'(warped[row][lane]);
        end else begin
          temporal[row][lane] <= '0;
        end
      end
    end
  end

  // Each product is split at bit SPLIT of the temporal difference into two
  // registered partial products, which are added in the next cycle. A whole
  // 13 x 13 product after the wide fan-out of the difference does not fit in
  // one cycle at the slow corner.
  logic [TREE_TERMS-1:0][ LOW_PARTIAL_W-1:0] low_partial_x;
  logic [TREE_TERMS-1:0][ LOW_PARTIAL_W-1:0] low_partial_y;
  logic [TREE_TERMS-1:0][HIGH_PARTIAL_W-1:0] high_partial_x;
  logic [TREE_TERMS-1:0][HIGH_PARTIAL_W-1:0] high_partial_y;

  always_ff @(posedge clk) begin
    for (int row = 0; row < WARP_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        logic signed [GRAD_W-1:0] gradient_x;
        logic signed [GRAD_W-1:0] gradient_y;
        logic signed [SPLIT:0] difference_low;
        logic signed [IT_W-SPLIT-1:0] difference_high;
        gradient_x = grad_window_rsp[row][lane][GRAD_W-1:0];
        gradient_y = grad_window_rsp[row][lane][GRAD_PIX_W-1:GRAD_W];
        difference_low = {1'b0, temporal[row][lane][SPLIT-1:0]};
        difference_high = temporal[row][lane][IT_W-1:SPLIT];
        if (meta[PARTIAL_CYCLE].row_mask[row] && meta[PARTIAL_CYCLE].lane_mask[lane]) begin
          low_partial_x[row*WIN_LANES+lane] <=
              LOW_PARTIAL_W'(gradient_x) * LOW_PARTIAL_W'(difference_low);
          low_partial_y[row*WIN_LANES+lane] <=
              LOW_PARTIAL_W'(gradient_y) * LOW_PARTIAL_W'(difference_low);
          high_partial_x[row*WIN_LANES+lane] <=
              HIGH_PARTIAL_W'(gradient_x) * HIGH_PARTIAL_W'(difference_high);
          high_partial_y[row*WIN_LANES+lane] <=
              HIGH_PARTIAL_W'(gradient_y) * HIGH_PARTIAL_W'(difference_high);
        end else begin
          low_partial_x[row*WIN_LANES+lane]  <= '0;
          low_partial_y[row*WIN_LANES+lane]  <= '0;
          high_partial_x[row*WIN_LANES+lane] <= '0;
          high_partial_y[row*WIN_LANES+lane] <= '0;
        end
      end
    end
  end

  // gradient products
  logic [TREE_TERMS-1:0][PRODUCT_W-1:0] product_x;
  logic [TREE_TERMS-1:0][PRODUCT_W-1:0] product_y;

  always_ff @(posedge clk) begin
    for (int term = 0; term < TREE_TERMS; term++) begin
      product_x[term] <= PRODUCT_W'($signed(
          low_partial_x[term]
      )) + (PRODUCT_W'($signed(
          high_partial_x[term]
      )) << SPLIT);
      product_y[term] <= PRODUCT_W'($signed(
          low_partial_y[term]
      )) + (PRODUCT_W'($signed(
          high_partial_y[term]
      )) << SPLIT);
    end
  end

  // window sums
  logic signed [TREE_W-1:0] sum_x;
  logic signed [TREE_W-1:0] sum_y;

  dof_warp_tree #(
      .INPUTS(TREE_TERMS),
      .IN_W  (PRODUCT_W)
  ) u_tree_x (
      .clk  (clk),
      .terms(product_x),
      .total(sum_x)
  );

  dof_warp_tree #(
      .INPUTS(TREE_TERMS),
      .IN_W  (PRODUCT_W)
  ) u_tree_y (
      .clk  (clk),
      .terms(product_y),
      .total(sum_y)
  );

  // accumulation over the cycles of the slot
  logic signed [B_W-1:0] total_x;
  logic signed [B_W-1:0] total_y;
  logic signed [B_W-1:0] next_x;
  logic signed [B_W-1:0] next_y;

  assign next_x = (meta[ACCUMULATE_CYCLE].first ? '0 : total_x) + B_W'(sum_x);
  assign next_y = (meta[ACCUMULATE_CYCLE].first ? '0 : total_y) + B_W'(sum_y);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_valid <= 1'b0;
    end else begin
      mismatch_valid <= stage_valid[ACCUMULATE_CYCLE] && meta[ACCUMULATE_CYCLE].last;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[ACCUMULATE_CYCLE]) begin
      total_x <= next_x;
      total_y <= next_y;
    end
    mismatch.ctx <= meta[ACCUMULATE_CYCLE].ctx;
    mismatch.bx  <= next_x;
    mismatch.by  <= next_y;
  end

`ifndef SYNTHESIS
  // a slot runs all its cycles back to back with one pixel-iteration
  a_slot_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue_last |=> issue_valid && !issue_first)
  else $error("issue slot cut short");

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_first |-> $past(
      issue_valid
  ) && phase + 1'b1 < slot_length)
  else $error("issue cycle without the start of its slot");

  a_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue_first |-> issue.ctx == $past(
      issue.ctx
  ) && issue.flow == $past(
      issue.flow
  ) && issue.x == $past(
      issue.x
  ) && issue.y == $past(
      issue.y
  ) && issue.level == $past(
      issue.level
  ) && issue.reference_ok == $past(
      issue.reference_ok
  ))
  else $error("pixel fields changed inside a slot");

  a_issue_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> 32'(issue.level) < MAX_LEVELS && issue.x < width_of_level[issue.level]
      && issue.y < height_of_level[issue.level])
  else $error("issue outside the level");

  // the response checks start once a whole store latency has been sampled
  // out of reset, as in dof_line_store
  sequence s_latency_out_of_reset; rst_n [* STORE_READ_LATENCY] ##1 1'b1; endsequence
  sequence s_template_out_of_reset; rst_n [* TEMPLATE_READ_LATENCY] ##1 1'b1; endsequence

  a_i_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_template_out_of_reset |-> i_window_rsp_valid == $past(
      i_window_valid, TEMPLATE_READ_LATENCY
  ))
  else $error("I window response off its latency");

  a_grad_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_template_out_of_reset |-> grad_window_rsp_valid == $past(
      grad_window_valid, TEMPLATE_READ_LATENCY
  ))
  else $error("gradient window response off its latency");

  a_j_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_latency_out_of_reset |-> j_window_rsp_valid == $past(
      j_window_valid, STORE_READ_LATENCY
  ))
  else $error("J window response off its latency");

  a_j_slots_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      j_window_valid |-> j_window_req.slot[0] < SLOT_W'(store_rows(
      STORE_J, j_window_req.level
  )) && j_window_req.slot[WIN_READ_ROWS-1] < SLOT_W'(store_rows(
      STORE_J, j_window_req.level
  )))
  else $error("J slot outside the ring");

  logic [WARP_LATENCY-1:0] slot_end_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_end_history <= '0;
    end else begin
      slot_end_history <= {slot_end_history[WARP_LATENCY-2:0], issue_valid && issue_last};
    end
  end

  a_mismatch_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch_valid == slot_end_history[WARP_LATENCY-1])
  else $error("mismatch off its fixed latency");

  a_mismatch_known :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch_valid |-> !$isunknown(mismatch))
  else $error("mismatch carries unknown bits");
`endif

endmodule
