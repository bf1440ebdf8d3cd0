module dof_warp_tree #(
    parameter  int unsigned INPUTS = 44,
    parameter  int unsigned IN_W   = 26,
    localparam int unsigned LEVELS = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned OUT_W  = IN_W + LEVELS
) (
    input  logic                               clk,
    input  logic        [INPUTS-1:0][IN_W-1:0] terms,
    output logic signed [ OUT_W-1:0]           total
);

  /* verilator coverage_off */  // constant function, evaluated at elaboration
  function automatic int unsigned level_terms(int unsigned level);
    int unsigned count;
    count = INPUTS;
    for (int unsigned index = 0; index < level; index++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction
  /* verilator coverage_on */

  // node[level][term] at the output width, each level registered at its own width
  logic signed [OUT_W-1:0] node[LEVELS+1][INPUTS];

  for (genvar term = 0; term < INPUTS; term++) begin : g_terms
    assign node[0][term] = OUT_W'($signed(terms[term]));
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = level_terms(level);
    localparam int unsigned PREVIOUS = level_terms(level - 1);
    localparam int unsigned SUM_W = IN_W + level;

    for (genvar term = 0; term < INPUTS; term++) begin : g_term
      if (term < COUNT) begin : g_sum
        logic signed [SUM_W-1:0] sum;

        // an odd term is carried to the next level unchanged
        if (2 * term + 1 < PREVIOUS) begin : g_add
          always_ff @(posedge clk) begin
            sum <= SUM_W'(node[level-1][2*term]) + SUM_W'(node[level-1][2*term+1]);
          end
        end else begin : g_carry
          always_ff @(posedge clk) begin
            sum <= SUM_W'(node[level-1][2*term]);
          end
        end

        assign node[level][term] = OUT_W'(sum);
      end else begin : g_unused
        assign node[level][term] = '0;
      end
    end
  end

  assign total = node[LEVELS][0];

endmodule
