module dof_formal_sched_check
  import dof_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    // only the geometry, window and iteration fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          front_push,
    input dof_ring_ptr_t front_base,
    input dof_ring_ptr_t i_write_ptr,
    input dof_ring_ptr_t j_resident_ptr,
    input dof_ring_ptr_t i_release_ptr,
    input dof_ring_ptr_t j_release_ptr,
    input logic          issue_valid,
    input logic          issue_first,
    // slots, flow and reference flag are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_issue_t    issue,
    input dof_update_t   update,
    input dof_result_t   result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          update_valid,
    input logic          result_valid,
    input logic          flow_credit,
    input logic          back_end,
    input logic          back_aborted
);

  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned PIXELS_W = WIDTH_W + HEIGHT_W;
  localparam int unsigned CREDIT_W = $clog2(POST_ROW_BUFFERS + 1) + 1;

  dof_ring_ptr_t base;
  logic [LEVEL_W-1:0] issue_level;

  assign issue_level = issue.level;

  `include "dof_formal_sched_rows.svh"

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
    end else if (front_push) begin
      base <= front_base;
    end
  end

  // shadow of every context and of the next pixel of every level
  logic [MAX_LEVELS-1:0][X_W-1:0] next_x;
  logic [MAX_LEVELS-1:0][Y_W-1:0] next_y;
  logic [MAX_LEVELS-1:0][PIXELS_W-1:0] finished;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] coarse_done;
  logic [CONTEXTS-1:0][LEVEL_W-1:0] context_level;
  logic [CONTEXTS-1:0][X_W-1:0] context_x;
  logic [CONTEXTS-1:0][Y_W-1:0] context_y;
  logic [CONTEXTS-1:0][ITER_W-1:0] context_iteration;
  logic [CONTEXTS-1:0] context_final;
  logic [CONTEXTS-1:0] outstanding;
  logic [HEIGHT_W-1:0] rows_started;
  logic [HEIGHT_W-1:0] credits;

  logic first_pass;
  logic [LEVEL_W-1:0] update_level;
  logic update_final;
  logic update_row_end;

  assign first_pass = issue_valid && issue_first && issue.iteration == ITER_W'(1);
  assign update_level = context_level[update.ctx];
  assign update_final = update_valid && context_final[update.ctx];
  assign update_row_end = update_final
      && WIDTH_W'(context_x[update.ctx]) == level_width[update_level] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_x            <= '0;
      next_y            <= '0;
      finished          <= '0;
      coarse_done       <= '0;
      context_level     <= '0;
      context_x         <= '0;
      context_y         <= '0;
      context_iteration <= '0;
      context_final     <= '0;
      outstanding       <= '0;
      rows_started      <= '0;
      credits           <= '0;
    end else begin
      if (update_valid) begin
        outstanding[update.ctx] <= 1'b0;
      end
      if (update_final) begin
        finished[update_level] <= finished[update_level] + 1'b1;
      end
      if (update_row_end) begin
        coarse_done[update_level] <= coarse_done[update_level] + 1'b1;
      end

      if (issue_valid && issue_first) begin
        outstanding[issue.ctx]       <= 1'b1;
        context_level[issue.ctx]     <= issue.level;
        context_x[issue.ctx]         <= issue.x;
        context_y[issue.ctx]         <= issue.y;
        context_iteration[issue.ctx] <= issue.iteration;
        context_final[issue.ctx]     <= issue.last_iteration;
      end

      if (first_pass) begin
        if (WIDTH_W'(issue.x) == level_width[issue_level] - 1'b1) begin
          next_x[issue_level] <= '0;
          next_y[issue_level] <= issue.y + 1'b1;
        end else begin
          next_x[issue_level] <= issue.x + 1'b1;
        end
        if (issue.level == '0 && issue.x == '0) begin
          rows_started <= rows_started + 1'b1;
        end
      end

      if (flow_credit) begin
        credits <= credits + 1'b1;
      end
    end
  end

  // level-0 results, one cycle after the final update, counted in raster order
  logic           expect_result;
  logic [X_W-1:0] expect_x;
  logic [Y_W-1:0] expect_y;
  logic [X_W-1:0] raster_x;
  logic [Y_W-1:0] raster_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_result <= 1'b0;
      expect_x      <= '0;
      expect_y      <= '0;
      raster_x      <= '0;
      raster_y      <= '0;
    end else begin
      expect_result <= update_final && update_level == '0;
      expect_x      <= context_x[update.ctx];
      expect_y      <= context_y[update.ctx];
      if (result_valid) begin
        if (WIDTH_W'(raster_x) == level_width[0] - 1'b1) begin
          raster_x <= '0;
          raster_y <= raster_y + 1'b1;
        end else begin
          raster_x <= raster_x + 1'b1;
        end
      end
    end
  end

  // level above, whose rows must have had their last final update
  need_t coarse_need;
  need_t coarse_have;
  logic  coarse_checked;

  always_comb begin
    coarse_checked = 32'(issue_level) + 1 < int'(cfg.levels);
    coarse_need = '0;
    coarse_have = '0;
    if (coarse_checked) begin
      coarse_need = smaller(
        need_t'(issue.y[Y_W-1:1]) + need_t'(issue.y[0]) + need_t'(1),
        need_t'(level_height[issue_level+1'b1])
      );
      coarse_have = need_t'(coarse_done[issue_level+1'b1]);
    end
  end

  // frame end
  logic all_solved;

  always_comb begin
    all_solved = 1'b1;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (level < int'(cfg.levels) && finished[level] !=
          PIXELS_W'(level_width[level]) * PIXELS_W'(level_height[level])) begin
        all_solved = 1'b0;
      end
    end
  end

  logic issue_start;
  assign issue_start = issue_valid && issue_first;

  // readiness
  p_i_present :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || i_have >= i_need);
  p_j_present :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || j_have >= j_need);
  p_coarse_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || coarse_have >= coarse_need);
  p_i_held :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || i_released <= i_keep);
  p_j_held :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || j_released <= j_keep);
  p_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_W'(rows_started - credits) <= CREDIT_W'(POST_ROW_BUFFERS));

  // K iterations of every pixel, each level in raster order
  p_first_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pass || issue.x == next_x[issue_level] && issue.y == next_y[issue_level]);
  p_first_context_free :
  assert property (@(posedge clk) disable iff (!rst_n) !first_pass || !outstanding[issue.ctx]);
  p_next_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_start || first_pass || !outstanding[issue.ctx] && !context_final[issue.ctx]
      && context_level[issue.ctx] == issue.level && context_x[issue.ctx] == issue.x
      && context_y[issue.ctx] == issue.y
      && context_iteration[issue.ctx] + 1'b1 == issue.iteration);
  p_last_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_start || issue.last_iteration == (issue.iteration == cfg.iterations));

  // level-0 results once each, in raster order
  p_result_after_final :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == expect_result);
  p_result_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || expect_x == raster_x && expect_y == raster_y);
  p_result_line_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || result.line_end == (WIDTH_W'(raster_x) == level_width[0] - 1'b1));
  p_result_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || result.frame_end == (result.line_end
      && HEIGHT_W'(raster_y) == level_height[0] - 1'b1));
  p_frame_solved :
  assert property (@(posedge clk) disable iff (!rst_n) !back_end || back_aborted || all_solved);

endmodule
