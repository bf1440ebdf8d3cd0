module dof_fifo_ram #(
    parameter int unsigned DEPTH = 2048,
    parameter type payload_t = logic [7:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  payload_t               in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output payload_t               out_data,
    output logic     [COUNT_W-1:0] count
);

  // entries alternate between two one-port banks, so reads and writes each
  // visit a bank at most every other cycle. A write that meets a read of its
  // bank waits one cycle in the pending register, and the next read is then
  // bound for the other bank.
  localparam int unsigned WIDTH = $bits(payload_t);
  localparam int unsigned BANK_WORDS = (DEPTH + 1) / 2;
  localparam int unsigned RING = 2 * BANK_WORDS;
  localparam int unsigned PTR_W = $clog2(RING);
  localparam int unsigned BANK_ADDR_W = PTR_W - 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(RING - 1);

  // a three-entry queue covers the read latency and one read in flight
  // without a path from out_ready to the banks
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic [COUNT_W-1:0] stored;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic in_fire;
  logic out_fire;
  logic read_go;
  logic write_bank;
  logic read_bank;
  logic write_blocked;

  logic pending_valid;
  logic pending_bank;
  logic [BANK_ADDR_W-1:0] pending_addr;
  payload_t pending_data;

  logic inflight;
  logic inflight_bank;
  logic queue_ready;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [1:0][WIDTH-1:0] bank_rdata;
  payload_t queue_in_data;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready = count != COUNT_W'(DEPTH);
  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign write_bank = write_ptr[0];
  assign read_bank = read_ptr[0];
  assign read_go = (stored != '0) && (32'(queue_count) + 32'(inflight) < QUEUE_DEPTH);
  assign write_blocked = in_fire && read_go && (read_bank == write_bank);

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count         <= '0;
      stored        <= '0;
      write_ptr     <= '0;
      read_ptr      <= '0;
      pending_valid <= 1'b0;
      pending_bank  <= 1'b0;
      inflight      <= 1'b0;
      inflight_bank <= 1'b0;
    end else begin
      if (in_fire != out_fire) begin
        count <= in_fire ? count + 1'b1 : count - 1'b1;
      end
      if (in_fire != read_go) begin
        stored <= in_fire ? stored + 1'b1 : stored - 1'b1;
      end
      if (in_fire) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (read_go) begin
        read_ptr <= next_ptr(read_ptr);
      end
      pending_valid <= write_blocked;
      if (write_blocked) begin
        pending_bank <= write_bank;
      end
      inflight <= read_go;
      if (read_go) begin
        inflight_bank <= read_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_blocked) begin
      pending_addr <= write_ptr[PTR_W-1:1];
      pending_data <= in_data;
    end
  end

  // banks: read, then pending write, then new write
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_read;
    logic bank_pending;
    logic bank_direct;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [WIDTH-1:0] bank_wdata;

    assign bank_read = read_go && (read_bank == 1'(bank));
    assign bank_pending = pending_valid && (pending_bank == 1'(bank));
    assign bank_direct = in_fire && (write_bank == 1'(bank)) && !bank_read;
    assign bank_addr = bank_read ? read_ptr[PTR_W-1:1] :
        bank_pending ? pending_addr : write_ptr[PTR_W-1:1];
    assign bank_wdata = bank_pending ? pending_data : in_data;

    dof_ram #(
        .WORDS(BANK_WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(bank_read || bank_pending || bank_direct),
        .write (!bank_read),
        .addr  (bank_addr),
        .wdata (bank_wdata),
        .rdata (bank_rdata[bank])
    );

`ifndef SYNTHESIS
    a_one_write_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_pending && bank_direct));

    a_pending_not_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_pending && bank_read));
`endif
  end

  // output queue
  assign queue_in_data = payload_t'(bank_rdata[inflight_bank]);

  dof_fifo_flop #(
      .DEPTH    (QUEUE_DEPTH),
      .payload_t(payload_t)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (inflight),
      .in_ready (queue_ready),
      .in_data  (queue_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (queue_count)
  );

`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  a_stored_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= count);

  a_queue_takes_read :
  assert property (@(posedge clk) disable iff (!rst_n) inflight |-> queue_ready);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_in_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  initial begin
    a_two_words_per_bank : assert (BANK_WORDS >= 2);
  end
`endif

endmodule
