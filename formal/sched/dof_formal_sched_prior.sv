module dof_formal_sched_prior
  import dof_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    // only the geometry and the prior fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t        cfg,
    input dof_frame_t      back_frame,
    input dof_issue_t      issue,
    input dof_prior_beat_t prior_beat,
    input dof_result_t     prior_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            uses_prior,
    input logic            back_start,
    input logic            back_end,
    input logic            back_aborted,
    input logic            prior_start,
    input logic            prior_buffer,
    input logic            prior_release,
    input logic            prior_beat_valid,
    input logic            issue_valid,
    input logic            issue_first,
    input logic            prior_result_valid,
    input logic            prior_credit,
    input logic            prior_row_done
);

  localparam int unsigned COUNT_W = HEIGHT_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  // coarsest level of the frame
  logic   [LEVEL_W-1:0] coarsest;
  count_t               coarsest_height;

  assign coarsest        = LEVEL_W'(cfg.levels - 1'b1);
  assign coarsest_height = COUNT_W'(level_size(32'(cfg.height), 32'(coarsest)));

  // shadow counts of one frame
  logic   start_seen;
  count_t rows_present;
  count_t rows_released;
  count_t rows_started;
  count_t credits;
  count_t rows_received;
  count_t rows_written;
  logic   row_open;
  logic   issue_start;
  logic   coarse_issue;
  logic   result_first;

  assign issue_start  = issue_valid && issue_first;
  assign coarse_issue = issue_start && issue.level == coarsest;
  assign result_first = prior_result_valid && !row_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen    <= 1'b0;
      rows_present  <= '0;
      rows_released <= '0;
      rows_started  <= '0;
      credits       <= '0;
      rows_received <= '0;
      rows_written  <= '0;
      row_open      <= 1'b0;
    end else begin
      start_seen <= back_start;
      if (prior_beat_valid && prior_beat.last) begin
        rows_present <= rows_present + 1'b1;
      end
      if (prior_release) begin
        rows_released <= rows_released + 1'b1;
      end
      if (coarse_issue && issue.iteration == ITER_W'(1) && issue.x == '0) begin
        rows_started <= rows_started + 1'b1;
      end
      if (prior_credit) begin
        credits <= credits + 1'b1;
      end
      if (result_first) begin
        rows_received <= rows_received + 1'b1;
      end
      if (prior_result_valid) begin
        row_open <= !prior_result.line_end;
      end
      if (prior_row_done) begin
        rows_written <= rows_written + 1'b1;
      end
    end
  end

  // map reads of the back frame
  p_prior_start :
  assert property (@(posedge clk) disable iff (!rst_n) prior_start == (start_seen && uses_prior));
  p_prior_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_start || prior_buffer == !back_frame.buffer);
  p_prior_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_release || uses_prior && rows_released < rows_present);

  // readiness terms 6 and 7
  p_prior_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      !coarse_issue || !uses_prior || rows_present > count_t'(issue.y));
  p_prior_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg.prior_enable || count_t'(rows_started - credits) <= count_t'(PRIOR_ROW_BUFFERS));

  // post is sent a prior row only into a free buffer
  p_post_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_first || count_t'(rows_received - credits) < count_t'(PRIOR_ROW_BUFFERS));

  // nothing of the map without PRIOR_ENABLE
  p_prior_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.prior_enable || !prior_start && !prior_release && !prior_result_valid);

  // the frame ends after the write of every prior row
  p_prior_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      !back_end || back_aborted || !cfg.prior_enable || rows_written == coarsest_height);

  c_prior_started :
  cover property (@(posedge clk) disable iff (!rst_n) prior_start);
  c_prior_row_present :
  cover property (@(posedge clk) disable iff (!rst_n) uses_prior && rows_present != '0);
  c_prior_issue :
  cover property (@(posedge clk) disable iff (!rst_n) coarse_issue && uses_prior);
  c_prior_result :
  cover property (@(posedge clk) disable iff (!rst_n) prior_result_valid);

endmodule
