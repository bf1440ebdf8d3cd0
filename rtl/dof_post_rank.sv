module dof_post_rank #(
    parameter  int unsigned VALUE_W = 13,
    parameter  int unsigned INPUTS  = 9,
    localparam int unsigned RANK_W  = $clog2(INPUTS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic        [ INPUTS-1:0]              present,
    input  logic signed [ INPUTS-1:0][VALUE_W-1:0] values,
    output logic signed [VALUE_W-1:0]              median
);

  localparam int unsigned KEY_W = VALUE_W + 1;
  localparam int unsigned COUNT_W = $clog2(INPUTS + 1);

  typedef logic [KEY_W-1:0] key_t;

  // An absent input sorts above every present one, and the sign bit is
  // flipped so that an unsigned compare orders signed values.
  function automatic key_t key_of(logic present_input, logic [VALUE_W-1:0] value);
    return {!present_input, !value[VALUE_W-1], value[VALUE_W-2:0]};
  endfunction

  // pairwise order, lower index first on a tie
  logic        [INPUTS-1:0][ INPUTS-1:0] ordered;
  logic signed [INPUTS-1:0][VALUE_W-1:0] compared_values;
  logic        [RANK_W-1:0]              target;

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned index = 0; index < INPUTS; index++) begin
      count = count + COUNT_W'(present[index]);
    end
    target <= RANK_W'((count - (count != '0)) >> 1);

    for (int unsigned first = 0; first < INPUTS; first++) begin
      for (int unsigned second = 0; second < INPUTS; second++) begin
        if (first < second) begin
          ordered[first][second] <= key_of(present[first], values[first]) <=
              key_of(present[second], values[second]);
        end else begin
          ordered[first][second] <= 1'b0;
        end
      end
    end
    compared_values <= values;
  end

  // rank of each input, matched against the lower median's position
  logic        [INPUTS-1:0]              selected;
  logic signed [INPUTS-1:0][VALUE_W-1:0] ranked_values;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < INPUTS; index++) begin
      logic [RANK_W-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < INPUTS; other++) begin
        if (other < index) begin
          rank = rank + RANK_W'(ordered[other][index]);
        end else if (other > index) begin
          rank = rank + RANK_W'(!ordered[index][other]);
        end
      end
      selected[index] <= rank == target;
    end
    ranked_values <= compared_values;
  end

  // one-hot select
  always_ff @(posedge clk) begin
    logic [VALUE_W-1:0] picked;
    picked = '0;
    for (int unsigned index = 0; index < INPUTS; index++) begin
      picked = picked | (ranked_values[index] & {VALUE_W{selected[index]}});
    end
    median <= picked;
  end

`ifndef SYNTHESIS
  a_one_rank_selected :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(selected) |-> $onehot(selected));
`endif

endmodule
