module tb;
  import dof_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n;
  logic [2:0] done;
  int unsigned errors[3];
  int unsigned seed;

  tb_line_store_env #(
      .KIND       (STORE_I),
      .STORE_PIX_W(PIX_W),
      .PORTS      (2),
      .CYCLES     (CYCLES),
      .SEED_OFFSET(1)
  ) i_store (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_line_store_env #(
      .KIND       (STORE_J),
      .STORE_PIX_W(PIX_W),
      .PORTS      (1),
      .CYCLES     (CYCLES),
      .SEED_OFFSET(2)
  ) j_store (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_line_store_env #(
      .KIND       (STORE_GRAD),
      .STORE_PIX_W(2 * GRAD_W),
      .PORTS      (3),
      .CYCLES     (CYCLES),
      .SEED_OFFSET(3)
  ) grad_store (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // reset once in the middle of random traffic
    wait (i_store.random_cycles == CYCLES / 2);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    wait (&done);
    repeat (4) @(posedge clk);
    if (errors[0] + errors[1] + errors[2] != 0) $error("line store test failed");
    else $display("line store test passed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

endmodule
