module dof_formal_sched_watch
  import dof_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    // only the geometry, window and iteration fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input dof_ring_ptr_t               base,
    input dof_ring_ptr_t               i_write_ptr,
    input dof_ring_ptr_t               j_resident_ptr,
    input dof_ring_ptr_t               i_release_ptr,
    input dof_ring_ptr_t               j_release_ptr,
    input logic                        back_start,
    input logic                        back_end,
    input logic                        back_aborted,
    input logic                        issue_valid,
    input logic                        issue_first,
    // slots, flow and reference flag are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_issue_t                  issue,
    input dof_update_t                 update,
    input dof_result_t                 result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        update_valid,
    input logic                        result_valid,
    input logic                        flow_credit,
    input logic          [LEVEL_W-1:0] watch_level,
    input logic          [    X_W-1:0] watch_x,
    input logic          [    Y_W-1:0] watch_y,
    input logic          [LEVEL_W-1:0] coarse_level,
    input logic          [    X_W-1:0] coarse_x,
    input logic          [    Y_W-1:0] coarse_y
);

  localparam int unsigned OPEN_W = 4;
  localparam int unsigned WATCH = 0;
  localparam int unsigned COARSE = 1;

  logic [LEVEL_W-1:0] issue_level;

  assign issue_level = issue.level;

  `include "dof_formal_sched_rows.svh"

  // The solver picks two pixels and holds them for the trace. The watched
  // pixel carries every property, and the coarse pixel stands for any pixel
  // of the level above whose final update the watched pixel may need.
  logic issue_start;
  logic first_pass;

  assign issue_start = issue_valid && issue_first;
  assign first_pass  = issue_start && issue.iteration == ITER_W'(1);

  // iterations issued, the context and the update outstanding of each pixel
  logic [1:0][LEVEL_W-1:0] pixel_level;
  logic [1:0][    X_W-1:0] pixel_x;
  logic [1:0][    Y_W-1:0] pixel_y;
  logic [1:0]              pixel_issue;
  logic [1:0]              pixel_return;
  logic [1:0][ ITER_W-1:0] pixel_iteration;
  logic [1:0][  CTX_W-1:0] pixel_ctx;
  logic [1:0]              pixel_open;
  logic [1:0]              pixel_solved;

  assign pixel_level = {coarse_level, watch_level};
  assign pixel_x     = {coarse_x, watch_x};
  assign pixel_y     = {coarse_y, watch_y};

  always_comb begin
    for (int pixel = 0; pixel < 2; pixel++) begin
      pixel_issue[pixel] = issue_start && issue.level == pixel_level[pixel]
          && issue.x == pixel_x[pixel] && issue.y == pixel_y[pixel];
      pixel_return[pixel] = update_valid && pixel_open[pixel] && update.ctx == pixel_ctx[pixel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_iteration <= '0;
      pixel_ctx       <= '0;
      pixel_open      <= '0;
      pixel_solved    <= '0;
    end else if (back_start) begin
      pixel_iteration <= '0;
      pixel_open      <= '0;
      pixel_solved    <= '0;
    end else begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        if (pixel_return[pixel]) begin
          pixel_open[pixel] <= 1'b0;
          if (pixel_iteration[pixel] == cfg.iterations) begin
            pixel_solved[pixel] <= 1'b1;
          end
        end
        if (pixel_issue[pixel]) begin
          pixel_iteration[pixel] <= issue.iteration;
          pixel_ctx[pixel]       <= issue.ctx;
          pixel_open[pixel]      <= 1'b1;
        end
      end
    end
  end

  logic              watch_issue;
  logic              coarse_issue;
  logic              watch_return;
  logic [ITER_W-1:0] watch_iteration;
  logic [ CTX_W-1:0] watch_ctx;
  logic              watch_open;
  logic              watch_solved;
  logic              coarse_open;
  logic              coarse_solved;
  logic [ CTX_W-1:0] coarse_ctx;

  assign watch_issue     = pixel_issue[WATCH];
  assign coarse_issue    = pixel_issue[COARSE];
  assign watch_return    = pixel_return[WATCH];
  assign watch_iteration = pixel_iteration[WATCH];
  assign watch_ctx       = pixel_ctx[WATCH];
  assign watch_open      = pixel_open[WATCH];
  assign watch_solved    = pixel_solved[WATCH];
  assign coarse_open     = pixel_open[COARSE];
  assign coarse_solved   = pixel_solved[COARSE];
  assign coarse_ctx      = pixel_ctx[COARSE];

  // raster position of the next result and of the next first pass per level
  logic [MAX_LEVELS-1:0][X_W-1:0] next_x;
  logic [MAX_LEVELS-1:0][Y_W-1:0] next_y;
  logic [       X_W-1:0]          raster_x;
  logic [       Y_W-1:0]          raster_y;
  logic                           raster_done;

  logic watch_final;
  logic watch_emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_final   <= 1'b0;
      watch_emitted <= 1'b0;
      next_x        <= '0;
      next_y        <= '0;
      raster_x      <= '0;
      raster_y      <= '0;
      raster_done   <= 1'b0;
    end else if (back_start) begin
      watch_final   <= 1'b0;
      watch_emitted <= 1'b0;
      next_x        <= '0;
      next_y        <= '0;
      raster_x      <= '0;
      raster_y      <= '0;
      raster_done   <= 1'b0;
    end else begin
      watch_final <= watch_return && watch_iteration == cfg.iterations;

      if (first_pass) begin
        if (WIDTH_W'(issue.x) == level_width[issue.level] - 1'b1) begin
          next_x[issue.level] <= '0;
          next_y[issue.level] <= issue.y + 1'b1;
        end else begin
          next_x[issue.level] <= issue.x + 1'b1;
        end
      end

      if (result_valid) begin
        if (raster_x == watch_x && raster_y == watch_y) begin
          watch_emitted <= 1'b1;
        end
        if (result.frame_end) begin
          raster_done <= 1'b1;
        end
        if (WIDTH_W'(raster_x) == level_width[0] - 1'b1) begin
          raster_x <= '0;
          raster_y <= raster_y + 1'b1;
        end else begin
          raster_x <= raster_x + 1'b1;
        end
      end
    end
  end

  // level-0 rows started and not yet freed by post
  logic [OPEN_W-1:0] open_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_rows <= '0;
    end else begin
      open_rows <= open_rows + OPEN_W'(first_pass && issue.level == '0 && issue.x == '0)
          - OPEN_W'(flow_credit);
    end
  end

  // the coarse pixel lies on a row up to min(ceil(y / 2), H - 1) above
  logic coarse_needed;

  assign coarse_needed = 32'(watch_level) + 1 < int'(cfg.levels)
      && coarse_level == watch_level + 1'b1
      && need_t'(coarse_y) < smaller(
    need_t'(watch_y[Y_W-1:1]) + need_t'(watch_y[0]) + need_t'(1),
    need_t'(level_height[coarse_level])
  );

  // readiness of every issue against the pointers of the neighbours
  p_i_present :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || i_have >= i_need);
  p_j_present :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || j_have >= j_need);
  p_i_held :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || i_released <= i_keep);
  p_j_held :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_start || j_released <= j_keep);
  p_coarse_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_issue || !coarse_needed || coarse_solved);
  p_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) open_rows <= OPEN_W'(POST_ROW_BUFFERS));

  // K iterations of the watched pixel, each after the one before returned
  p_first_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pass || issue.x == next_x[issue.level] && issue.y == next_y[issue.level]);
  p_watch_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_issue || !watch_open && issue.iteration == watch_iteration + 1'b1
      && (watch_iteration == '0 || issue.ctx == watch_ctx));
  p_watch_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_issue || issue.last_iteration == (issue.iteration == cfg.iterations));
  p_context_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watch_issue || issue.iteration != ITER_W'(1) || !coarse_open || issue.ctx != coarse_ctx
      || coarse_issue);
  p_watch_solved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !back_end || back_aborted || watch_solved && !watch_open
      && (watch_level != '0 || watch_emitted));

  // the result of the watched level-0 pixel, once and in its raster place
  p_watch_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_level != '0 || (result_valid && raster_x == watch_x && raster_y == watch_y)
      == watch_final);
  p_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) !result_valid || !raster_done);
  p_result_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || result.line_end == (WIDTH_W'(raster_x) == level_width[0] - 1'b1)
      && result.frame_end == (result.line_end && HEIGHT_W'(raster_y) == level_height[0] - 1'b1));

endmodule
