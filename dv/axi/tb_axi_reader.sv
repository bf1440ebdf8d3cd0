`timescale 1ns / 1ps

module tb_axi_reader
  import dof_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned                  SEED_OFFSET = 3,
    parameter logic        [AXI_ADDR_W-1:0] BASE        = 40'h80_0000_0000,
    parameter bit                           BAND        = 1'b1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          run,
    input  logic          stop,
    input  int unsigned   phase,
    input  int unsigned   requests_per_phase,
    output logic          req_valid,
    input  logic          req_ready,
    output dof_read_req_t req,
    input  logic          rsp_valid,
    output logic          rsp_ready,
    input  dof_read_rsp_t rsp,
    input  dof_row_done_t rsp_tag,
    output logic          finished
);

  localparam logic [AXI_ADDR_W-1:0] PHASE_STRIDE = 40'h01_0000_0000;

  tb_request_t pending[$];
  int unsigned beat_index;
  int unsigned completed;
  int unsigned page_crossings;
  int unsigned errors;
  int unsigned seed;
  int unsigned max_gap;
  int unsigned stall;
  tb_random random;
  tb_random ready_random;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("client_gap=%d", max_gap)) max_gap = 3;
    if (!$value$plusargs("client_stall=%d", stall)) stall = 20;
    random = new(seed * 15485863 + SEED_OFFSET);
    ready_random = new(seed * 32452843 + SEED_OFFSET);
    beat_index = 0;
    completed = 0;
    page_crossings = 0;
    errors = 0;
  end

  function automatic void fail(string message);
    errors++;
    $error("%s reader: %s", BAND ? "band" : "source", message);
  endfunction

  // responses that will never come after an abort or a reset
  function automatic void forget();
    pending.delete();
    beat_index = 0;
  endfunction

  // response checks, ahead of the rising edge that takes the beat
  always @(negedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      if (pending.size() == 0) begin
        fail("response with no request outstanding");
      end else begin
        tb_request_t head;
        int unsigned beats;
        head  = pending[0];
        beats = (32'(head.bytes) + ROW_ALIGN - 1) / ROW_ALIGN * (ROW_ALIGN / BEAT_BYTES);
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          logic [AXI_ADDR_W-1:0] addr;
          addr = head.addr + AXI_ADDR_W'(beat_index * BEAT_BYTES + lane);
          if (rsp.data[8*lane+:8] !== background(addr)) begin
            fail($sformatf(
                 "data at %h is %h, expected %h", addr, rsp.data[8*lane+:8], background(addr)));
            break;
          end
        end
        if (rsp_tag.level !== head.level || rsp_tag.row !== head.row) begin
          fail($sformatf(
               "tag %0d/%0d, expected %0d/%0d", rsp_tag.level, rsp_tag.row, head.level, head.row));
        end
        if (rsp.last !== (beat_index + 1 == beats)) begin
          fail($sformatf("last %0d on beat %0d of %0d", rsp.last, beat_index, beats));
        end
        beat_index++;
        if (beat_index == beats) begin
          void'(pending.pop_front());
          beat_index = 0;
          completed++;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_ready <= 1'b0;
    else rsp_ready <= !ready_random.percent(stall);
  end

  task automatic gap();
    int unsigned cycles;
    cycles = random.percent(50) ? 0 : random.range(0, max_gap);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drive_phase();
    dof_read_req_t value;
    tb_request_t entry;
    int unsigned bytes;
    bit taken;
    for (int count = 0; count < int'(requests_per_phase); count++) begin
      if (stop || !rst_n) break;
      bytes = BAND ? BAND_BURST_BYTES : 2 * random.range(1, MAX_WIDTH);
      value.addr = BASE + PHASE_STRIDE * AXI_ADDR_W'(phase) +
          AXI_ADDR_W'(64 * random.range(0, 1 << 16));
      value.bytes = ROW_BYTES_W'(bytes);
      value.level = LEVEL_W'(random.range(0, MAX_LEVELS - 1));
      value.row = Y_W'(random.range(0, MAX_HEIGHT));
      if (count != 0) gap();
      req = value;
      req_valid = 1'b1;
      do begin
        #0.5;
        taken = req_ready;
        @(negedge clk);
      end while (rst_n && !taken);
      req_valid = 1'b0;
      if (!rst_n) break;
      entry.addr  = value.addr;
      entry.bytes = value.bytes;
      entry.level = value.level;
      entry.row   = value.row;
      entry.phase = phase;
      pending.push_back(entry);
      if ((value.addr & 40'hfff) + AXI_ADDR_W'(bytes) > 40'h1000) page_crossings++;
    end
  endtask

  initial begin
    req_valid = 1'b0;
    req = '0;
    finished = 1'b0;
    forever begin
      @(negedge clk iff run);
      finished = 1'b0;
      drive_phase();
      while (pending.size() != 0 && !stop && rst_n) @(negedge clk);
      finished = 1'b1;
      @(negedge clk iff !run);
    end
  end

endmodule
