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

  // Words shift towards entry 0 as they leave, so the head and the word
  // behind it come straight from registers and no read mux lies ahead of the
  // store request. The first entry left free by the pops takes the push data
  // in every cycle, to keep the late push strobe off the data registers, and
  // holds a word only once the count covers it.
  payload_t [DEPTH-1:0] entries;
  logic [COUNT_W-1:0] remaining;

  assign remaining = count - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (COUNT_W'(index) < remaining) begin
        if (pop == 2'd1 && index + 1 < DEPTH) begin
          entries[index] <= entries[index+1];
        end else if (pop == 2'd2 && index + 2 < DEPTH) begin
          entries[index] <= entries[index+2];
        end
      end else if (COUNT_W'(index) == remaining) begin
        entries[index] <= push_data;
      end
    end
  end

  assign head   = entries[0];
  assign second = entries[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= '0;
    end else begin
      count <= remaining + COUNT_W'(push);
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_two_entries : assert (DEPTH >= 2);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !flush |-> 32'(count) < DEPTH)
  else $error("fill buffer overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> 32'(pop) <= 32'(count))
  else $error("fill buffer underflow");

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("fill buffer count out of range");

  a_head_shifts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && pop == 2'd1 && count >= 2 |=> head == $past(
      second
  ))
  else $error("fill buffer head did not take the second word");

  a_push_to_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && push && count == COUNT_W'(pop) |=> head == $past(
      push_data
  ))
  else $error("fill buffer push into an empty queue missed the head");
`endif

endmodule
