module dof_grad_conf
  import dof_pkg::*;
  import dof_grad_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          sum_valid,
    input  dof_grad_sum_t sum,
    output logic          tensor_valid,
    output dof_tensor_t   tensor
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned DET_TOP_W = 6;
  localparam int unsigned TRACE_TOP_W = 5;
  localparam int unsigned FRACTION_W = 4;
  localparam int unsigned LOG_W = 11;
  localparam int unsigned STAGES = 10;
  localparam int unsigned CONF_MAX = 255;
  localparam int unsigned LOG_OFFSET = 512;

  // round(16 * log2(1 + f / 16)), half up, written by dv/grad/log_table.py
  localparam logic [15:0][3:0] LOG_TABLE = {
    4'd15,
    4'd15,
    4'd14,
    4'd13,
    4'd12,
    4'd11,
    4'd10,
    4'd9,
    4'd8,
    4'd7,
    4'd6,
    4'd5,
    4'd4,
    4'd3,
    4'd1,
    4'd0
  };

  logic [STAGES:1] stage_valid;
  dof_grad_sum_t stage_sum[STAGES:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], sum_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) stage_sum[1] <= sum;
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (stage_valid[stage-1]) stage_sum[stage] <= stage_sum[stage-1];
    end
  end

  // 1: magnitude of Gxy and the trace
  logic [G_W-1:0] s1_magnitude;
  logic [G_W-1:0] s1_trace;

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      s1_magnitude <= sum.gxy[G_W-1] ? G_W'(-sum.gxy) : G_W'(sum.gxy);
      s1_trace <= sum.gxx + sum.gyy;
    end
  end

  // 2: the seven 16 x 16 products of the halves, each as two 16 x 8 partial
  // products. A whole 16 x 16 product behind the fan-out of its operands does
  // not fit in one cycle at the slow corner.
  localparam int unsigned PRODUCTS = 7;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PARTIAL_W = HALF_W + BYTE_W;

  logic [HALF_W-1:0] x_low;
  logic [HALF_W-1:0] x_high;
  logic [HALF_W-1:0] y_low;
  logic [HALF_W-1:0] y_high;
  logic [HALF_W-1:0] z_low;
  logic [HALF_W-1:0] z_high;
  logic [PRODUCTS-1:0][HALF_W-1:0] multiplicand;
  logic [PRODUCTS-1:0][HALF_W-1:0] multiplier;
  logic [PRODUCTS-1:0][PARTIAL_W-1:0] s2_low;
  logic [PRODUCTS-1:0][PARTIAL_W-1:0] s2_high;
  logic [G_W-1:0] s2_trace;

  assign {x_high, x_low} = stage_sum[1].gxx;
  assign {y_high, y_low} = stage_sum[1].gyy;
  assign {z_high, z_low} = s1_magnitude;

  // products 0 to 6: p_ll, p_lh, p_hl, p_hh, q_ll, q_lh, q_hh
  assign multiplicand = {z_high, z_low, z_low, x_high, x_high, x_low, x_low};
  assign multiplier = {z_high, z_high, z_low, y_high, y_low, y_high, y_low};

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int product = 0; product < PRODUCTS; product++) begin
        s2_low[product] <= PARTIAL_W'(multiplicand[product]) *
            PARTIAL_W'(multiplier[product][BYTE_W-1:0]);
        s2_high[product] <= PARTIAL_W'(multiplicand[product]) *
            PARTIAL_W'(multiplier[product][HALF_W-1:BYTE_W]);
      end
      s2_trace <= s1_trace;
    end
  end

  // 3: whole products
  logic [PRODUCTS-1:0][2*HALF_W-1:0] s3_product;
  logic [2*HALF_W-1:0] s3_p_ll;
  logic [2*HALF_W-1:0] s3_p_lh;
  logic [2*HALF_W-1:0] s3_p_hl;
  logic [2*HALF_W-1:0] s3_p_hh;
  logic [2*HALF_W-1:0] s3_q_ll;
  logic [2*HALF_W-1:0] s3_q_lh;
  logic [2*HALF_W-1:0] s3_q_hh;
  logic [G_W-1:0] s3_trace;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int product = 0; product < PRODUCTS; product++) begin
        s3_product[product] <= (2 * HALF_W)'(s2_low[product]) +
            ((2 * HALF_W)'(s2_high[product]) << BYTE_W);
      end
      s3_trace <= s2_trace;
    end
  end

  assign {s3_q_hh, s3_q_lh, s3_q_ll, s3_p_hh, s3_p_hl, s3_p_lh, s3_p_ll} = s3_product;

  // 4: middle terms
  logic [2*HALF_W:0] s4_p_mid;
  logic [2*HALF_W:0] s4_q_mid;
  logic [2*HALF_W-1:0] s4_p_ll;
  logic [2*HALF_W-1:0] s4_p_hh;
  logic [2*HALF_W-1:0] s4_q_ll;
  logic [2*HALF_W-1:0] s4_q_hh;
  logic [G_W-1:0] s4_trace;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      s4_p_mid <= {1'b0, s3_p_lh} + {1'b0, s3_p_hl};
      s4_q_mid <= {s3_q_lh, 1'b0};
      s4_p_ll  <= s3_p_ll;
      s4_p_hh  <= s3_p_hh;
      s4_q_ll  <= s3_q_ll;
      s4_q_hh  <= s3_q_hh;
      s4_trace <= s3_trace;
    end
  end

  // 5: low and high halves of Gxx*Gyy and Gxy^2
  logic [2*HALF_W:0] s5_p_low;
  logic [2*HALF_W-1:0] s5_p_high;
  logic [2*HALF_W:0] s5_q_low;
  logic [2*HALF_W-1:0] s5_q_high;
  logic [G_W-1:0] s5_trace;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      s5_p_low  <= {1'b0, s4_p_ll} + {1'b0, s4_p_mid[HALF_W-1:0], HALF_W'(0)};
      s5_p_high <= s4_p_hh + (2 * HALF_W)'(s4_p_mid[2*HALF_W:HALF_W]);
      s5_q_low  <= {1'b0, s4_q_ll} + {1'b0, s4_q_mid[HALF_W-1:0], HALF_W'(0)};
      s5_q_high <= s4_q_hh + (2 * HALF_W)'(s4_q_mid[2*HALF_W:HALF_W]);
      s5_trace  <= s4_trace;
    end
  end

  // 6: carries into the high halves, low half of det
  logic [2*HALF_W-1:0] s6_p_high;
  logic [2*HALF_W-1:0] s6_q_high;
  logic [2*HALF_W:0] s6_det_low;
  logic [G_W-1:0] s6_trace;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      s6_p_high  <= s5_p_high + (2 * HALF_W)'(s5_p_low[2*HALF_W]);
      s6_q_high  <= s5_q_high + (2 * HALF_W)'(s5_q_low[2*HALF_W]);
      s6_det_low <= {1'b0, s5_p_low[2*HALF_W-1:0]} - {1'b0, s5_q_low[2*HALF_W-1:0]};
      s6_trace   <= s5_trace;
    end
  end

  // 7: high half of det, with the borrow
  logic [DET_W-1:0] s7_det;
  logic [  G_W-1:0] s7_trace;

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      s7_det <= {
        s6_p_high - s6_q_high - (2 * HALF_W)'(s6_det_low[2*HALF_W]), s6_det_low[2*HALF_W-1:0]
      };
      s7_trace <= s6_trace;
    end
  end

  // 8: leading ones
  function automatic logic [DET_TOP_W-1:0] leading_one(logic [DET_W-1:0] value);
    logic [DET_TOP_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < DET_W; bit_index++) begin
      if (value[bit_index]) index = DET_TOP_W'(bit_index);
    end
    return index;
  endfunction

  logic [DET_W-1:0] s8_det;
  logic [G_W-1:0] s8_trace;
  logic [DET_TOP_W-1:0] s8_det_top;
  logic [TRACE_TOP_W-1:0] s8_trace_top;
  logic s8_zero;

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      s8_det <= s7_det;
      s8_trace <= s7_trace;
      s8_det_top <= leading_one(s7_det);
      s8_trace_top <= TRACE_TOP_W'(leading_one(DET_W'(s7_trace)));
      s8_zero <= s7_det == '0 || s7_trace == '0;
    end
  end

  // 9: log compression, 16 * msb plus the table entry of the next four bits
  function automatic logic [FRACTION_W-1:0] fraction(logic [DET_W-1:0] value,
                                                     logic [DET_TOP_W-1:0] top);
    return FRACTION_W'({value, FRACTION_W'(0)} >> top);
  endfunction

  logic [LOG_W-1:0] s9_log_det;
  logic [LOG_W-1:0] s9_log_trace;
  logic s9_zero;

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      s9_log_det <= {s8_det_top, 4'd0} + LOG_W'(LOG_TABLE[fraction(s8_det, s8_det_top)]);
      s9_log_trace <= LOG_W'({s8_trace_top, 4'd0}) + LOG_W'(LOG_TABLE[fraction(
          DET_W'(s8_trace), DET_TOP_W'(s8_trace_top)
      )]);
      s9_zero <= s8_zero;
    end
  end

  // 10: confidence byte
  logic [CONF_W-1:0] s10_conf;
  logic signed [LOG_W+1:0] s9_offset;
  logic signed [LOG_W+1:0] s9_conf_wide;

  assign s9_offset = signed'((LOG_W + 2)'(s9_log_det)) - signed'((LOG_W + 2)'(s9_log_trace)) +
      signed'((LOG_W + 2)'(LOG_OFFSET));
  assign s9_conf_wide = (s9_offset >>> 2) + signed'((LOG_W + 2)'(1));

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      if (s9_zero) begin
        s10_conf <= '0;
      end else if (s9_conf_wide < signed'((LOG_W + 2)'(1))) begin
        s10_conf <= CONF_W'(1);
      end else if (s9_conf_wide > signed'((LOG_W + 2)'(CONF_MAX))) begin
        s10_conf <= CONF_W'(CONF_MAX);
      end else begin
        s10_conf <= CONF_W'(s9_conf_wide);
      end
    end
  end

  assign tensor_valid = stage_valid[STAGES];
  assign tensor = '{
          ctx: stage_sum[STAGES].ctx,
          gxx: stage_sum[STAGES].gxx,
          gxy: stage_sum[STAGES].gxy,
          gyy: stage_sum[STAGES].gyy,
          conf: s10_conf
      };

`ifndef SYNTHESIS
  a_det_non_negative :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[7] |-> !s7_det[DET_W-1]);
`endif

endmodule
