module dof_band_fill #(
    parameter int unsigned DEPTH = 4,
    parameter type payload_t = logic [7:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   push,
    input  payload_t               push_data,
    input  logic     [        1:0] pop,
    output payload_t               head,
    output payload_t               second,
    output logic     [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  payload_t               entry       [DEPTH];
  logic     [INDEX_W-1:0] read_index;
  logic     [INDEX_W-1:0] write_index;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index, int unsigned amount);
    int unsigned next;
    next = 32'(index) + amount;
    return INDEX_W'((next >= DEPTH) ? next - DEPTH : next);
  endfunction

  // The head and the word behind it are held in registers, taken after this
  // cycle's pops with a bypass for this cycle's push, so no read pointer mux
  // lies ahead of the store request.
  logic [INDEX_W-1:0] next_read;
  logic [INDEX_W-1:0] next_second;

  assign next_read   = step(read_index, 32'(pop));
  assign next_second = step(read_index, 32'(pop) + 1);

  always_ff @(posedge clk) begin
    head   <= (push && write_index == next_read) ? push_data : entry[next_read];
    second <= (push && write_index == next_second) ? push_data : entry[next_second];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else if (flush) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else begin
      read_index <= step(read_index, 32'(pop));
      if (push) begin
        write_index <= step(write_index, 1);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_index] <= push_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !flush |-> 32'(count) < DEPTH || pop != 0)
  else $error("fill buffer overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pop) <= 32'(count))
  else $error("fill buffer underflow");
`endif

endmodule
