module dof_fifo_flop #(
    parameter int unsigned DEPTH = 4,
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  payload_t entries[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic in_fire;
  logic out_fire;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready  = count != COUNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;

  // read mux over the written entries only, as DEPTH need not be a power of two
  always_comb begin
    out_data = entries[0];
    for (int unsigned index = 1; index < DEPTH; index++) begin
      if (read_ptr == PTR_W'(index)) begin
        out_data = entries[index];
      end
    end
  end

  // pointers and count; a flush empties the queue and drops this cycle's push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (in_fire) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (out_fire) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (in_fire != out_fire) begin
        count <= in_fire ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !flush) begin
      entries[write_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

  a_in_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready && !flush |=> in_valid && $stable(
      in_data
  ));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0);

  a_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == '0 || 32'(count) == DEPTH |-> write_ptr == read_ptr);
`endif

endmodule
