module dof_solve_divider
  import dof_pkg::*;
#(
    localparam int unsigned DIVISOR_W = 31,
    localparam int unsigned QUOTIENT_W = 16,
    localparam int unsigned STEP_W = $clog2(QUOTIENT_W)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  abort,
    input  logic                  start,
    input  logic [ DIVISOR_W-1:0] divisor,
    input  logic [     CTX_W-1:0] start_ctx,
    output logic                  busy,
    output logic                  done,
    output logic                  result_valid,
    output logic [QUOTIENT_W-1:0] quotient,
    output logic [     CTX_W-1:0] done_ctx
);

  // The divisor is normalized to [2^30, 2^31) and the dividend is 2^45, so
  // the top quotient bit is set only for a divisor of exactly 2^30. That bit
  // is resolved at the start, which leaves 15 subtract steps.
  localparam logic [DIVISOR_W-1:0] DIVISOR_MIN = DIVISOR_W'(1) << (DIVISOR_W - 1);

  logic [STEP_W-1:0] steps_left;
  logic [DIVISOR_W-1:0] remainder;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [QUOTIENT_W-2:0] partial;
  logic [CTX_W-1:0] ctx_q;

  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W:0] difference;
  logic step_bit;

  assign shifted = {remainder, 1'b0};
  assign difference = shifted - {1'b0, divisor_q};
  assign step_bit = !difference[DIVISOR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left <= '0;
    end else if (abort) begin
      steps_left <= '0;
    end else if (start) begin
      steps_left <= STEP_W'(QUOTIENT_W - 1);
    end else if (steps_left != '0) begin
      steps_left <= steps_left - STEP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      divisor_q <= divisor;
      ctx_q <= start_ctx;
      if (divisor == DIVISOR_MIN) begin
        remainder <= '0;
        partial   <= (QUOTIENT_W - 1)'(1);
      end else begin
        remainder <= DIVISOR_MIN;
        partial   <= '0;
      end
    end else if (steps_left != '0) begin
      remainder <= step_bit ? difference[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      partial   <= {partial[QUOTIENT_W-3:0], step_bit};
    end
  end

  assign busy = steps_left != '0;
  assign done = steps_left == STEP_W'(1);
  assign done_ctx = ctx_q;

  // The quotient is registered after the last step, so that the last subtract
  // does not reach the context table in the same cycle. The divider is free
  // again with done, and the next start comes at least six cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= done && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      quotient <= {partial, step_bit};
    end
  end

`ifndef SYNTHESIS
  a_no_start_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !start);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy || done);

  a_divisor_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> divisor[DIVISOR_W-1]);

  a_no_start_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !start);

  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> remainder < divisor_q);
`endif

endmodule
