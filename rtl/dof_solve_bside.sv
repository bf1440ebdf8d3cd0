module dof_solve_bside
  import dof_pkg::*;
#(
    localparam int unsigned NORM_W = 16,
    localparam int unsigned RECIP_W = 16,
    localparam int unsigned SHIFT_BIAS_W = 7
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             mismatch_valid,
    input  dof_mismatch_t                    mismatch,
    input  logic          [      NORM_W-1:0] entry_a,
    input  logic signed   [      NORM_W-1:0] entry_b,
    input  logic          [      NORM_W-1:0] entry_c,
    input  logic          [SHIFT_BIAS_W-1:0] entry_shift_bias,
    input  logic                             entry_usable,
    input  logic          [      CONF_W-1:0] entry_conf,
    input  logic          [     RECIP_W-1:0] entry_recip,
    input  dof_flow_t                        entry_flow,
    input  logic          [     LEVEL_W-1:0] entry_level,
    input  logic                             entry_reference_ok,
    output logic                             update_valid,
    output dof_update_t                      update
);

  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned NORM_TOP = 14;
  localparam int unsigned PRODUCT_W = 48;
  // the product is taken 9 bits further left so that exponents up to +8 become
  // right shifts too
  localparam int unsigned LEFT_ROOM = 9;
  localparam int unsigned WIDE_W = PRODUCT_W + LEFT_ROOM;
  localparam int unsigned STEP_W = 17;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned RSHIFT_W = 6;
  localparam int unsigned STAGES = 11;

  // valid chain, one bit per stage
  logic [STAGES:1] stage_valid;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic               valid;
    logic [CONF_W-1:0]  conf;
    dof_flow_t flow;
    logic [LEVEL_W-1:0] level;
  } context_t;

  // operands, each held only as far as its last use
  logic [NORM_W-1:0] s1_a;
  logic signed [NORM_W-1:0] s1_b;
  logic [NORM_W-1:0] s1_c;
  logic [SHIFT_BIAS_W-1:0] s1_shift_bias;
  logic [RECIP_W-1:0] s1_recip;
  logic [NORM_W-1:0] s2_a;
  logic signed [NORM_W-1:0] s2_b;
  logic [NORM_W-1:0] s2_c;
  logic [SHIFT_BIAS_W-1:0] s2_shift_bias;
  logic [RECIP_W-1:0] s2_recip;
  logic [NORM_W-1:0] s3_a;
  logic signed [NORM_W-1:0] s3_b;
  logic [NORM_W-1:0] s3_c;
  logic [SHIFT_BIAS_W-1:0] s3_shift_bias;
  logic [RECIP_W-1:0] s3_recip;
  logic [NORM_W-1:0] s4_a;
  logic signed [NORM_W-1:0] s4_b;
  logic [NORM_W-1:0] s4_c;
  logic [RECIP_W-1:0] s4_recip;
  logic [RECIP_W-1:0] s5_recip;
  logic [RECIP_W-1:0] s6_recip;

  always_ff @(posedge clk) begin
    if (mismatch_valid) begin
      s1_a <= entry_a;
      s1_b <= entry_b;
      s1_c <= entry_c;
      s1_shift_bias <= entry_shift_bias;
      s1_recip <= entry_recip;
    end
    if (stage_valid[1]) begin
      s2_a <= s1_a;
      s2_b <= s1_b;
      s2_c <= s1_c;
      s2_shift_bias <= s1_shift_bias;
      s2_recip <= s1_recip;
    end
    if (stage_valid[2]) begin
      s3_a <= s2_a;
      s3_b <= s2_b;
      s3_c <= s2_c;
      s3_shift_bias <= s2_shift_bias;
      s3_recip <= s2_recip;
    end
    if (stage_valid[3]) begin
      s4_a <= s3_a;
      s4_b <= s3_b;
      s4_c <= s3_c;
      s4_recip <= s3_recip;
    end
    if (stage_valid[4]) s5_recip <= s4_recip;
    if (stage_valid[5]) s6_recip <= s5_recip;
  end

  function automatic logic [SHIFT_W-1:0] leading_one(logic [31:0] value);
    logic [SHIFT_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) index = SHIFT_W'(bit_index);
    end
    return index;
  endfunction


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], mismatch_valid};
    end
  end

  // 1: capture
  context_t s1_ctx;
  logic signed [B_W-1:0] s1_bx;
  logic signed [B_W-1:0] s1_by;

  always_ff @(posedge clk) begin
    if (mismatch_valid) begin
      s1_ctx.ctx <= mismatch.ctx;
      s1_ctx.valid <= entry_usable && entry_reference_ok;
      s1_ctx.conf <= entry_conf;
      s1_ctx.flow <= entry_flow;
      s1_ctx.level <= entry_level;
      s1_bx <= mismatch.bx;
      s1_by <= mismatch.by;
    end
  end

  // 2: magnitudes
  context_t s2_ctx;
  logic signed [B_W-1:0] s2_bx;
  logic signed [B_W-1:0] s2_by;
  logic [B_W-1:0] s2_abs_x;
  logic [B_W-1:0] s2_abs_y;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      s2_ctx <= s1_ctx;
      s2_bx <= s1_bx;
      s2_by <= s1_by;
      s2_abs_x <= s1_bx[B_W-1] ? B_W'(-s1_bx) : B_W'(s1_bx);
      s2_abs_y <= s1_by[B_W-1] ? B_W'(-s1_by) : B_W'(s1_by);
    end
  end

  // 3: block exponent of b
  context_t s3_ctx;
  logic signed [B_W-1:0] s3_bx;
  logic signed [B_W-1:0] s3_by;
  logic [SHIFT_W-1:0] s3_shift_b;
  logic [SHIFT_W-1:0] s2_top;

  assign s2_top = leading_one(s2_abs_x | s2_abs_y);

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      s3_ctx <= s2_ctx;
      s3_bx <= s2_bx;
      s3_by <= s2_by;
      s3_shift_b <= (s2_top > SHIFT_W'(NORM_TOP)) ? s2_top - SHIFT_W'(NORM_TOP) : '0;
    end
  end

  // 4: normalized b and product shift
  context_t s4_ctx;
  logic signed [NORM_W-1:0] s4_bxn;
  logic signed [NORM_W-1:0] s4_byn;
  logic [RSHIFT_W-1:0] s4_rshift;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      s4_ctx <= s3_ctx;
      s4_bxn <= NORM_W'(s3_bx >>> s3_shift_b);
      s4_byn <= NORM_W'(s3_by >>> s3_shift_b);
      s4_rshift <= RSHIFT_W'(s3_shift_bias - SHIFT_BIAS_W'(s3_shift_b));
    end
  end

  // 5: numerator products
  context_t s5_ctx;
  logic [RSHIFT_W-1:0] s5_rshift;
  logic signed [2*NORM_W-1:0] s5_c_bx;
  logic signed [2*NORM_W-1:0] s5_b_by;
  logic signed [2*NORM_W-1:0] s5_a_by;
  logic signed [2*NORM_W-1:0] s5_b_bx;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      s5_ctx <= s4_ctx;
      s5_rshift <= s4_rshift;
      s5_c_bx <= signed'(s4_c) * s4_bxn;
      s5_b_by <= s4_b * s4_byn;
      s5_a_by <= signed'(s4_a) * s4_byn;
      s5_b_bx <= s4_b * s4_bxn;
    end
  end

  // 6: numerators
  context_t s6_ctx;
  logic [RSHIFT_W-1:0] s6_rshift;
  logic signed [2*NORM_W-1:0] s6_nu;
  logic signed [2*NORM_W-1:0] s6_nv;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      s6_ctx <= s5_ctx;
      s6_rshift <= s5_rshift;
      s6_nu <= s5_c_bx - s5_b_by;
      s6_nv <= s5_a_by - s5_b_bx;
    end
  end

  // 7: partial products with the reciprocal
  // The high halves are signed and the reciprocal unsigned, one mixed-sign
  // 16x16 multiplier cell each (written as 17x17 signed).
  context_t s7_ctx;
  logic [RSHIFT_W-1:0] s7_rshift;
  logic [2*NORM_W-1:0] s7_u_low;
  logic signed [2*NORM_W-1:0] s7_u_high;
  logic [2*NORM_W-1:0] s7_v_low;
  logic signed [2*NORM_W-1:0] s7_v_high;
  logic signed [NORM_W:0] s6_recip_signed;

  assign s6_recip_signed = signed'({1'b0, s6_recip});

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      s7_ctx <= s6_ctx;
      s7_rshift <= s6_rshift;
      s7_u_low <= s6_nu[NORM_W-1:0] * s6_recip;
      s7_v_low <= s6_nv[NORM_W-1:0] * s6_recip;
      s7_u_high <= signed'({s6_nu[2*NORM_W-1], s6_nu[2*NORM_W-1:NORM_W]}) * s6_recip_signed;
      s7_v_high <= signed'({s6_nv[2*NORM_W-1], s6_nv[2*NORM_W-1:NORM_W]}) * s6_recip_signed;
    end
  end

  // 8: full products, 48 bits
  context_t s8_ctx;
  logic [RSHIFT_W-1:0] s8_rshift;
  logic signed [PRODUCT_W-1:0] s8_u;
  logic signed [PRODUCT_W-1:0] s8_v;
  logic signed [PRODUCT_W-NORM_W-1:0] s7_u_upper;
  logic signed [PRODUCT_W-NORM_W-1:0] s7_v_upper;

  assign s7_u_upper = (PRODUCT_W - NORM_W)'(s7_u_high) +
      (PRODUCT_W - NORM_W)'(s7_u_low[2*NORM_W-1:NORM_W]);
  assign s7_v_upper = (PRODUCT_W - NORM_W)'(s7_v_high) +
      (PRODUCT_W - NORM_W)'(s7_v_low[2*NORM_W-1:NORM_W]);

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      s8_ctx <= s7_ctx;
      s8_rshift <= s7_rshift;
      s8_u <= {s7_u_upper, s7_u_low[NORM_W-1:0]};
      s8_v <= {s7_v_upper, s7_v_low[NORM_W-1:0]};
    end
  end

  // 9: scale, one bit finer than the step
  context_t s9_ctx;
  logic signed [WIDE_W-1:0] s9_u;
  logic signed [WIDE_W-1:0] s9_v;
  logic signed [WIDE_W-1:0] s8_u_wide;
  logic signed [WIDE_W-1:0] s8_v_wide;

  assign s8_u_wide = {s8_u, LEFT_ROOM'(0)};
  assign s8_v_wide = {s8_v, LEFT_ROOM'(0)};

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      s9_ctx <= s8_ctx;
      s9_u   <= s8_u_wide >>> s8_rshift;
      s9_v   <= s8_v_wide >>> s8_rshift;
    end
  end

  // 10: saturate the step
  // Saturating to 17 bits leaves the clamped result exact, because the
  // flow and its clamp stay below 2^13.
  context_t s10_ctx;
  logic signed [STEP_W-1:0] s10_u;
  logic signed [STEP_W-1:0] s10_v;

  function automatic logic signed [STEP_W-1:0] saturate(logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] high;
    logic signed [WIDE_W-1:0] low;
    high = WIDE_W'((1 << (STEP_W - 1)) - 1);
    low  = -WIDE_W'(1 << (STEP_W - 1));
    if (value > high) return STEP_W'(high);
    if (value < low) return STEP_W'(low);
    return value[STEP_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      s10_ctx <= s9_ctx;
      s10_u   <= saturate(s9_u);
      s10_v   <= saturate(s9_v);
    end
  end

  // 11: rounded update, d + (q + 1) >>> 1 = (2d + 1 + q) >>> 1
  context_t s11_ctx;
  logic signed [SUM_W-1:0] s11_x;
  logic signed [SUM_W-1:0] s11_y;
  logic signed [SUM_W:0] s10_x_twice;
  logic signed [SUM_W:0] s10_y_twice;

  assign s10_x_twice = (SUM_W + 1)'(signed'({s10_ctx.flow.x, 1'b1})) + (SUM_W + 1)'(s10_u);
  assign s10_y_twice = (SUM_W + 1)'(signed'({s10_ctx.flow.y, 1'b1})) + (SUM_W + 1)'(s10_v);

  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      s11_ctx <= s10_ctx;
      s11_x   <= SUM_W'(s10_x_twice >>> 1);
      s11_y   <= SUM_W'(s10_y_twice >>> 1);
    end
  end

  // 12: level clamp and output
  logic signed [SUM_W-1:0] clamp_x;
  logic signed [SUM_W-1:0] clamp_y;
  logic signed [FLOW_X_W-1:0] s11_new_x;
  logic signed [FLOW_Y_W-1:0] s11_new_y;

  assign clamp_x = SUM_W'(CLAMP_X0 >> s11_ctx.level);
  assign clamp_y = SUM_W'(CLAMP_Y0 >> s11_ctx.level);

  always_comb begin
    if (s11_x > clamp_x) s11_new_x = FLOW_X_W'(clamp_x);
    else if (s11_x < -clamp_x) s11_new_x = FLOW_X_W'(-clamp_x);
    else s11_new_x = FLOW_X_W'(s11_x);
    if (s11_y > clamp_y) s11_new_y = FLOW_Y_W'(clamp_y);
    else if (s11_y < -clamp_y) s11_new_y = FLOW_Y_W'(-clamp_y);
    else s11_new_y = FLOW_Y_W'(s11_y);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= stage_valid[11];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      update.ctx   <= s11_ctx.ctx;
      update.valid <= s11_ctx.valid;
      if (s11_ctx.valid) begin
        update.flow.x <= s11_new_x;
        update.flow.y <= s11_new_y;
        update.conf   <= s11_ctx.conf;
      end else begin
        update.flow <= s11_ctx.flow;
        update.conf <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [LEVEL_W-1:0] update_level;
  logic signed [SUM_W-1:0] update_clamp_x;
  logic signed [SUM_W-1:0] update_clamp_y;

  always_ff @(posedge clk) begin
    if (stage_valid[11]) update_level <= s11_ctx.level;
  end

  assign update_clamp_x = SUM_W'(CLAMP_X0 >> update_level);
  assign update_clamp_y = SUM_W'(CLAMP_Y0 >> update_level);

  a_update_inside_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |->
      (SUM_W'(update.flow.x) <= update_clamp_x) && (SUM_W'(update.flow.x) >= -update_clamp_x) &&
      (SUM_W'(update.flow.y) <= update_clamp_y) && (SUM_W'(update.flow.y) >= -update_clamp_y));

  // the reciprocal reaches 2^14 for a normalized determinant close to 2^31
  a_recip_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[6] && s6_ctx.valid |-> s6_recip >= RECIP_W'(1 << 14)
      && s6_recip <= RECIP_W'(1 << 15))
  else $error("reciprocal %0d outside 2^14 to 2^15", s6_recip);
`endif

endmodule
