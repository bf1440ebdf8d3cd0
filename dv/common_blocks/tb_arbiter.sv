module tb_arbiter #(
    parameter int unsigned N = 5,
    parameter bit LOCK = 1'b0,
    parameter int unsigned PHASE_CYCLES = 2000,
    parameter int unsigned PHASES = 12
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WATCHDOG_CYCLES = (PHASES + 2) * PHASE_CYCLES;

  typedef struct packed {
    logic [7:0]  source;
    logic [15:0] serial;
  } payload_t;

  logic clk;
  logic rst_n;
  logic [N-1:0] in_valid;
  logic [N-1:0] in_ready;
  payload_t [N-1:0] in_data;
  logic [N-1:0] in_last;
  logic out_valid;
  logic out_ready;
  payload_t out_data;
  logic [INDEX_W-1:0] out_index;

  int unsigned errors;
  int unsigned cycle;
  int unsigned request_percent;
  int unsigned ready_percent;
  int unsigned grants[N];
  int unsigned passed_over[N];
  int unsigned previous_index;
  bit previous_valid;
  bit in_burst;
  int unsigned burst_owner;
  logic [15:0] next_serial[N];
  int unsigned burst_left[N];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dof_arbiter #(
      .N        (N),
      .payload_t(payload_t),
      .LOCK     (LOCK)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_index(out_index)
  );

  // checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n && out_valid && out_ready) begin
      if (!in_valid[out_index] || in_ready != (N'(1) << out_index)) begin
        errors++;
        $error("grant %0d: valid %b ready %b", out_index, in_valid, in_ready);
      end
      if (out_data != in_data[out_index] || 32'(out_data.source) != 32'(out_index)) begin
        errors++;
        $error("grant %0d carries %h", out_index, out_data);
      end
      if (in_burst && 32'(out_index) != burst_owner) begin
        errors++;
        $error("grant %0d inside a burst of %0d", out_index, burst_owner);
      end
      grants[out_index]++;

      // a waiting requester is passed over at most N-1 times per grant
      if (!LOCK || in_last[out_index]) begin
        for (int unsigned index = 0; index < N; index++) begin
          if (32'(out_index) == index) begin
            passed_over[index] = 0;
          end else if (in_valid[index]) begin
            passed_over[index]++;
            if (passed_over[index] > N - 1) begin
              errors++;
              $error("requester %0d passed over %0d times", index, passed_over[index]);
            end
          end
        end
      end

      // with every requester asking, grants go round in order
      if (&in_valid && request_percent == 100 && previous_valid && !in_burst &&
          32'(out_index) != (previous_index + 1) % N) begin
        errors++;
        $error("grant %0d after %0d with every requester asking", out_index, previous_index);
      end
      if (!LOCK || in_last[out_index]) begin
        previous_index = out_index;
        previous_valid = 1'b1;
      end
      in_burst = LOCK && !in_last[out_index];
      burst_owner = out_index;
    end
  end

  // requesters
  task automatic step();
    logic [N-1:0] accepted;
    @(posedge clk);
    accepted = in_valid & in_ready;
    #1;
    for (int unsigned index = 0; index < N; index++) begin
      if (accepted[index]) begin
        next_serial[index]++;
        burst_left[index] = (burst_left[index] == 0) ? $urandom_range(3) : burst_left[index] - 1;
      end
      if (!in_valid[index] || accepted[index]) begin
        in_valid[index] = ($urandom_range(99) < request_percent);
        in_data[index].source = 8'(index);
        in_data[index].serial = next_serial[index];
        in_last[index] = (burst_left[index] == 0);
      end
    end
    out_ready = ($urandom_range(99) < ready_percent);
  endtask

  initial begin
    int unsigned rates[4] = '{100, 30, 70, 100};
    errors = 0;
    cycle = 0;
    previous_valid = 1'b0;
    in_burst = 1'b0;
    rst_n = 1'b0;
    in_valid = '0;
    in_last = '1;
    in_data = '0;
    out_ready = 1'b0;
    for (int unsigned index = 0; index < N; index++) begin
      grants[index] = 0;
      passed_over[index] = 0;
      next_serial[index] = '0;
      burst_left[index] = 0;
    end
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      request_percent = rates[phase%4];
      ready_percent   = rates[(phase/4)%4];
      repeat (PHASE_CYCLES) step();
    end

    for (int unsigned index = 0; index < N; index++) begin
      $display("requester %0d: %0d grants", index, grants[index]);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
