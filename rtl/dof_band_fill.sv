module dof_band_fill
  import dof_band_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter type payload_t = dof_band_fill_t,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic     [BAND_ENTRIES-1:0] release_entry,
    input  logic                        push,
    input  payload_t                    push_data,
    input  logic     [             1:0] pop,
    output payload_t                    head,
    output payload_t                    second,
    output logic     [     COUNT_W-1:0] count
);

  // Words shift towards entry 0 as they leave, so the head and the word
  // behind it come straight from registers and no read mux lies ahead of the
  // store request. The first entry left free by the pops takes the push data
  // in every cycle, to keep the late push strobe off the data registers, and
  // holds a word only once the count covers it.
  payload_t [DEPTH-1:0] entries;
  payload_t [DEPTH-1:0] kept;
  logic [COUNT_W-1:0] remaining;

  assign remaining = count - COUNT_W'(pop);

  // words of an entry dropped or retired in this cycle are no longer live
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      kept[index] = entries[index];
      kept[index].live = entries[index].live && !release_entry[entries[index].seq[0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (COUNT_W'(index) < remaining) begin
        if (pop == 2'd1 && index + 1 < DEPTH) begin
          entries[index] <= kept[index+1];
        end else if (pop == 2'd2 && index + 2 < DEPTH) begin
          entries[index] <= kept[index+2];
        end else begin
          entries[index].live <= kept[index].live;
        end
      end else if (COUNT_W'(index) == remaining) begin
        entries[index] <= push_data;
      end
    end
  end

  assign head   = kept[0];
  assign second = kept[1];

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

  a_push_live :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_data.live)
  else $error("dead word pushed into the fill buffer");

  a_head_shifts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && pop == 2'd1 && count >= 2 |=> entries[0] == $past(
      second
  ))
  else $error("fill buffer head did not take the second word");

  a_push_to_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && push && count == COUNT_W'(pop) |=> entries[0] == $past(
      push_data
  ))
  else $error("fill buffer push into an empty queue missed the head");
`endif

endmodule
