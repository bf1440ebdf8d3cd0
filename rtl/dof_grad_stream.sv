module dof_grad_stream #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned WIDTH   = 192,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [  WIDTH-1:0] next,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] entries[DEPTH];
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] next_index;
  logic [INDEX_W-1:0] write_index;

  function automatic logic [INDEX_W-1:0] advance(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // the pointers never pass DEPTH - 1, but with DEPTH not a power of two the
  // spare codes must still read a defined value for synthesis
  assign next_index = advance(read_index);
  assign head = (32'(read_index) < DEPTH) ? entries[read_index] : '0;
  assign next = (32'(next_index) < DEPTH) ? entries[next_index] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else if (clear) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else begin
      if (push) write_index <= advance(write_index);
      if (pop) read_index <= next_index;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entries[write_index] <= push_data;
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH) || pop);

  a_idle_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !push && !pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  a_read_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(read_index) < DEPTH);

  a_write_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(write_index) < DEPTH);
`endif

endmodule
