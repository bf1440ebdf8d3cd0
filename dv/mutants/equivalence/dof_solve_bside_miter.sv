// the proof takes the initializer of started as its first state, and the checks
// read the reset as a plain condition
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dof_solve_bside_miter
  import dof_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        mismatch_valid,
    input dof_mismatch_t               mismatch,
    input logic          [       15:0] entry_a,
    input logic signed   [       15:0] entry_b,
    input logic          [       15:0] entry_c,
    input logic          [        6:0] entry_shift_bias,
    input logic                        entry_usable,
    input logic          [ CONF_W-1:0] entry_conf,
    input logic          [       15:0] entry_recip,
    input dof_flow_t                   entry_flow,
    input logic          [LEVEL_W-1:0] entry_level,
    input logic                        entry_reference_ok
);

  localparam logic signed [B_W-1:0] B_LIMIT = 32'sd2029052025;
  localparam int unsigned BIAS_MIN = 17;
  localparam int unsigned BIAS_MAX = 63;

  logic        design_valid;
  logic        mutant_valid;
  dof_update_t design_update;
  dof_update_t mutant_update;

  dof_solve_bside u_design (
      .clk               (clk),
      .rst_n             (rst_n),
      .mismatch_valid    (mismatch_valid),
      .mismatch          (mismatch),
      .entry_a           (entry_a),
      .entry_b           (entry_b),
      .entry_c           (entry_c),
      .entry_shift_bias  (entry_shift_bias),
      .entry_usable      (entry_usable),
      .entry_conf        (entry_conf),
      .entry_recip       (entry_recip),
      .entry_flow        (entry_flow),
      .entry_level       (entry_level),
      .entry_reference_ok(entry_reference_ok),
      .update_valid      (design_valid),
      .update            (design_update)
  );

  dof_solve_bside_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .mismatch_valid    (mismatch_valid),
      .mismatch          (mismatch),
      .entry_a           (entry_a),
      .entry_b           (entry_b),
      .entry_c           (entry_c),
      .entry_shift_bias  (entry_shift_bias),
      .entry_usable      (entry_usable),
      .entry_conf        (entry_conf),
      .entry_recip       (entry_recip),
      .entry_flow        (entry_flow),
      .entry_level       (entry_level),
      .entry_reference_ok(entry_reference_ok),
      .update_valid      (mutant_valid),
      .update            (mutant_update)
  );

  // start from reset, so that no pipeline stage holds a stale valid
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // inputs as the warp and the G side deliver them
  always_comb begin
    if (mismatch_valid) begin
      assume (mismatch.bx <= B_LIMIT && mismatch.bx >= -B_LIMIT);
      assume (mismatch.by <= B_LIMIT && mismatch.by >= -B_LIMIT);
      assume (entry_shift_bias >= 7'(BIAS_MIN) && entry_shift_bias <= 7'(BIAS_MAX));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (design_valid == mutant_valid);
      if (design_valid) assert (design_update == mutant_update);
    end
  end

endmodule
