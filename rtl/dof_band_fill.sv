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

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = (DEPTH + 1) / 2;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);

  // Words alternate between two queues, so the head and the word behind it
  // are the heads of the two queues and two can leave in one cycle.
  logic write_bank;
  logic read_bank;
  logic [BANKS-1:0] bank_push;
  logic [BANKS-1:0] bank_pop;
  logic [BANKS-1:0] bank_ready;
  logic [BANKS-1:0] bank_valid;
  payload_t [BANKS-1:0] bank_head;
  logic [BANKS-1:0][BANK_COUNT_W-1:0] bank_count;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_push[bank] = push && write_bank == 1'(bank);
      bank_pop[bank]  = pop == 2'd2 || pop == 2'd1 && read_bank == 1'(bank);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    dof_fifo_flop #(
        .DEPTH    (BANK_DEPTH),
        .payload_t(payload_t)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (bank_push[bank]),
        .in_ready (bank_ready[bank]),
        .in_data  (push_data),
        .out_valid(bank_valid[bank]),
        .out_ready(bank_pop[bank]),
        .out_data (bank_head[bank]),
        .count    (bank_count[bank])
    );
  end

  assign head   = bank_head[read_bank];
  assign second = bank_head[!read_bank];
  assign count  = COUNT_W'(bank_count[0]) + COUNT_W'(bank_count[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else if (flush) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      write_bank <= write_bank ^ push;
      read_bank  <= read_bank ^ (pop == 2'd1);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !flush |-> 32'(count) < DEPTH && bank_ready[write_bank])
  else $error("fill buffer overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> 32'(pop) <= 32'(count))
  else $error("fill buffer underflow");

  a_banks_balanced :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_count[read_bank] == bank_count[!read_bank]
      || bank_count[read_bank] == bank_count[!read_bank] + 1'b1)
  else $error("fill buffer banks out of step");

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> bank_valid[read_bank])
  else $error("fill buffer head missing");
`endif

endmodule
