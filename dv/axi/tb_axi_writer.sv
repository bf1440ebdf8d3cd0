`timescale 1ns / 1ps

module tb_axi_writer
  import dof_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned                  SEED_OFFSET = 1,
    parameter logic        [AXI_ADDR_W-1:0] BASE        = 40'h12_3400_0000,
    parameter int unsigned                  PIXEL_BYTES = 2,
    parameter int unsigned                  LEVELS      = MAX_LEVELS
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           run,
    input  logic           stop,
    input  int unsigned    phase,
    input  int unsigned    rows_per_phase,
    output logic           req_valid,
    input  logic           req_ready,
    output dof_row_write_t req,
    output logic           beat_valid,
    input  logic           beat_ready,
    output dof_beat_t      beat,
    output logic           finished
);

  localparam logic [AXI_ADDR_W-1:0] PHASE_STRIDE = 40'h01_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LEVEL_STRIDE = 40'h00_0100_0000;

  tb_request_t rows[$];
  logic [7:0] expected[logic [AXI_ADDR_W-1:0]];
  int unsigned last_sent[MAX_LEVELS];
  int unsigned seed;
  int unsigned max_gap;
  int unsigned full_rows;
  int unsigned max_width;
  int unsigned errors;
  tb_random random;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("client_gap=%d", max_gap)) max_gap = 3;
    if (!$value$plusargs("full_rows=%d", full_rows)) full_rows = 0;
    errors = 0;

    // widest row the request can describe, unless every width is wanted
    max_width = MAX_WIDTH;
    if (full_rows == 0 && MAX_WIDTH * PIXEL_BYTES >= (1 << ROW_BYTES_W)) begin
      max_width = ((1 << ROW_BYTES_W) - 1) / PIXEL_BYTES;
    end
    random = new(seed * 104729 + SEED_OFFSET);
    for (int level = 0; level < MAX_LEVELS; level++) last_sent[level] = 0;
  end

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) value[32*word+:32] = random.next();
    return value;
  endfunction

  // transfers are driven at the falling edge, and ready is sampled once it
  // has settled, ahead of the rising edge that completes the handshake
  task automatic gap();
    int unsigned cycles;
    cycles = random.percent(50) ? 0 : random.range(0, max_gap);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send_request(dof_row_write_t value, output bit ok);
    bit taken;
    req = value;
    req_valid = 1'b1;
    do begin
      #0.5;
      taken = req_ready;
      @(negedge clk);
    end while (rst_n && !taken);
    req_valid = 1'b0;
    ok = rst_n;
  endtask

  task automatic send_beat(dof_beat_t value, output bit ok);
    bit taken;
    beat = value;
    beat_valid = 1'b1;
    do begin
      #0.5;
      taken = beat_ready;
      @(negedge clk);
    end while (rst_n && !taken);
    beat_valid = 1'b0;
    ok = rst_n;
  endtask

  task automatic drive_phase();
    int unsigned width[MAX_LEVELS];
    int unsigned pitch[MAX_LEVELS];
    int unsigned next_row[MAX_LEVELS];
    int unsigned bytes;
    int unsigned level;
    bit ok;
    dof_row_write_t value;
    dof_beat_t data;
    tb_request_t entry;

    // geometry of this phase
    width[0] = random.percent(20) ? random.range(1, 40) : random.range(16, max_width);
    if (random.percent(20) || full_rows != 0) width[0] = max_width;
    for (int index = 1; index < MAX_LEVELS; index++) width[index] = (width[index-1] + 1) / 2;
    for (int index = 0; index < MAX_LEVELS; index++) begin
      pitch[index] = (width[index] * PIXEL_BYTES + 63) / 64 * 64 + 64 * random.range(0, 2);
      next_row[index] = 0;
    end

    for (int count = 0; count < int'(rows_per_phase); count++) begin
      if (stop || !rst_n) break;
      level = random.range(0, LEVELS - 1);
      bytes = width[level] * PIXEL_BYTES;
      if (bytes >= (1 << ROW_BYTES_W)) begin
        errors++;
        $error("writer: a row of %0d bytes does not fit the request's byte count", bytes);
      end
      value.addr = BASE + PHASE_STRIDE * AXI_ADDR_W'(phase) + LEVEL_STRIDE * AXI_ADDR_W'(level)
          + AXI_ADDR_W'(next_row[level] * pitch[level]);
      value.bytes = ROW_BYTES_W'(bytes);
      value.level = LEVEL_W'(level);
      value.row = Y_W'(next_row[level]);
      next_row[level]++;

      if (count != 0) gap();
      send_request(value, ok);
      if (!ok) break;
      entry.addr  = value.addr;
      entry.bytes = value.bytes;
      entry.level = value.level;
      entry.row   = value.row;
      entry.phase = phase;
      rows.push_back(entry);

      for (int unsigned offset = 0; offset < bytes; offset += BEAT_BYTES) begin
        data.data = random_data();
        data.last = offset + BEAT_BYTES >= bytes;
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          if (offset + lane < bytes) expected[value.addr+offset+lane] = data.data[8*lane+:8];
        end
        gap();
        send_beat(data, ok);
        if (!ok) break;
        if (data.last) last_sent[level]++;
      end
      if (!ok) break;
    end
  endtask

  initial begin
    req_valid = 1'b0;
    req = '0;
    beat_valid = 1'b0;
    beat = '0;
    finished = 1'b0;
    forever begin
      @(negedge clk iff run);
      finished = 1'b0;
      drive_phase();
      finished = 1'b1;
      @(negedge clk iff !run);
    end
  end

endmodule
