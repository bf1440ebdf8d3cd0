module dof_formal_axi_split_rules
  import dof_pkg::*;
#(
    parameter int unsigned BEATS = 16
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                rest_valid,
    input logic                                rest_empty,
    input logic          [                1:0] count,
    input logic                                write_ptr,
    input logic                                read_ptr,
    input logic          [1:0][AXI_ADDR_W-1:0] addr,
    input logic          [1:0][ AXI_LEN_W-1:0] len,
    input logic          [                1:0] queue_count,
    input logic                                queue_write_ptr,
    input logic                                queue_read_ptr,
    input logic          [                1:0] queue_empty
);

  logic [1:0] entry_fits;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      logic [0:0] position;
      position = 1'(index) - read_ptr;
      entry_fits[index] = 32'(position) >= 32'(count) || 32'(len[index]) < BEATS
          && 32'(addr[index][11:4]) % BEATS + 32'(len[index]) < BEATS;
    end
  end

  logic [1:0] request_sized;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      logic [0:0] position;
      position = 1'(index) - queue_read_ptr;
      request_sized[index] = 32'(position) >= 32'(queue_count) || !queue_empty[index];
    end
  end

  i_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= 2'd2 && (queue_count == 2'd1) == (queue_write_ptr != queue_read_ptr));
  i_queue_sized :
  assert property (@(posedge clk) disable iff (!rst_n) &request_sized);
  i_rest_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !rest_valid || !rest_empty);
  i_offer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= 2'd2 && (count == 2'd1) == (write_ptr != read_ptr));
  i_offer_fits :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_fits);

endmodule
