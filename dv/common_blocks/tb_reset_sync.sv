module tb_reset_sync #(
    parameter int unsigned STAGES = 3,
    parameter int unsigned PULSES = 400,
    parameter int unsigned STOPS  = 40
);

  localparam int unsigned PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = (PULSES + STOPS) * 40 + 100;

  logic clk;
  logic clock_on;
  logic rst_n_in;
  logic rst_n_out;
  logic port_enable;

  int unsigned high_edges;
  int unsigned errors;
  int unsigned cycle;
  int unsigned releases;
  int unsigned releases_expected;
  int unsigned falls;
  int unsigned stopped_falls;
  time last_edge;
  time last_pin_fall;

  // the clock stops low
  initial begin
    clk = 1'b0;
    forever begin
      #(PERIOD / 2);
      if (clock_on || clk) clk = ~clk;
    end
  end

  dof_reset_sync #(
      .STAGES(STAGES)
  ) dut (
      .clk             (clk),
      .rst_n_in        (rst_n_in),
      .rst_n_out       (rst_n_out),
      .port_enable     (port_enable),
      .port_enable_next()
  );

  function automatic void fail(string message);
    errors++;
    $error("%s at %0t", message, $time);
  endfunction

  // reference: released once STAGES edges in a row have sampled the pin high
  always @(posedge clk) begin
    cycle++;
    last_edge = $time;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n_in === 1'b1) begin
      if (high_edges < STAGES) begin
        high_edges++;
        if (high_edges == STAGES) releases_expected++;
      end
    end else begin
      high_edges = 0;
    end
    #1;
    if (rst_n_out !== (high_edges >= STAGES)) begin
      fail($sformatf("rst_n_out %b after %0d edges sampled the pin high", rst_n_out, high_edges));
    end
    if (port_enable !== rst_n_out) fail("port_enable differs from rst_n_out");
  end

  // assertion follows the pin at once, with or without the clock
  always @(negedge rst_n_in) begin
    high_edges = 0;
    last_pin_fall = $time;
    falls++;
    if (!clock_on) stopped_falls++;
    #1;
    if (rst_n_out !== 1'b0 || port_enable !== 1'b0) begin
      fail($sformatf("outputs %b%b one unit after the pin fell", rst_n_out, port_enable));
    end
  end

  // A change of an output is either the fall of the pin or a release at a
  // clock edge. Anything else is a glitch.
  always @(rst_n_out or port_enable) begin
    if ($time != 0) begin
      if (rst_n_out === 1'b1 || port_enable === 1'b1) begin
        if ($time != last_edge) fail("output rose off the clock edge");
        if (rst_n_in !== 1'b1) fail("output rose with the pin low");
        if (rst_n_out === 1'b1) releases++;
      end else if ($time != last_pin_fall) begin
        fail("output fell without a pin fall");
      end
    end
  end

  // the pin never moves on a clock edge or on the check one unit after it
  task automatic wait_off_edge(input int unsigned delay);
    #(delay);
    while ($time % PERIOD == 0 || $time % PERIOD == PERIOD / 2 || $time % PERIOD == PERIOD / 2 + 1)
      #1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    releases = 0;
    releases_expected = 0;
    falls = 0;
    stopped_falls = 0;
    high_edges = 0;
    last_edge = 0;
    last_pin_fall = 0;
    clock_on = 1'b1;

    // a falling edge, because a pin that starts low clears nothing until a clock edge
    rst_n_in = 1'b1;
    #1;
    rst_n_in = 1'b0;
    #(PERIOD * 2 + 2);
    if (rst_n_out !== 1'b0 || port_enable !== 1'b0) fail("outputs not low at power-up");

    // clock running, pulses from the shortest allowed, one period, upward
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      rst_n_in = 1'b1;
      wait_off_edge($urandom_range(PERIOD * 12, 1));
      rst_n_in = 1'b0;
      wait_off_edge((pulse % 4 == 0) ? PERIOD : $urandom_range(PERIOD * 8, PERIOD));
    end
    rst_n_in = 1'b1;
    #(PERIOD * (STAGES + 2));

    // clock stopped across the fall, and across the rise in every second run
    for (int unsigned stop = 0; stop < STOPS; stop++) begin
      if (rst_n_out !== 1'b1) fail("not released before a stopped-clock reset");
      wait_off_edge($urandom_range(PERIOD * 3, 1));
      clock_on = 1'b0;
      #(PERIOD * 2);
      rst_n_in = 1'b0;
      #(PERIOD * $urandom_range(3, 1));
      if (rst_n_out !== 1'b0) fail("reset lost while the clock is stopped");
      if (stop % 2 == 0) begin
        rst_n_in = 1'b1;
        #(PERIOD * 3);
        if (rst_n_out !== 1'b0) fail("released without a clock");
        clock_on = 1'b1;
      end else begin
        clock_on = 1'b1;
        wait_off_edge($urandom_range(PERIOD * 4, 1));
        rst_n_in = 1'b1;
      end
      #(PERIOD * (STAGES + 2));
    end

    $display(
        "%0d cycles, %0d pin falls (%0d with the clock stopped), %0d of %0d releases, %0d errors",
        cycle, falls, stopped_falls, releases, releases_expected, errors);
    if (errors == 0 && rst_n_out && port_enable && stopped_falls == STOPS
        && releases == releases_expected && releases > STOPS) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
