`timescale 1ns / 1ps

module tb;
  import dof_pkg::*;

  logic clk;
  logic rst_pin;
  logic presetn_pin;
  logic rst_n;
  logic presetn;
  logic engine_enable;
  logic apb_enable;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic start_request;
  logic start_accept;
  logic start_reject;
  logic start_taken;
  logic back_take;
  logic [FRAME_CNT_W-1:0] back_frame;
  dof_cfg_t cfg_front;
  dof_cfg_t cfg_back;
  dof_cmd_t cmd;
  logic front_busy;
  logic back_busy;
  logic pending;
  logic flow_row_done;
  logic frame_end_valid;
  dof_outcome_e frame_end_outcome;
  logic [FRAME_CNT_W-1:0] frame_end_number;
  dof_stream_events_t stream_events;
  logic axi_error_valid;
  logic [1:0] axi_error_count;
  dof_axi_error_t axi_error;
  logic stats_valid;
  logic [TILES-1:0][31:0] stats_tiles;
  logic irq_frame;
  logic irq_row;
  logic irq_error;

  int unsigned errors;
  longint unsigned cycle;
  int unsigned timeout;

  dof_reset_sync u_engine_reset (
      .clk        (clk),
      .rst_n_in   (rst_pin),
      .rst_n_out  (rst_n),
      .port_enable(engine_enable)
  );

  dof_reset_sync u_apb_reset (
      .clk        (clk),
      .rst_n_in   (presetn_pin),
      .rst_n_out  (presetn),
      .port_enable(apb_enable)
  );

  dof_csr u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_enable    (engine_enable),
      .presetn          (presetn),
      .apb_enable       (apb_enable),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .start_request    (start_request),
      .start_accept     (start_accept),
      .start_reject     (start_reject),
      .start_taken      (start_taken),
      .back_take        (back_take),
      .back_frame       (back_frame),
      .cfg_front        (cfg_front),
      .cfg_back         (cfg_back),
      .cmd              (cmd),
      .front_busy       (front_busy),
      .back_busy        (back_busy),
      .pending          (pending),
      .ref_valid        (1'b0),
      .draining         (1'b0),
      .dropping         (1'b0),
      .next_frame       (16'h0123),
      .line_cycles      (24'd7810),
      .bp_cycles        (32'd0),
      .flow_row_done    (flow_row_done),
      .frame_end_valid  (frame_end_valid),
      .frame_end_outcome(frame_end_outcome),
      .frame_end_number (frame_end_number),
      .stream_events    (stream_events),
      .axi_error_valid  (axi_error_valid),
      .axi_error_count  (axi_error_count),
      .axi_error        (axi_error),
      .stats_valid      (stats_valid),
      .stats_count      (32'd1234),
      .stats_frame      (16'd7),
      .stats_tiles      (stats_tiles),
      .irq_frame        (irq_frame),
      .irq_row          (irq_row),
      .irq_error        (irq_error)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(timeout)) $fatal(1, "tb: watchdog expired after %0d cycles", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  // APB master: driven at the falling edge, pready sampled before the rising one
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] read, output logic error);
    bit done;
    paddr = addr;
    pwrite = write;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      #0.5;
      done  = pready;
      read  = prdata;
      error = pslverr;
      @(negedge clk);
    end while (!done);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] read;
    logic error;
    apb(1'b1, addr, data, strb, read, error);
    if (error) fail($sformatf("write to %h reported an error", addr));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, logic want_error = 1'b0);
    logic [31:0] read;
    logic error;
    apb(1'b0, addr, '0, '0, read, error);
    if (read !== want || error !== want_error) begin
      fail($sformatf(
           "read %h gave %h (error %0d), expected %h (error %0d)",
           addr,
           read,
           error,
           want,
           want_error
           ));
    end
  endtask

  // registers that read back what was written, and their writable bits
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
  } rw_t;

  rw_t rw_regs[$];

  initial begin
    logic [31:0] read;
    logic error;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 100000;
    errors = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    start_request = 1'b0;
    start_taken = 1'b0;
    back_take = 1'b0;
    back_frame = '0;
    front_busy = 1'b0;
    back_busy = 1'b0;
    pending = 1'b0;
    flow_row_done = 1'b0;
    frame_end_valid = 1'b0;
    frame_end_outcome = OUTCOME_NONE;
    frame_end_number = '0;
    stream_events = '0;
    axi_error_valid = 1'b0;
    axi_error_count = '0;
    axi_error = '0;
    stats_valid = 1'b0;
    for (int tile = 0; tile < TILES; tile++) stats_tiles[tile] = 32'h1000_0000 + 32'(tile);

    rst_pin = 1'b0;
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    presetn_pin = 1'b1;
    repeat (3) @(negedge clk);

    // reset values
    expect_reg(12'h000, 32'h444F_0100);
    expect_reg(12'h004, {4'd0, 4'(WARP_ROWS), 2'd0, 6'(V_RANGE), 4'(MAX_LEVELS), 12'(MAX_WIDTH)});
    expect_reg(12'h010, 32'h0123_0000);
    expect_reg(12'h018, 32'd7810);
    for (int unsigned addr = 12'h008; addr < 12'h100; addr += 4) begin
      if (addr == 12'h010 || addr == 12'h018) continue;
      if ((addr >= 12'h02C && addr < 12'h030) || (addr >= 12'h04C && addr < 12'h050)
          || (addr >= 12'h06C && addr < 12'h070) || (addr >= 12'h078 && addr < 12'h080)
          || addr == 12'h08C || addr == 12'h0AC || addr == 12'h0BC
          || (addr >= 12'h0C0 + 4 * MAX_LEVELS && addr < 12'h0E0)
          || (addr >= 12'h0E0 + 4 * MAX_LEVELS && addr < 12'h100)) begin
        expect_reg(12'(addr), 32'd0, 1'b1);
      end else begin
        expect_reg(12'(addr), 32'd0);
      end
    end
    expect_reg(12'h200, 32'd0, 1'b1);
    expect_reg(12'hFFC, 32'd0, 1'b1);

    // read and write registers
    rw_regs.push_back('{12'h008, 32'h0000_0007});
    rw_regs.push_back('{12'h074, 32'h0000_7F03});
    rw_regs.push_back('{12'h080, 32'h0FFF_0FFF});
    rw_regs.push_back('{12'h084, 32'h00FF_3337});
    rw_regs.push_back('{12'h088, 32'h0000_0FFF});
    rw_regs.push_back('{12'h090, 32'hFFFF_FFC0});
    rw_regs.push_back('{12'h094, 32'h0000_00FF});
    rw_regs.push_back('{12'h098, 32'hFFFF_FFC0});
    rw_regs.push_back('{12'h09C, 32'h0000_00FF});
    rw_regs.push_back('{12'h0A0, 32'hFFFF_FFC0});
    rw_regs.push_back('{12'h0A4, 32'h0000_00FF});
    rw_regs.push_back('{12'h0A8, 32'h0000_FFC0});
    rw_regs.push_back('{12'h0B0, 32'hFFFF_FFC0});
    rw_regs.push_back('{12'h0B4, 32'h0000_00FF});
    rw_regs.push_back('{12'h0B8, 32'h0000_FFC0});
    for (int level = 0; level < MAX_LEVELS; level++) begin
      rw_regs.push_back('{12'h0C0 + 12'(4 * level), 32'hFFFF_FFC0});
      rw_regs.push_back('{12'h0E0 + 12'(4 * level), 32'h0000_FFC0});
    end
    foreach (rw_regs[index]) begin
      write_reg(rw_regs[index].addr, 32'hFFFF_FFFF);
      expect_reg(rw_regs[index].addr, rw_regs[index].mask);
      write_reg(rw_regs[index].addr, 32'h0000_0000, 4'b0010);
      expect_reg(rw_regs[index].addr, rw_regs[index].mask & 32'hFFFF_00FF);
      write_reg(rw_regs[index].addr, 32'h0000_0000);
      expect_reg(rw_regs[index].addr, 32'd0);
    end

    // read-only registers ignore writes without an error
    write_reg(12'h000, 32'hFFFF_FFFF);
    expect_reg(12'h000, 32'h444F_0100);
    write_reg(12'h030, 32'hFFFF_FFFF);
    expect_reg(12'h030, 32'd0);

    // events, W1C, and an event in the cycle of its clear
    stream_events.short_line = 1'b1;
    @(negedge clk);
    stream_events.short_line = 1'b0;
    expect_reg(12'h050, 32'd1);
    expect_reg(12'h070, 32'h0000_0100);
    write_reg(12'h074, 32'h0000_0100);
    repeat (2) @(negedge clk);
    if (!irq_error) fail("irq_error low with LINE pending and enabled");
    write_reg(12'h070, 32'h0000_0100);
    expect_reg(12'h070, 32'd0);
    repeat (2) @(negedge clk);
    if (irq_error) fail("irq_error high after clear");
    fork
      write_reg(12'h070, 32'h0000_0100);
      begin
        @(negedge clk);
        stream_events.long_line = 1'b1;
        @(negedge clk);
        stream_events.long_line = 1'b0;
      end
    join
    expect_reg(12'h070, 32'h0000_0100);
    expect_reg(12'h054, 32'd1);
    write_reg(12'h070, 32'hFFFF_FFFF);
    expect_reg(12'h070, 32'd0);

    // frame start copies the registers; a bad configuration is rejected
    write_reg(12'h008, 32'd1);
    start_request = 1'b1;
    #0.5;
    if (!start_reject || start_accept) fail("reset configuration was not rejected");
    @(negedge clk);
    start_request = 1'b0;
    expect_reg(12'h048, 32'd1);
    expect_reg(12'h070, 32'h0000_2000);
    write_reg(12'h080, {4'd0, 12'd64, 4'd0, 12'd160});
    write_reg(12'h084, 32'h0040_0132);
    write_reg(12'h088, 32'd3);
    write_reg(12'h090, 32'h1234_5640);
    write_reg(12'h094, 32'h0000_00AB);
    write_reg(12'h0A8, 32'd640);
    for (int level = 0; level < MAX_LEVELS; level++) begin
      write_reg(12'h0C0 + 12'(4 * level), 32'h0001_0000 * 32'(level));
      write_reg(12'h0E0 + 12'(4 * level), 32'd320);
    end
    start_request = 1'b1;
    #0.5;
    if (!start_accept || start_reject) fail("valid configuration was not accepted");
    @(negedge clk);
    start_request = 1'b0;
    if (cfg_front.width != WIDTH_W'(160) || cfg_front.height != HEIGHT_W'(64)
        || cfg_front.levels != LEVELS_W'(2) || cfg_front.window_sel != 2'd3
        || cfg_front.iterations != ITER_W'(1) || cfg_front.conf_threshold != 8'h40
        || cfg_front.pyr_base[0] != 40'hAB_1234_5640 || cfg_front.flow_pitch != 16'd640
        || cfg_front.row_irq_interval != HEIGHT_W'(3)) begin
      fail("front copy differs from the registers");
    end
    expect_reg(12'h030, 32'd1);

    // later writes reach only later frames; CFG_HOLD reuses the front copy
    write_reg(12'h080, {4'd0, 12'd64, 4'd0, 12'd320});
    if (cfg_front.width != WIDTH_W'(160)) fail("front copy followed a register write");
    back_take  = 1'b1;
    back_frame = 16'd5;
    @(negedge clk);
    back_take = 1'b0;
    if (cfg_back !== cfg_front) fail("back copy differs from the front copy");
    write_reg(12'h008, 32'd5);
    start_request = 1'b1;
    @(negedge clk);
    start_request = 1'b0;
    if (cfg_front.width != WIDTH_W'(160)) fail("CFG_HOLD start did not reuse the front copy");
    write_reg(12'h008, 32'd1);

    // a geometry change while a frame is in flight is rejected
    write_reg(12'h080, {4'd0, 12'd32, 4'd0, 12'd160});
    back_busy = 1'b1;
    start_request = 1'b1;
    #0.5;
    if (!start_reject) fail("geometry change in flight was accepted");
    @(negedge clk);
    start_request = 1'b0;
    back_busy = 1'b0;

    // row progress and the row interrupt every third row
    write_reg(12'h074, 32'h0000_0003);
    write_reg(12'h070, 32'hFFFF_FFFF);
    for (int row = 1; row <= 7; row++) begin
      flow_row_done = 1'b1;
      @(negedge clk);
      flow_row_done = 1'b0;
      @(negedge clk);
      if (row == 3) begin
        expect_reg(12'h070, 32'h0000_0002);
        write_reg(12'h070, 32'h0000_0002);
      end
    end
    expect_reg(12'h014, {16'd5, 16'd7});
    expect_reg(12'h070, 32'h0000_0002);
    if (!irq_row) fail("irq_row low with ROW pending and enabled");

    // frame end records and statistics
    frame_end_valid = 1'b1;
    frame_end_outcome = OUTCOME_COMPLETE;
    frame_end_number = 16'd5;
    stats_valid = 1'b1;
    @(negedge clk);
    frame_end_valid = 1'b0;
    stats_valid = 1'b0;
    expect_reg(12'h020, {16'd5, 16'd1});
    expect_reg(12'h034, 32'd1);
    expect_reg(12'h024, 32'd1234);
    expect_reg(12'h028, 32'h0001_0007);
    expect_reg(12'h100, 32'h1000_0000);
    expect_reg(12'h1FC, 32'h1000_003F);
    expect_reg(12'h070, 32'h0000_0003);

    // first memory error held until cleared; every error counted
    axi_error_valid  = 1'b1;
    axi_error_count  = 2'd1;
    axi_error.addr   = 40'h12_3456_7800;
    axi_error.client = 2'd1;
    axi_error.resp   = 2'b10;
    @(negedge clk);
    axi_error.addr   = 40'h99_0000_0000;
    axi_error.client = 2'd3;
    axi_error.resp   = 2'b11;
    axi_error_count  = 2'd2;
    @(negedge clk);
    axi_error_valid = 1'b0;
    expect_reg(12'h060, 32'h0003_0211);
    expect_reg(12'h064, 32'h3456_7800);
    expect_reg(12'h068, 32'h0000_0012);
    write_reg(12'h060, 32'd1);
    expect_reg(12'h060, 32'h0003_0210);

    // commands: START held only with ENABLE and SOURCE_MEMORY
    write_reg(12'h00C, 32'd1);
    expect_reg(12'h010, 32'h0123_0000);
    write_reg(12'h008, 32'd3);
    front_busy = 1'b1;
    write_reg(12'h00C, 32'd1);
    expect_reg(12'h010, 32'h0123_0013);
    if (!cmd.start) fail("held start not presented");
    write_reg(12'h00C, 32'd2);
    expect_reg(12'h010, 32'h0123_0003);
    front_busy = 1'b0;

    // an access during a register-file reset waits for it to end
    fork
      expect_reg(12'h000, 32'h444F_0100);
      begin
        #0.2 presetn_pin = 1'b0;
        repeat (4) @(negedge clk);
        if (irq_row || irq_frame || irq_error) fail("interrupt high in reset");
        presetn_pin = 1'b1;
      end
    join
    expect_reg(12'h008, 32'd0);
    expect_reg(12'h034, 32'd0);

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
