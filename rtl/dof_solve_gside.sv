module dof_solve_gside
  import dof_pkg::*;
#(
    parameter int unsigned DIVIDERS = 11,
    localparam int unsigned NORM_W = 16,
    localparam int unsigned RECIP_W = 16,
    localparam int unsigned SHIFT_BIAS_W = 7
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           abort,
    input  logic        [      CONF_W-1:0] conf_threshold,
    input  logic                           tensor_valid,
    input  dof_tensor_t                    tensor,
    output logic                           divider_available,
    output logic                           field_write,
    output logic        [       CTX_W-1:0] field_ctx,
    output logic        [      NORM_W-1:0] field_a,
    output logic signed [      NORM_W-1:0] field_b,
    output logic        [      NORM_W-1:0] field_c,
    output logic        [SHIFT_BIAS_W-1:0] field_shift_bias,
    output logic                           field_usable,
    output logic        [      CONF_W-1:0] field_conf,
    output logic                           recip_write,
    output logic        [       CTX_W-1:0] recip_ctx,
    output logic        [     RECIP_W-1:0] recip
);

  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DIVISOR_W = 31;
  localparam int unsigned NORM_TOP = 14;
  localparam int unsigned DN_TOP = 30;
  // b-side right shift of the product is bias - sb, bias = 47 + sG - sd
  localparam int unsigned SHIFT_BIAS = 47;
  localparam int unsigned DIV_IDX_W = $clog2(DIVIDERS);

  // divider tokens
  // A tensor takes the next divider in turn when it is accepted and owns it
  // until its reciprocal is written, so a divider is never restarted while a
  // quotient is pending, whatever the spacing of the tensors.
  logic [DIV_IDX_W-1:0] next_divider;
  logic [ DIVIDERS-1:0] divider_owned;
  logic [ DIVIDERS-1:0] divider_done;

  always_comb begin
    divider_available = 1'b0;
    for (int index = 0; index < DIVIDERS; index++) begin
      if (next_divider == DIV_IDX_W'(index)) divider_available = !divider_owned[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_divider  <= '0;
      divider_owned <= '0;
    end else if (abort) begin
      next_divider  <= '0;
      divider_owned <= '0;
    end else begin
      for (int index = 0; index < DIVIDERS; index++) begin
        if (tensor_valid && next_divider == DIV_IDX_W'(index)) begin
          divider_owned[index] <= 1'b1;
        end else if (divider_done[index]) begin
          divider_owned[index] <= 1'b0;
        end
      end
      if (tensor_valid) begin
        next_divider <= (next_divider == DIV_IDX_W'(DIVIDERS - 1)) ? '0 : next_divider + 1'b1;
      end
    end
  end

  function automatic logic [SHIFT_W-1:0] leading_one(logic [31:0] value);
    logic [SHIFT_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) index = SHIFT_W'(bit_index);
    end
    return index;
  endfunction

  // input capture
  logic a_valid;
  logic [G_W-1:0] a_gxx;
  logic signed [G_W-1:0] a_gxy;
  logic [G_W-1:0] a_gyy;
  logic [CONF_W-1:0] a_conf;
  logic [CTX_W-1:0] a_ctx;
  logic [DIV_IDX_W-1:0] a_divider;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= tensor_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (tensor_valid) begin
      a_gxx <= tensor.gxx;
      a_gxy <= tensor.gxy;
      a_gyy <= tensor.gyy;
      a_conf <= tensor.conf;
      a_ctx <= tensor.ctx;
      a_divider <= next_divider;
    end
  end

  // block exponent
  logic b_valid;
  logic [G_W-1:0] b_gxx;
  logic signed [G_W-1:0] b_gxy;
  logic [G_W-1:0] b_gyy;
  logic [CONF_W-1:0] b_conf;
  logic [CTX_W-1:0] b_ctx;
  logic [DIV_IDX_W-1:0] b_divider;
  logic [SHIFT_W-1:0] b_shift_g;
  logic [SHIFT_W-1:0] a_top;

  assign a_top = leading_one(a_gxx | a_gyy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_gxx <= a_gxx;
      b_gxy <= a_gxy;
      b_gyy <= a_gyy;
      b_conf <= a_conf;
      b_ctx <= a_ctx;
      b_divider <= a_divider;
      b_shift_g <= (a_top > SHIFT_W'(NORM_TOP)) ? a_top - SHIFT_W'(NORM_TOP) : '0;
    end
  end

  // normalized tensor
  logic c_valid;
  logic [NORM_W-1:0] c_a;
  logic signed [NORM_W-1:0] c_b;
  logic [NORM_W-1:0] c_c;
  logic [CONF_W-1:0] c_conf;
  logic [CTX_W-1:0] c_ctx;
  logic [DIV_IDX_W-1:0] c_divider;
  logic [SHIFT_W-1:0] c_shift_g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_a <= NORM_W'(b_gxx >> b_shift_g);
      c_c <= NORM_W'(b_gyy >> b_shift_g);
      c_b <= NORM_W'(b_gxy >>> b_shift_g);
      c_conf <= b_conf;
      c_ctx <= b_ctx;
      c_divider <= b_divider;
      c_shift_g <= b_shift_g;
    end
  end

  // determinant products
  logic d_valid;
  logic [NORM_W-1:0] d_a;
  logic signed [NORM_W-1:0] d_b;
  logic [NORM_W-1:0] d_c;
  logic [CONF_W-1:0] d_conf;
  logic [CTX_W-1:0] d_ctx;
  logic [DIV_IDX_W-1:0] d_divider;
  logic [SHIFT_W-1:0] d_shift_g;
  logic [2*NORM_W-1:0] d_ac;
  logic signed [2*NORM_W-1:0] d_bb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      d_ac <= c_a * c_c;
      d_bb <= c_b * c_b;
      d_a <= c_a;
      d_b <= c_b;
      d_c <= c_c;
      d_conf <= c_conf;
      d_ctx <= c_ctx;
      d_divider <= c_divider;
      d_shift_g <= c_shift_g;
    end
  end

  // determinant
  logic e_valid;
  logic [NORM_W-1:0] e_a;
  logic signed [NORM_W-1:0] e_b;
  logic [NORM_W-1:0] e_c;
  logic [CONF_W-1:0] e_conf;
  logic [CTX_W-1:0] e_ctx;
  logic [DIV_IDX_W-1:0] e_divider;
  logic [SHIFT_W-1:0] e_shift_g;
  logic signed [2*NORM_W-1:0] e_det;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= d_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid) begin
      e_det <= signed'(d_ac) - d_bb;
      e_a <= d_a;
      e_b <= d_b;
      e_c <= d_c;
      e_conf <= d_conf;
      e_ctx <= d_ctx;
      e_divider <= d_divider;
      e_shift_g <= d_shift_g;
    end
  end

  // normalization of the determinant
  logic f_valid;
  logic [NORM_W-1:0] f_a;
  logic signed [NORM_W-1:0] f_b;
  logic [NORM_W-1:0] f_c;
  logic [CONF_W-1:0] f_conf;
  logic [CTX_W-1:0] f_ctx;
  logic [DIV_IDX_W-1:0] f_divider;
  logic [SHIFT_BIAS_W-1:0] f_shift_bias;
  logic [DIVISOR_W-1:0] f_det;
  logic [SHIFT_W-1:0] f_shift_d;
  logic f_usable;
  logic e_singular;
  logic [SHIFT_W-1:0] e_shift_d;
  logic [CONF_W-1:0] threshold;

  assign e_singular = e_det <= 0;
  assign e_shift_d  = SHIFT_W'(DN_TOP) - leading_one(e_det);
  // a confidence of 0 always marks an invalid pixel, whatever the threshold
  assign threshold  = (conf_threshold == '0) ? CONF_W'(1) : conf_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= e_valid && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid) begin
      f_a <= e_a;
      f_b <= e_b;
      f_c <= e_c;
      f_conf <= e_conf;
      f_ctx <= e_ctx;
      f_divider <= e_divider;
      f_usable <= !e_singular && (e_conf >= threshold);
      if (e_singular) begin
        f_det <= DIVISOR_W'(1);
        f_shift_d <= SHIFT_W'(DN_TOP);
        f_shift_bias <= SHIFT_BIAS_W'(SHIFT_BIAS + 32'(e_shift_g)) - SHIFT_BIAS_W'(DN_TOP);
      end else begin
        f_det <= e_det[DIVISOR_W-1:0];
        f_shift_d <= e_shift_d;
        f_shift_bias <= SHIFT_BIAS_W'(SHIFT_BIAS + 32'(e_shift_g)) - SHIFT_BIAS_W'(e_shift_d);
      end
    end
  end

  // context fields and divider start
  logic [DIVISOR_W-1:0] f_divisor;

  assign f_divisor = f_det << f_shift_d;

  assign field_write = f_valid && !abort;
  assign field_ctx = f_ctx;
  assign field_a = f_a;
  assign field_b = f_b;
  assign field_c = f_c;
  assign field_shift_bias = f_shift_bias;
  assign field_usable = f_usable;
  assign field_conf = f_conf;

  // divider bank
  logic [DIVIDERS-1:0] divider_start;
  logic [DIVIDERS-1:0] divider_busy;
  logic [DIVIDERS-1:0] divider_result;
  logic [DIVIDERS-1:0][RECIP_W-1:0] divider_quotient;
  logic [DIVIDERS-1:0][CTX_W-1:0] divider_ctx;

  for (genvar index = 0; index < DIVIDERS; index++) begin : g_divider
    assign divider_start[index] = field_write && f_divider == DIV_IDX_W'(index);

    dof_solve_divider u_divider (
        .clk         (clk),
        .rst_n       (rst_n),
        .abort       (abort),
        .start       (divider_start[index]),
        .divisor     (f_divisor),
        .start_ctx   (f_ctx),
        .busy        (divider_busy[index]),
        .done        (divider_done[index]),
        .result_valid(divider_result[index]),
        .quotient    (divider_quotient[index]),
        .done_ctx    (divider_ctx[index])
    );
  end

  always_comb begin
    recip_write = 1'b0;
    recip_ctx = '0;
    recip = '0;
    for (int index = 0; index < DIVIDERS; index++) begin
      if (divider_result[index] && !abort) begin
        recip_write = 1'b1;
        recip_ctx = divider_ctx[index];
        recip = divider_quotient[index];
      end
    end
  end

`ifndef SYNTHESIS
  a_empty_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> !a_valid && !b_valid && !c_valid && !d_valid && !e_valid && !f_valid
      && divider_busy == '0);

  a_no_write_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !field_write && !recip_write);

  a_tensor_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tensor_valid |=> !tensor_valid);

  a_one_divider_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(divider_done));

  a_one_divider_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(divider_result));

  a_accept_with_token :
  assert property (@(posedge clk) disable iff (!rst_n) tensor_valid |-> divider_available);

  a_start_owned_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (divider_start & ~(divider_owned & ~divider_busy)) == '0);

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (divider_done & ~divider_owned) == '0);

  a_next_divider_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(next_divider) < DIVIDERS);

  a_tensor_range :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid |-> !a_gxx[G_W-1] && !a_gyy[G_W-1]);
`endif

endmodule
