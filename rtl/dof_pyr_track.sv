module dof_pyr_track #(
    parameter int unsigned DEPTH = 16,
    parameter type payload_t = logic [7:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  payload_t               in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output payload_t               out_data,
    output logic     [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  payload_t               entry       [DEPTH];
  logic     [INDEX_W-1:0] read_index;
  logic     [INDEX_W-1:0] write_index;
  logic                   push;
  logic                   pop;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (32'(index) + 1 == DEPTH) ? '0 : index + 1'b1;
  endfunction

  assign in_ready = 32'(count) < DEPTH;
  assign out_valid = count != '0;
  assign out_data = entry[read_index];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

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
      if (pop) begin
        read_index <= step(read_index);
      end
      if (push) begin
        write_index <= step(write_index);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_index] <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !flush |-> in_ready)
  else $error("row tracker overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready && !flush |-> out_valid)
  else $error("row tracker popped while empty");
`endif

endmodule
