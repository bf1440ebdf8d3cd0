module dof_warp_bilinear
  import dof_pkg::*;
#(
    localparam int unsigned FRAC_W   = FLOW_FRAC,
    localparam int unsigned WEIGHT_W = FLOW_FRAC + 1
) (
    input  logic                                                clk,
    input  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] samples,
    input  logic [       FRAC_W-1:0]                            fx_early,
    input  logic [       FRAC_W-1:0]                            fy_early,
    output logic [    WARP_ROWS-1:0][ WIN_LANES-1:0][PIX_W-1:0] warped
);

  localparam int unsigned ONE = 1 << FLOW_FRAC;
  localparam int unsigned HORIZONTAL_W = PIX_W + FLOW_FRAC;
  localparam int unsigned VERTICAL_W = HORIZONTAL_W + FLOW_FRAC;
  localparam int unsigned ROUND_SHIFT = 2 * FLOW_FRAC;

  // Half of the rounding constant is added to every horizontal sum, so the
  // vertical blend yields Jsum + 2048 without a third operand.
  localparam int unsigned HALF_ROUND = 1 << (FLOW_FRAC - 1);

  logic [WEIGHT_W-1:0] x_left;
  logic [WEIGHT_W-1:0] x_right;
  logic [WEIGHT_W-1:0] y_top;
  logic [WEIGHT_W-1:0] y_bottom;

  // Weights are formed a cycle ahead of their products and registered, so the
  // subtract and the wide fan-out to the multipliers sit in a stage of their own.
  always_ff @(posedge clk) begin
    x_left   <= WEIGHT_W'(ONE) - WEIGHT_W'(fx_early);
    x_right  <= WEIGHT_W'(fx_early);
    y_top    <= WEIGHT_W'(ONE) - WEIGHT_W'(fy_early);
    y_bottom <= WEIGHT_W'(fy_early);
  end

  // horizontal products
  logic [WIN_READ_ROWS-1:0][WIN_LANES-1:0][HORIZONTAL_W-1:0] left_product;
  logic [WIN_READ_ROWS-1:0][WIN_LANES-1:0][HORIZONTAL_W-1:0] right_product;

  always_ff @(posedge clk) begin
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        left_product[row][lane]  <= HORIZONTAL_W'(x_left) * HORIZONTAL_W'(samples[row][lane]);
        right_product[row][lane] <= HORIZONTAL_W'(x_right) * HORIZONTAL_W'(samples[row][lane+1]);
      end
    end
  end

  // horizontal sums
  logic [WIN_READ_ROWS-1:0][WIN_LANES-1:0][HORIZONTAL_W-1:0] horizontal;

  always_ff @(posedge clk) begin
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        horizontal[row][lane] <= left_product[row][lane] + right_product[row][lane]
            + HORIZONTAL_W'(HALF_ROUND);
      end
    end
  end

  // vertical products
  logic [WARP_ROWS-1:0][WIN_LANES-1:0][VERTICAL_W-1:0] top_product;
  logic [WARP_ROWS-1:0][WIN_LANES-1:0][VERTICAL_W-1:0] bottom_product;

  always_ff @(posedge clk) begin
    for (int row = 0; row < WARP_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        top_product[row][lane]    <= VERTICAL_W'(y_top) * VERTICAL_W'(horizontal[row][lane]);
        bottom_product[row][lane] <= VERTICAL_W'(y_bottom) * VERTICAL_W'(horizontal[row+1][lane]);
      end
    end
  end

  // vertical sums, rounded
  always_ff @(posedge clk) begin
    for (int row = 0; row < WARP_ROWS; row++) begin
      for (int lane = 0; lane < WIN_LANES; lane++) begin
        logic [VERTICAL_W-1:0] total;
        total = top_product[row][lane] + bottom_product[row][lane];
        warped[row][lane] <= PIX_W'(total >> ROUND_SHIFT);
      end
    end
  end

endmodule
