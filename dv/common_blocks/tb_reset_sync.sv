module tb_reset_sync #(
    parameter int unsigned STAGES = 3,
    parameter int unsigned PULSES = 400
);

  localparam int unsigned PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = PULSES * 40 + 100;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  logic port_enable;
  logic reset_warning;
  logic warning_expected;
  logic port_expected;

  logic history[$];
  int unsigned errors;
  int unsigned cycle;
  int unsigned edges_checked;
  int unsigned warnings_seen;
  time last_edge;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  dof_reset_sync #(
      .STAGES(STAGES)
  ) dut (
      .clk          (clk),
      .rst_n_in     (rst_n_in),
      .rst_n_out    (rst_n_out),
      .port_enable  (port_enable),
      .reset_warning(reset_warning)
  );

  // the output equals the pin as sampled STAGES edges before
  always @(posedge clk) begin
    cycle <= cycle + 1;
    last_edge = $time;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (history.size() == STAGES) begin
      edges_checked++;
      if (rst_n_out !== history[0]) begin
        errors++;
        $error("rst_n_out %b, pin %0d edges before was %b", rst_n_out, STAGES, history[0]);
      end

      // warned while a low sample is on its way to the output, past the first stage
      warning_expected = 1'b0;
      for (int unsigned stage = 1; stage + 1 < STAGES; stage++) begin
        if (!history[stage]) warning_expected = history[0];
      end
      if (reset_warning !== warning_expected) begin
        errors++;
        $error("reset_warning %b, expected %b", reset_warning, warning_expected);
      end
      if (reset_warning) warnings_seen++;
      void'(history.pop_front());
    end
    history.push_back(rst_n_in);
  end

  // the outputs move only on a clock edge
  always @(rst_n_out or reset_warning) begin
    if ($time != last_edge && $time != 0) begin
      errors++;
      $error("rst_n_out or reset_warning moved at %0t, off the clock edge at %0t", $time,
             last_edge);
    end
  end

  // Ports close at the second edge that samples the pin low, ahead of
  // rst_n_out, and stay closed until the release is through. The newest
  // sample sits in the first stage and must not move them.
  always @(posedge clk) begin
    #1;
    if (history.size() == STAGES) begin
      port_expected = 1'b1;
      for (int unsigned index = 0; index + 1 < STAGES; index++) begin
        port_expected &= history[index];
      end
      if (port_enable !== port_expected) begin
        errors++;
        $error("port_enable %b, expected %b from the %0d pin samples before the last", port_enable,
               port_expected, STAGES - 1);
      end
      if (!rst_n_out && port_enable) begin
        errors++;
        $error("port open while rst_n_out is low");
      end
    end
  end

  always @(port_enable) begin
    if ($time != last_edge && $time != 0) begin
      errors++;
      $error("port_enable moved at %0t, off the clock edge at %0t", $time, last_edge);
    end
  end

  task automatic wait_off_edge(input int unsigned delay);
    if (($time + delay) % PERIOD == PERIOD / 2) begin
      delay++;
    end
    #(delay);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    edges_checked = 0;
    warnings_seen = 0;
    last_edge = 0;
    rst_n_in = 1'b0;
    #(PERIOD * (STAGES + 1) + 3);

    // pin edges at any phase of the clock but on it, where the sample is a race
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      rst_n_in = 1'b1;
      wait_off_edge($urandom_range(PERIOD * 12, 1));
      rst_n_in = 1'b0;
      wait_off_edge($urandom_range(PERIOD * 8, PERIOD * STAGES + 1));
    end
    rst_n_in = 1'b1;
    #(PERIOD * (STAGES + 2));

    $display("%0d edges checked, %0d warnings, %0d errors", edges_checked, warnings_seen, errors);
    if (errors == 0 && rst_n_out && port_enable && !reset_warning && warnings_seen != 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
