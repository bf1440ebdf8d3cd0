module tb_queue #(
    parameter int unsigned DEPTH = 5,
    parameter int unsigned WIDTH = 16,
    parameter bit SKID = 1'b0,
    parameter bit EXPECT_RAM = 1'b0,
    parameter bit FLUSH = 1'b0,
    parameter int unsigned PHASE_CYCLES = 1500,
    parameter int unsigned PHASES = 16
);

  typedef struct packed {logic [WIDTH-1:0] value;} payload_t;

  localparam int unsigned CAPACITY = SKID ? 2 : DEPTH;
  localparam int unsigned COUNT_W = $clog2(CAPACITY + 1);
  localparam int unsigned WATCHDOG_CYCLES = PHASES * PHASE_CYCLES + 8 * CAPACITY + 10000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  payload_t in_data;
  logic out_valid;
  logic out_ready;
  payload_t out_data;
  logic [COUNT_W-1:0] count;
  logic flush;
  int unsigned flush_percent;
  int unsigned flushes;

  payload_t expected[$];
  int unsigned errors;
  int unsigned cycle;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned transfers;
  int unsigned window_transfers;
  bit checking;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  if (SKID) begin : g_skid
    dof_skid #(
        .payload_t(payload_t)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = COUNT_W'(expected.size());
  end else if (FLUSH) begin : g_flush
    dof_fifo_flop #(
        .DEPTH    (DEPTH),
        .payload_t(payload_t)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_fifo
    dof_fifo #(
        .DEPTH    (DEPTH),
        .payload_t(payload_t)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    // the large shape must land in the RAM-backed FIFO
    if (EXPECT_RAM) begin : g_ram_shape
      initial $display("ram fifo, %0d words per bank", dut.g_ram.u_fifo.BANK_WORDS);
    end
  end

  // scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n && checking) begin
      if (32'(count) != expected.size()) begin
        errors++;
        $error("count %0d, scoreboard holds %0d", count, expected.size());
      end
      if (out_valid && out_ready && !flush) begin
        transfers++;
        window_transfers++;
        if (expected.size() == 0) begin
          errors++;
          $error("output %h from an empty queue", out_data);
        end else if (out_data != expected[0]) begin
          errors++;
          $error("output %h, expected %h", out_data, expected[0]);
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
      end
      // a flush takes neither this cycle's pop nor its push
      if (flush) begin
        flushes++;
        expected.delete();
      end else if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

  // stimulus
  task automatic step();
    logic accepted;
    @(posedge clk);
    accepted = in_valid && in_ready;
    #1;
    if (!in_valid || accepted) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = payload_t'({$urandom, $urandom, $urandom, $urandom});
    end
    out_ready = ($urandom_range(99) < out_percent);
    flush = FLUSH && ($urandom_range(999) < flush_percent);
  endtask

  task automatic apply_reset();
    #3;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    flush = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    expected.delete();
    if (out_valid || (!SKID && count != '0)) begin
      errors++;
      $error("state left after reset: out_valid %b count %0d", out_valid, count);
    end
    rst_n = 1'b1;
  endtask

  task automatic fill_to_capacity();
    int unsigned accepted;
    accepted  = 0;
    out_ready = 1'b0;
    in_valid  = 1'b1;
    in_data   = payload_t'({$urandom, $urandom, $urandom, $urandom});
    repeat (CAPACITY + 8) begin
      @(posedge clk);
      if (in_valid && in_ready) begin
        accepted++;
      end
      #1;
      if (accepted == CAPACITY) begin
        in_valid = 1'b0;
      end else if (in_ready) begin
        in_data = payload_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end
    if (accepted != CAPACITY || in_ready) begin
      errors++;
      $error("accepted %0d of capacity %0d, in_ready %b", accepted, CAPACITY, in_ready);
    end
  endtask

  initial begin
    int unsigned rates[4] = '{10, 50, 90, 100};
    errors        = 0;
    cycle         = 0;
    transfers     = 0;
    checking      = 1'b0;
    rst_n         = 1'b0;
    in_valid      = 1'b0;
    out_ready     = 1'b0;
    in_data       = '0;
    flush         = 1'b0;
    flushes       = 0;
    flush_percent = 0;
    repeat (4) @(posedge clk);
    #2;
    rst_n    = 1'b1;
    checking = 1'b1;

    fill_to_capacity();
    out_percent = 100;
    in_percent  = 0;
    repeat (CAPACITY + 8) step();

    // flush from full, then at random in the second half of the phases
    if (FLUSH) begin
      fill_to_capacity();
      #1 flush = 1'b1;
      @(posedge clk);
      #1 flush = 1'b0;
      if (count != '0 || out_valid || !in_ready) begin
        errors++;
        $error("flush left count %0d, out_valid %b, in_ready %b", count, out_valid, in_ready);
      end
    end

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      in_percent = rates[phase%4];
      out_percent = rates[(phase/4)%4];
      flush_percent = (phase >= PHASES / 2) ? 5 : 0;
      if (phase == PHASES / 2) begin
        apply_reset();
      end
      repeat (PHASE_CYCLES - 200) step();
      window_transfers = 0;
      repeat (200) step();

      // full rate both sides must give a transfer every cycle
      if (in_percent == 100 && out_percent == 100 && flush_percent == 0 && CAPACITY >= 2
          && window_transfers != 200) begin
        errors++;
        $error("%0d transfers in 200 cycles at full rate", window_transfers);
      end
    end

    in_percent = 0;
    out_percent = 100;
    flush_percent = 0;
    repeat (CAPACITY + 8) step();
    if (FLUSH && flushes < PHASES) begin
      errors++;
      $error("only %0d flushes", flushes);
    end
    if (expected.size() != 0) begin
      errors++;
      $error("%0d entries never came out", expected.size());
    end

    $display("%0d transfers, %0d errors", transfers, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
