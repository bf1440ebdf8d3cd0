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

  localparam int unsigned NEED_W = RING_W + 1;
  localparam int unsigned OPEN_W = 4;

  typedef logic [NEED_W-1:0] need_t;
  typedef logic [RING_W-1:0] ring_t;

  function automatic need_t smaller(need_t first, need_t second);
    return (first < second) ? first : second;
  endfunction

  function automatic need_t past_base(ring_t pointer, ring_t origin);
    ring_t difference;
    difference = pointer - origin;
    return difference[RING_W-1] ? '0 : need_t'(difference);
  endfunction

  // geometry of the frame
  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_width;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_height;
  logic [           2:0]               half;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      level_width[level]  = WIDTH_W'(level_size(32'(cfg.width), level));
      level_height[level] = HEIGHT_W'(level_size(32'(cfg.height), level));
    end
    half = 3'(window_size(cfg.window_sel) >> 1);
  end

  // The solver picks two pixels and holds them for the trace. The watched
  // pixel carries every property, and the coarse pixel stands for any pixel
  // of the level above whose final update the watched pixel may need.
  logic issue_start;
  logic first_pass;
  logic watch_issue;
  logic coarse_issue;

  assign issue_start = issue_valid && issue_first;
  assign first_pass = issue_start && issue.iteration == ITER_W'(1);
  assign watch_issue = issue_start && issue.level == watch_level && issue.x == watch_x
      && issue.y == watch_y;
  assign coarse_issue = issue_start && issue.level == coarse_level && issue.x == coarse_x
      && issue.y == coarse_y;

  // iterations issued, the context, and the update outstanding of each pixel
  logic [ITER_W-1:0] watch_iteration;
  logic [ CTX_W-1:0] watch_ctx;
  logic              watch_open;
  logic              watch_solved;
  logic              watch_final;
  logic              watch_emitted;
  logic [ITER_W-1:0] coarse_iteration;
  logic [ CTX_W-1:0] coarse_ctx;
  logic              coarse_open;
  logic              coarse_solved;
  logic              watch_return;
  logic              coarse_return;

  assign watch_return  = update_valid && watch_open && update.ctx == watch_ctx;
  assign coarse_return = update_valid && coarse_open && update.ctx == coarse_ctx;

  // raster position of the next result and of the next first pass per level
  logic [MAX_LEVELS-1:0][X_W-1:0] next_x;
  logic [MAX_LEVELS-1:0][Y_W-1:0] next_y;
  logic [       X_W-1:0]          raster_x;
  logic [       Y_W-1:0]          raster_y;
  logic                           raster_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_iteration  <= '0;
      watch_ctx        <= '0;
      watch_open       <= 1'b0;
      watch_solved     <= 1'b0;
      watch_final      <= 1'b0;
      watch_emitted    <= 1'b0;
      coarse_iteration <= '0;
      coarse_ctx       <= '0;
      coarse_open      <= 1'b0;
      coarse_solved    <= 1'b0;
      next_x           <= '0;
      next_y           <= '0;
      raster_x         <= '0;
      raster_y         <= '0;
      raster_done      <= 1'b0;
    end else if (back_start) begin
      watch_iteration  <= '0;
      watch_open       <= 1'b0;
      watch_solved     <= 1'b0;
      watch_final      <= 1'b0;
      watch_emitted    <= 1'b0;
      coarse_iteration <= '0;
      coarse_open      <= 1'b0;
      coarse_solved    <= 1'b0;
      next_x           <= '0;
      next_y           <= '0;
      raster_x         <= '0;
      raster_y         <= '0;
      raster_done      <= 1'b0;
    end else begin
      watch_final <= watch_return && watch_iteration == cfg.iterations;
      if (watch_return) begin
        watch_open <= 1'b0;
        if (watch_iteration == cfg.iterations) begin
          watch_solved <= 1'b1;
        end
      end
      if (watch_issue) begin
        watch_iteration <= issue.iteration;
        watch_ctx       <= issue.ctx;
        watch_open      <= 1'b1;
      end

      if (coarse_return) begin
        coarse_open <= 1'b0;
        if (coarse_iteration == cfg.iterations) begin
          coarse_solved <= 1'b1;
        end
      end
      if (coarse_issue) begin
        coarse_iteration <= issue.iteration;
        coarse_ctx       <= issue.ctx;
        coarse_open      <= 1'b1;
      end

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

  // rows that an issue needs and rows it allows to be released
  need_t i_need;
  need_t j_need;
  need_t i_keep;
  need_t j_keep;
  need_t i_have;
  need_t j_have;
  need_t i_released;
  need_t j_released;
  logic  coarse_needed;

  always_comb begin
    need_t row;
    need_t height;
    need_t reach;
    row = need_t'(issue.y);
    height = need_t'(level_height[issue.level]);
    reach = need_t'(half) + need_t'(v_rows(32'(issue.level)));
    i_need = smaller(row + need_t'(half) + need_t'(2), height);
    j_need = smaller(row + reach + need_t'(2), height);
    i_keep = (row > need_t'(half)) ? row - need_t'(half) : '0;
    j_keep = (row > reach) ? row - reach : '0;
    i_have = past_base(i_write_ptr[issue.level], base[issue.level]);
    j_have = past_base(j_resident_ptr[issue.level], base[issue.level]);
    i_released = past_base(i_release_ptr[issue.level], base[issue.level]);
    j_released = past_base(j_release_ptr[issue.level], base[issue.level]);
    // the coarse pixel lies on a row up to min(ceil(y / 2), H - 1) above
    coarse_needed = 32'(watch_level) + 1 < int'(cfg.levels)
        && coarse_level == watch_level + 1'b1
        && need_t'(coarse_y) < smaller(
      need_t'(watch_y[Y_W-1:1]) + need_t'(watch_y[0]) + need_t'(1),
      need_t'(level_height[coarse_level])
    );
  end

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
