`timescale 1ns / 1ps

module tb;
  import dof_pkg::*;

  localparam int unsigned STAGES = 3;

  logic clk;
  logic rst_pin;
  logic presetn_pin;
  logic rst_n;
  logic presetn;
  logic engine_enable;
  logic apb_enable;
  logic apb_enable_next;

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
  logic dropping;
  logic prior_valid;
  logic flow_row_done;
  logic frame_end_valid;
  dof_outcome_e frame_end_outcome;
  logic [FRAME_CNT_W-1:0] frame_end_number;
  logic frame_end_prior;
  dof_stream_events_t stream_events;
  logic axi_error_valid;
  logic [1:0] axi_error_count;
  dof_axi_error_t axi_error;
  logic stats_valid;
  logic [15:0] stats_frame;
  logic [31:0] stats_count;
  logic [TILES-1:0][31:0] stats_tiles;
  logic draining;
  logic [FRAME_CNT_W-1:0] next_frame;
  logic front_end;
  logic [31:0] bp_count;
  logic irq_frame;
  logic irq_row;
  logic irq_error;

  // scheduler model of the status tests
  logic model_on;
  logic model_accepted;
  logic model_tagged;
  logic model_cleared;
  logic model_drop;
  logic model_halt;
  logic [FRAME_CNT_W-1:0] model_frame;
  logic ref_flag;
  logic enable_model;
  logic enable_cleared;

  string test;
  int unsigned errors;
  longint unsigned cycle;
  int unsigned timeout;

  // register values of one configuration
  typedef struct {
    logic [11:0] width;
    logic [11:0] height;
    logic [2:0] levels;
    logic [1:0] window;
    logic [1:0] iterations;
    logic input_12bit;
    logic median;
    logic prior_enable;
    logic [7:0] threshold;
    logic [11:0] row_interval;
    logic [39:0] pyr_base[2];
    logic [39:0] flow_base;
    logic [15:0] flow_pitch;
    logic [39:0] src_base;
    logic [15:0] src_pitch;
    logic [31:0] offset[MAX_LEVELS];
    logic [15:0] pitch[MAX_LEVELS];
    logic [31:0] prior_offset;
    logic [15:0] prior_pitch;
  } setup_t;

  setup_t setup_old;
  setup_t setup_new;

  dof_reset_sync #(
      .STAGES(STAGES)
  ) u_engine_reset (
      .clk             (clk),
      .rst_n_in        (rst_pin),
      .rst_n_out       (rst_n),
      .port_enable     (engine_enable),
      .port_enable_next()
  );

  dof_reset_sync #(
      .STAGES(STAGES)
  ) u_apb_reset (
      .clk             (clk),
      .rst_n_in        (presetn_pin),
      .rst_n_out       (presetn),
      .port_enable     (apb_enable),
      .port_enable_next(apb_enable_next)
  );

  dof_csr u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_enable    (engine_enable),
      .presetn          (presetn),
      .presetn_pin      (presetn_pin),
      .apb_enable_next  (apb_enable_next),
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
      .start_request    (start_request || model_on && start_taken),
      .start_accept     (start_accept),
      .start_reject     (start_reject),
      .start_taken      (start_taken),
      .back_take        (back_take),
      .back_frame       (back_frame),
      .cfg_front        (cfg_front),
      .cfg_back         (cfg_back),
      .cmd              (cmd),
      .front_busy       (front_busy || model_accepted),
      .back_busy        (back_busy),
      .pending          (pending && !model_cleared),
      .ref_valid        (ref_flag && !model_cleared && !enable_cleared),
      .prior_valid      ((prior_valid && !model_cleared || model_tagged) && !enable_cleared),
      .draining         (draining || model_halt),
      .dropping         (dropping),
      .next_frame       (model_on ? model_frame : next_frame),
      .line_cycles      (24'd7810),
      .front_end        (front_end),
      .bp_count         (bp_count),
      .flow_row_done    (flow_row_done),
      .frame_end_valid  (frame_end_valid || model_drop),
      .frame_end_outcome(model_drop ? OUTCOME_DROPPED : frame_end_outcome),
      .frame_end_number (model_drop ? 16'd90 : frame_end_number),
      .frame_end_prior  (frame_end_prior),
      .stream_events    (stream_events),
      .axi_error_valid  (axi_error_valid),
      .axi_error_count  (axi_error_count),
      .axi_error        (axi_error),
      .back_end         (stats_valid),
      .back_aborted     (1'b0),
      .stats_count      (stats_count),
      .stats_frame      (stats_frame),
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

  // Ports close as a pin falls, without a clock edge, and stay closed until
  // the synchronized reset has released.
  int unsigned monitor_edges = 0;

  always @(posedge clk) begin
    if (monitor_edges != 0 && pready && (!rst_pin || !presetn_pin || !rst_n || !presetn)) begin
      fail("pready high in reset");
    end
    if (monitor_edges != 0 && (irq_frame || irq_row || irq_error) && (!presetn_pin || !presetn))
    begin
      fail("interrupt high in register-file reset");
    end
    monitor_edges++;
  end

  // flops of a pin that starts low are cleared at the first edge only
  always @(negedge rst_pin or negedge presetn_pin) begin
    #0.01;
    if (cycle != 0 && pready !== 1'b0) fail("pready did not fall with a reset pin");
    if (cycle != 0 && !presetn_pin && (irq_frame || irq_row || irq_error)) begin
      fail("an interrupt did not fall with presetn");
    end
  end

  // A pin that is low from the start clears its flops only at the first
  // clock edge, so the unit's assertions are held off until both synchronized
  // resets have asserted and an edge has passed.
  initial begin
    $assertoff(0, tb.u_dut);
    fork
      wait (rst_n === 1'b0);
      wait (presetn === 1'b0);
    join
    @(posedge clk);
    #0.1;
    $asserton(0, tb.u_dut);
  end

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

  task automatic read_reg(logic [11:0] addr, output logic [31:0] value);
    logic error;
    apb(1'b0, addr, '0, '0, value, error);
    if (error) fail($sformatf("read of %h reported an error", addr));
  endtask

  // registers that read back what was written, and their writable bits
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
  } rw_t;

  rw_t rw_regs[$];

  // configurations, each passing the frame-start check, that differ in
  // every field
  function automatic setup_t first_setup();
    setup_t value;
    value.width = 12'd160;
    value.height = 12'd64;
    value.levels = 3'd2;
    value.window = 2'd3;
    value.iterations = 2'd1;
    value.input_12bit = 1'b0;
    value.median = 1'b0;
    value.prior_enable = 1'b0;
    value.threshold = 8'h40;
    value.row_interval = 12'd3;
    value.pyr_base[0] = 40'hAB_1234_5640;
    value.pyr_base[1] = 40'h0C_0000_0000;
    value.flow_base = 40'h11_2000_0000;
    value.flow_pitch = 16'd640;
    value.src_base = 40'h22_0000_0040;
    value.src_pitch = 16'd320;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      value.offset[level] = 32'h0001_0000 * 32'(level);
      value.pitch[level]  = 16'd320;
    end
    value.prior_offset = 32'h0004_0000;
    value.prior_pitch  = 16'd384;
    return value;
  endfunction

  function automatic setup_t second_setup();
    setup_t value;
    value.width = 12'd320;
    value.height = 12'd120;
    value.levels = 3'd3;
    value.window = 2'd1;
    value.iterations = 2'd2;
    value.input_12bit = 1'b1;
    value.median = 1'b1;
    value.prior_enable = 1'b1;
    value.threshold = 8'h21;
    value.row_interval = 12'd5;
    value.pyr_base[0] = 40'h5A_8765_4300;
    value.pyr_base[1] = 40'h3D_0000_1000;
    value.flow_base = 40'h66_1234_0080;
    value.flow_pitch = 16'd1280;
    value.src_base = 40'h77_0000_0100;
    value.src_pitch = 16'd704;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      value.offset[level] = 32'h0020_0040 * 32'(level + 1);
      value.pitch[level]  = 16'd704;
    end
    value.prior_offset = 32'h0100_0080;
    value.prior_pitch  = 16'd448;
    return value;
  endfunction

  // the configuration that a frame start copies from these registers
  function automatic dof_cfg_t expected_cfg(setup_t value);
    dof_cfg_t cfg;
    cfg = '0;
    cfg.width = WIDTH_W'(value.width);
    cfg.height = HEIGHT_W'(value.height);
    cfg.levels = LEVELS_W'(value.levels);
    cfg.window_sel = value.window;
    cfg.iterations = ITER_W'(value.iterations);
    cfg.input_12bit = value.input_12bit;
    cfg.median_en = value.median;
    cfg.prior_enable = value.prior_enable;
    cfg.conf_threshold = value.threshold;
    cfg.pyr_base[0] = value.pyr_base[0];
    cfg.pyr_base[1] = value.pyr_base[1];
    for (int level = 0; level < MAX_LEVELS; level++) begin
      cfg.pyr_level_offset[level] = OFFSET_W'(value.offset[level]);
      cfg.pyr_pitch[level] = PITCH_W'(value.pitch[level]);
    end
    cfg.prior_offset = OFFSET_W'(value.prior_offset);
    cfg.prior_pitch = PITCH_W'(value.prior_pitch);
    cfg.flow_base = value.flow_base;
    cfg.flow_pitch = PITCH_W'(value.flow_pitch);
    cfg.src_base = value.src_base;
    cfg.src_pitch = PITCH_W'(value.src_pitch);
    cfg.row_irq_interval = HEIGHT_W'(value.row_interval);
    return cfg;
  endfunction

  task automatic write_setup(setup_t value);
    write_reg(12'h080, {4'd0, value.height, 4'd0, value.width});
    write_reg(12'h084, {
              8'd0,
              value.threshold,
              1'b0,
              value.prior_enable,
              value.median,
              value.input_12bit,
              2'd0,
              value.iterations,
              2'd0,
              value.window,
              1'b0,
              value.levels
              });
    write_reg(12'h088, {20'd0, value.row_interval});
    write_reg(12'h090, value.pyr_base[0][31:0]);
    write_reg(12'h094, {24'd0, value.pyr_base[0][39:32]});
    write_reg(12'h098, value.pyr_base[1][31:0]);
    write_reg(12'h09C, {24'd0, value.pyr_base[1][39:32]});
    write_reg(12'h0A0, value.flow_base[31:0]);
    write_reg(12'h0A4, {24'd0, value.flow_base[39:32]});
    write_reg(12'h0A8, {16'd0, value.flow_pitch});
    write_reg(12'h0B0, value.src_base[31:0]);
    write_reg(12'h0B4, {24'd0, value.src_base[39:32]});
    write_reg(12'h0B8, {16'd0, value.src_pitch});
    for (int level = 0; level < MAX_LEVELS; level++) begin
      write_reg(12'h0C0 + 12'(4 * level), value.offset[level]);
      write_reg(12'h0E0 + 12'(4 * level), {16'd0, value.pitch[level]});
    end
    write_reg(12'h200, value.prior_offset);
    write_reg(12'h204, {16'd0, value.prior_pitch});
  endtask

  // Frame start in the current cycle. As dof_ingest does, the one-cycle
  // request follows in the next cycle, and the answer and the front copy come
  // at the edge that ends the request.
  task automatic request_start(output logic accepted);
    @(negedge clk);
    start_request = 1'b1;
    @(posedge clk);
    #0.1;
    accepted = start_accept;
    if (start_accept == start_reject) fail("frame start not answered exactly once");
    @(negedge clk);
    start_request = 1'b0;

    // the records follow the answer two cycles later, as the scheduler's flags
    repeat (2) @(negedge clk);
    #0.1;
  endtask

  task automatic accept_start(string what);
    logic accepted;
    request_start(accepted);
    if (!accepted) fail($sformatf("%s: frame start rejected", what));
  endtask

  task automatic wait_released();
    while (!(rst_pin && presetn_pin && rst_n && presetn)) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic reset_both();
    rst_pin = 1'b0;
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    presetn_pin = 1'b1;
    wait_released();
  endtask

  function automatic string cfg_outcome(dof_cfg_t value);
    if (value === expected_cfg(setup_old)) return "old";
    if (value === expected_cfg(setup_new)) return "new";
    if (value === '0) return "reset";
    return "mixed";
  endfunction

  // tb engine: a held start is taken as soon as it is presented, and, as
  // dof_ingest does, start_taken follows the take by one cycle
  logic take_starts;
  int unsigned starts_taken;
  int unsigned pin_high_edges;
  int unsigned completion_edges;
  int unsigned completions;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_taken <= 1'b0;
    else start_taken <= take_starts && cmd.start && cmd.enable && cmd.source_memory && !start_taken;
  end

  // As the scheduler does, an answer moves the frame number, the front end's
  // flag and a drop at the edge that ends it, and the prior flag and the drop
  // record one cycle later.
  logic model_accept_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_accepted   <= 1'b0;
      model_tagged     <= 1'b0;
      model_cleared    <= 1'b0;
      model_drop       <= 1'b0;
      model_frame      <= '0;
      model_accept_due <= 1'b0;
      model_halt       <= 1'b0;
    end else if (model_on) begin
      // the AXI master halts at the abort, and the scheduler clears its flags
      // from the drain and at the end of a cut frame's padding
      if (cmd.abort_frame) model_halt <= 1'b1;
      if (model_halt || front_end) model_cleared <= 1'b1;
      model_accept_due <= start_accept && !(pending && !model_cleared);
      model_drop       <= start_accept && pending && !model_cleared;
      if (start_accept) begin
        model_frame    <= model_frame + 1'b1;
        model_accepted <= 1'b1;
      end
      if (start_reject || start_accept && pending || draining) model_cleared <= 1'b1;
      if (model_accept_due) model_tagged <= 1'b1;
    end
  end

  // as the scheduler does, both flags are cleared in every cycle in which ENABLE is 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_cleared <= 1'b0;
    else if (enable_model && !cmd.enable) enable_cleared <= 1'b1;
  end

  // rising edges that have sampled both pins high, and that count at each
  // completed access
  always @(posedge clk) begin
    if (start_taken) starts_taken <= starts_taken + 1;
    if (psel && penable && pready) begin
      completion_edges <= pin_high_edges;
      completions <= completions + 1;
    end
    pin_high_edges <= (rst_pin && presetn_pin) ? pin_high_edges + 1 : 0;
  end

  // edge at which a synchronizer releases after a pin rise, in reference time
  function automatic real release_edge(real rise);
    real first;
    first = 1.0;
    while (first < rise) first += 2.0;
    return first + 2.0 * real'(STAGES - 1);
  endfunction

  task automatic test_registers();
    logic accepted;
    stats_frame = 16'd7;
    // reset values
    expect_reg(12'h000, 32'h444F_0100);
    expect_reg(12'h004, {4'd0, 4'(WARP_ROWS), 2'd0, 6'(V_RANGE), 4'(MAX_LEVELS), 12'(MAX_WIDTH)});
    expect_reg(12'h010, 32'h0123_0000);
    expect_reg(12'h018, 32'd7810);
    for (int unsigned addr = 12'h008; addr < 12'h100; addr += 4) begin
      if (addr == 12'h010 || addr == 12'h018) continue;
      if ((addr >= 12'h02C && addr < 12'h030)
          || (addr >= 12'h06C && addr < 12'h070) || (addr >= 12'h078 && addr < 12'h080)
          || addr == 12'h08C || addr == 12'h0AC || addr == 12'h0BC
          || (addr >= 12'h0C0 + 4 * MAX_LEVELS && addr < 12'h0E0)
          || (addr >= 12'h0E0 + 4 * MAX_LEVELS && addr < 12'h100)) begin
        expect_reg(12'(addr), 32'd0, 1'b1);
      end else begin
        expect_reg(12'(addr), 32'd0);
      end
    end
    expect_reg(12'h200, 32'd0);
    expect_reg(12'h204, 32'd0);
    expect_reg(12'h208, 32'd0, 1'b1);
    expect_reg(12'hFFC, 32'd0, 1'b1);

    // read and write registers
    rw_regs.push_back('{12'h008, 32'h0000_0007});
    rw_regs.push_back('{12'h074, 32'h0000_7F03});
    rw_regs.push_back('{12'h080, 32'h0FFF_0FFF});
    rw_regs.push_back('{12'h084, 32'h00FF_7337});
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
    rw_regs.push_back('{12'h200, 32'hFFFF_FFC0});
    rw_regs.push_back('{12'h204, 32'h0000_FFC0});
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
    request_start(accepted);
    if (accepted) fail("reset configuration was not rejected");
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
    request_start(accepted);
    if (!accepted) fail("valid configuration was not accepted");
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
    back_frame = 16'h0123;
    @(negedge clk);
    back_take = 1'b0;
    if (cfg_back !== cfg_front) fail("back copy differs from the front copy");
    write_reg(12'h008, 32'd5);
    request_start(accepted);
    if (cfg_front.width != WIDTH_W'(160)) fail("CFG_HOLD start did not reuse the front copy");
    write_reg(12'h008, 32'd1);

    // a geometry change while a frame is in flight is rejected
    write_reg(12'h080, {4'd0, 12'd32, 4'd0, 12'd160});
    back_busy = 1'b1;
    request_start(accepted);
    if (accepted) fail("geometry change in flight was accepted");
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
    expect_reg(12'h014, {16'h0123, 16'd7});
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
    // the first read after an ABORT with a frame in flight shows its drain
    write_reg(12'h00C, 32'd2);
    expect_reg(12'h010, 32'h0123_0043);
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
  endtask

  // A five-cycle reset pulse is placed at a series of phases around a frame
  // start (presetn) or a frame-end event (rst_n) on the edge 25 time units
  // after the reference negedge. Assertion is asynchronous, so the copy is
  // expected only when the pin falls after that edge, because a register-file
  // reset that has passed leaves a configuration that fails the check. The
  // event is expected when the pin falls after the edge, or when the engine
  // has left reset before it, at the third edge that samples the pin high.
  task automatic test_reset_crossing();
    localparam int unsigned PHASES = 54;
    localparam real PULSE = 10.0;
    int unsigned copies;
    int unsigned events;
    logic [31:0] value;
    logic [31:0] last_frame;
    logic [15:0] complete;
    logic [15:0] short;
    setup_old = first_setup();
    setup_new = second_setup();
    copies = 0;
    events = 0;
    reset_both();

    // presetn alone around a frame start
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      real   fall;
      logic  want_new;
      logic  want_answer;
      logic  accepted;
      string outcome;
      fall = 1.75 + 0.5 * real'(phase);
      want_new = fall > 25.0;
      // a fall inside the start cycle clears the registers before the edge
      // that takes them, and the answer follows the same edge
      want_answer = fall > 25.0;
      write_setup(setup_old);
      accept_start("old configuration");
      if (cfg_outcome(cfg_front) != "old") fail("front copy does not hold the old configuration");
      write_setup(setup_new);
      accepted = 1'b0;
      fork
        begin
          #(fall);
          presetn_pin = 1'b0;
          #(PULSE);
          presetn_pin = 1'b1;
        end
        begin
          repeat (12) @(negedge clk);
          request_start(accepted);
        end
      join
      wait_released();
      outcome = cfg_outcome(cfg_front);
      if (outcome != (want_new ? "new" : "old") || accepted != want_answer) begin
        fail($sformatf(
             "presetn falling %0.2f after the reference: front copy %s, start %s, expected %s",
             fall,
             outcome,
             accepted ? "accepted" : "rejected",
             want_new ? "new" : "old"
             ));
      end
      if (want_new) copies++;
      expect_reg(12'h080, 32'd0);
      expect_reg(12'h030, 32'd0);
    end
    if (copies == 0 || copies == PHASES) fail("phases did not cover both outcomes of the copy");

    // rst_n alone around a frame-end event with statistics and a line error
    write_setup(setup_new);
    write_reg(12'h008, 32'd1);
    write_reg(12'h074, 32'h0000_0101);
    last_frame = 32'd0;
    complete = '0;
    short = '0;
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      real fall;
      logic want_event;
      logic [15:0] number;
      fall = 1.75 + 0.5 * real'(phase);
      want_event = fall > 25.0 || release_edge(fall + PULSE) < 25.0;
      number = 16'(100 + phase);
      accept_start("before engine reset");
      write_reg(12'h070, 32'hFFFF_FFFF);
      fork
        begin
          #(fall);
          rst_pin = 1'b0;
          #(PULSE);
          rst_pin = 1'b1;
        end
        begin
          repeat (12) @(negedge clk);
          frame_end_valid = 1'b1;
          frame_end_outcome = OUTCOME_COMPLETE;
          frame_end_number = number;
          stats_valid = 1'b1;
          stats_frame = number;
          stream_events.short_line = 1'b1;
          @(negedge clk);
          frame_end_valid = 1'b0;
          stats_valid = 1'b0;
          stream_events.short_line = 1'b0;
        end
      join
      wait_released();
      if (want_event) begin
        events++;
        last_frame = {number, 16'd1};
        complete++;
        short++;
      end
      read_reg(12'h070, value);
      if (value !== (want_event ? 32'h0000_0101 : 32'd0)) begin
        fail($sformatf(
             "rst_n falling %0.2f after the reference: INT_STATUS %h, event %s",
             fall,
             value,
             want_event ? "expected" : "not expected"
             ));
      end
      expect_reg(12'h020, last_frame);
      expect_reg(12'h034, 32'(complete));
      expect_reg(12'h050, 32'(short));
      if (want_event) expect_reg(12'h028, {15'd0, 1'b1, number});
      if (irq_frame !== want_event || irq_error !== want_event) begin
        fail($sformatf("interrupts %b%b after rst_n falling %0.2f", irq_frame, irq_error, fall));
      end
      if (cfg_front !== '0) fail("front copy kept through rst_n");
      expect_reg(12'h008, 32'd1);
      expect_reg(12'h080, {4'd0, setup_new.height, 4'd0, setup_new.width});
    end
    if (events == 0 || events == PHASES) fail("phases did not cover both outcomes of the event");
    $display("tb: %0d of %0d copies and %0d of %0d events went through", copies, PHASES, events,
             PHASES);
  endtask

  // Statistics event taken into the stage at one edge, and rst_n falling
  // before the next. The engine clears its tiles at the fall, but the
  // records still take the frame's number, count and tiles together.
  task automatic test_stats_across_reset();
    logic [31:0] value;
    reset_both();
    for (int unsigned phase = 0; phase < 4; phase++) begin
      real fall;
      logic [15:0] number;
      fall   = 0.2 + 0.5 * real'(phase);
      number = 16'(40 + phase);
      @(negedge clk);
      stats_valid = 1'b1;
      stats_frame = number;
      stats_count = 32'(1000 + phase);
      for (int tile = 0; tile < TILES; tile++) begin
        stats_tiles[tile] = {8'(phase), 8'h5A, 16'(tile)};
      end
      @(posedge clk);
      fork
        begin
          #(fall);
          rst_pin = 1'b0;
          wait (rst_n === 1'b0);
          stats_tiles = '0;
        end
        begin
          #(0.5);
          stats_valid = 1'b0;
        end
      join
      #(4.0);
      rst_pin = 1'b1;
      wait_released();
      expect_reg(12'h028, {15'd0, 1'b1, number});
      expect_reg(12'h024, 32'(1000 + phase));
      for (int tile = 0; tile < TILES; tile++) begin
        read_reg(12'h100 + 12'(4 * tile), value);
        if (value !== {8'(phase), 8'h5A, 16'(tile)}) begin
          fail($sformatf(
               "rst_n falling %0.2f after the stage edge: TILE_MEAN %0d reads %h", fall, tile, value
               ));
          break;
        end
      end
    end
  endtask

  // accesses whose setup phase starts in the first cycle after a pin rises,
  // or while it is low, complete at the first edge after both synchronized
  // resets release
  task automatic expect_completion(string what, int unsigned completed_earlier);
    if (completions != completed_earlier + 1) begin
      fail($sformatf("%s: %0d accesses completed", what, completions - completed_earlier));
    end else if (completion_edges != STAGES) begin
      fail($sformatf(
           "%s: completed after %0d edges sampled the pins high, expected %0d",
           what,
           completion_edges,
           STAGES
           ));
    end
  endtask

  task automatic test_access_after_reset();
    int unsigned completed_earlier;
    setup_new   = second_setup();
    take_starts = 1'b1;
    reset_both();
    write_setup(setup_new);
    write_reg(12'h008, 32'd3);

    // START in the first cycle after rst_n rises
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    @(posedge clk);
    #0.3;
    completed_earlier = completions;
    rst_pin = 1'b1;
    @(negedge clk);
    write_reg(12'h00C, 32'd1);
    expect_completion("START after rst_n", completed_earlier);
    repeat (4) @(negedge clk);
    if (starts_taken != 1) fail($sformatf("START after rst_n taken %0d times", starts_taken));
    expect_reg(12'h010, 32'h0123_0000);

    // STATUS read in the first cycle after rst_n rises shows the reset state
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    @(posedge clk);
    #0.3;
    completed_earlier = completions;
    rst_pin = 1'b1;
    @(negedge clk);
    expect_reg(12'h010, 32'h0000_0000);
    expect_completion("STATUS after rst_n", completed_earlier);
    expect_reg(12'h008, 32'd3);

    // START presented while rst_n is low
    rst_pin = 1'b0;
    @(negedge clk);
    completed_earlier = completions;
    fork
      write_reg(12'h00C, 32'd1);
      begin
        repeat (4) @(negedge clk);
        #0.3 rst_pin = 1'b1;
      end
    join
    expect_completion("START during rst_n", completed_earlier);
    repeat (4) @(negedge clk);
    if (starts_taken != 2) fail($sformatf("START during rst_n: %0d starts taken", starts_taken));

    // ID read and CTRL write in the first cycle after presetn rises
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    @(posedge clk);
    #0.3;
    completed_earlier = completions;
    presetn_pin = 1'b1;
    @(negedge clk);
    expect_reg(12'h000, 32'h444F_0100);
    expect_completion("ID after presetn", completed_earlier);
    expect_reg(12'h008, 32'd0);
    write_reg(12'h008, 32'd1);
    expect_reg(12'h008, 32'd1);
    expect_reg(12'h080, 32'd0);
    if (starts_taken != 2) fail("start taken after presetn");
  endtask

  // a frame start between the two halves of a 40-bit base
  task automatic test_cfg_hold();
    logic accepted;
    dof_cfg_t want;
    setup_old = first_setup();
    setup_new = second_setup();
    reset_both();
    write_setup(setup_old);

    // nothing accepted since rst_n, so the held copy fails the check
    write_reg(12'h008, 32'd5);
    request_start(accepted);
    if (accepted) fail("start under CFG_HOLD accepted before any frame");
    expect_reg(12'h048, 32'd1);
    expect_reg(12'h070, 32'h0000_2000);
    if (cfg_front !== '0) fail("rejected start changed the front copy");
    write_reg(12'h008, 32'd1);
    accept_start("first frame");
    want = expected_cfg(setup_old);
    if (cfg_front !== want) fail("first frame did not copy the registers");

    // CFG_HOLD set around the pair: the start keeps the old base
    write_reg(12'h008, 32'd5);
    write_reg(12'h090, setup_new.pyr_base[0][31:0]);
    accept_start("start between halves under CFG_HOLD");
    if (cfg_front !== want) fail("start under CFG_HOLD did not keep the old configuration");
    write_reg(12'h094, {24'd0, setup_new.pyr_base[0][39:32]});
    write_reg(12'h008, 32'd1);
    if (cfg_front !== want) fail("front copy followed a register write");
    accept_start("start after the pair");
    want.pyr_base[0] = setup_new.pyr_base[0];
    if (cfg_front !== want) fail("start after the pair did not take the new base");

    // without CFG_HOLD the start takes the new low half and the old high half
    write_reg(12'h090, setup_old.pyr_base[0][31:0]);
    accept_start("start between halves without CFG_HOLD");
    want.pyr_base[0] = {setup_new.pyr_base[0][39:32], setup_old.pyr_base[0][31:0]};
    if (cfg_front !== want) begin
      fail($sformatf(
           "start between halves copied base %h, expected %h",
           cfg_front.pyr_base[0],
           want.pyr_base[0]
           ));
    end
    write_reg(12'h094, {24'd0, setup_old.pyr_base[0][39:32]});
    accept_start("start after the second pair");
    want = expected_cfg(setup_old);
    if (cfg_front !== want) fail("start after the second pair did not take the old base");

    // a CTRL write in the cycle of a start is seen only by later starts
    write_reg(12'h090, setup_new.pyr_base[0][31:0]);
    fork
      write_reg(12'h008, 32'd5);
      begin
        @(negedge clk);
        request_start(accepted);
      end
    join
    want.pyr_base[0] = {setup_old.pyr_base[0][39:32], setup_new.pyr_base[0][31:0]};
    if (!accepted || cfg_front !== want) fail("start in the cycle of a CFG_HOLD set held the copy");
    write_reg(12'h090, setup_old.pyr_base[0][31:0]);
    fork
      write_reg(12'h008, 32'd1);
      begin
        @(negedge clk);
        request_start(accepted);
      end
    join
    if (!accepted || cfg_front !== want) fail("start in the cycle of a CFG_HOLD clear copied");
    accept_start("start after CFG_HOLD cleared");
    want = expected_cfg(setup_old);
    if (cfg_front !== want) fail("start after CFG_HOLD cleared did not copy the registers");
    expect_reg(12'h030, 32'd8);
    expect_reg(12'h048, 32'd1);
  endtask

  // every outcome lands in LAST_FRAME and in its own counter only
  task automatic test_frame_outcomes();
    dof_outcome_e outcomes[5];
    int unsigned counts[5];
    int unsigned total;
    logic [15:0] number;
    outcomes = '{
        OUTCOME_COMPLETE,
        OUTCOME_TRUNCATED,
        OUTCOME_ABORTED,
        OUTCOME_DROPPED,
        OUTCOME_NO_REFERENCE
    };
    counts = '{0, 0, 0, 0, 0};
    number = 16'd40;
    reset_both();

    // single events, then a run of aborted frames on consecutive cycles
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned kind = 0; kind < 5; kind++) begin
        if (kind > round + 2) continue;
        frame_end_valid   = 1'b1;
        frame_end_outcome = outcomes[kind];
        frame_end_number  = number;
        @(negedge clk);
        frame_end_valid = 1'b0;
        counts[kind]++;
        expect_reg(12'h020, {number, 13'd0, 3'(outcomes[kind])});
        number++;
      end
    end
    for (int unsigned frame = 0; frame < 3; frame++) begin
      frame_end_valid   = 1'b1;
      frame_end_outcome = OUTCOME_ABORTED;
      frame_end_number  = number;
      number++;
      @(negedge clk);
    end
    frame_end_valid = 1'b0;
    counts[2] += 3;
    expect_reg(12'h020, {16'(number - 1), 13'd0, 3'(OUTCOME_ABORTED)});

    total = 0;
    for (int unsigned kind = 0; kind < 5; kind++) begin
      expect_reg(12'h034 + 12'(4 * kind), 32'(counts[kind]));
      total += counts[kind];
    end
    if (counts[2] != 6 || total != 15) fail("outcome sequence miscounted in the testbench");
    expect_reg(12'h030, 32'd0);
    expect_reg(12'h048, 32'd0);
  endtask

  // a memory-source start needs SRC_PITCH of at least 2 x WIDTH
  task automatic expect_start(string what, logic want_accept);
    logic accepted;
    request_start(accepted);
    if (accepted !== want_accept) begin
      fail($sformatf("%s: start %s", what, accepted ? "accepted" : "rejected"));
    end
  endtask

  task automatic test_source_pitch();
    setup_t value;
    reset_both();

    // at the limit for two widths, then one pitch step below it
    value = first_setup();
    value.src_pitch = 16'd320;
    write_setup(value);
    write_reg(12'h008, 32'd3);
    expect_start("SRC_PITCH 320 for WIDTH 160", 1'b1);
    if (cfg_front !== expected_cfg(value)) fail("memory-source start did not copy the registers");
    write_reg(12'h0B8, 32'd256);
    expect_start("SRC_PITCH 256 for WIDTH 160", 1'b0);
    expect_reg(12'h070, 32'h0000_2000);
    write_reg(12'h070, 32'hFFFF_FFFF);

    value = second_setup();
    value.src_pitch = 16'd640;
    write_setup(value);
    expect_start("SRC_PITCH 640 for WIDTH 320", 1'b1);
    if (cfg_front !== expected_cfg(value)) fail("memory-source start did not copy the registers");
    write_reg(12'h0B8, 32'd576);
    expect_start("SRC_PITCH 576 for WIDTH 320", 1'b0);

    // the pitch is not checked for stream input
    write_reg(12'h008, 32'd1);
    expect_start("SRC_PITCH 576 for WIDTH 320 from the stream", 1'b1);
    expect_reg(12'h030, 32'd3);
    expect_reg(12'h048, 32'd2);
  endtask

  // the back end takes each frame with its own configuration, also when a
  // newer start has replaced the front copy first
  task automatic test_back_copy();
    setup_old = first_setup();
    setup_new = second_setup();
    reset_both();
    write_setup(setup_old);
    write_reg(12'h008, 32'd1);
    next_frame = 16'd6;
    accept_start("frame 6");
    next_frame = 16'd7;
    write_setup(setup_new);
    accept_start("frame 7");
    if (cfg_front !== expected_cfg(setup_new)) fail("frame 7 did not copy the registers");

    back_take  = 1'b1;
    back_frame = 16'd6;
    @(negedge clk);
    back_take = 1'b0;
    if (cfg_back !== expected_cfg(setup_old)) fail("back copy of frame 6 took frame 7's settings");

    // frame 8 starts in the cycle in which the back end takes frame 7
    next_frame = 16'd8;
    write_setup(setup_old);
    back_take  = 1'b1;
    back_frame = 16'd7;
    accept_start("frame 8");
    back_take = 1'b0;
    if (cfg_back !== expected_cfg(setup_new)) fail("back copy of frame 7 took frame 8's settings");

    // frame 9 is dropped by frame 10, which the back end then takes
    next_frame = 16'd9;
    write_setup(setup_new);
    accept_start("frame 9");
    next_frame = 16'd10;
    write_setup(setup_old);
    accept_start("frame 10");
    back_take  = 1'b1;
    back_frame = 16'd10;
    @(negedge clk);
    back_take = 1'b0;
    if (cfg_back !== expected_cfg(setup_old)) fail("back copy of frame 10 differs");
    expect_reg(12'h014, {16'd10, 16'd0});
  endtask

  // BP_CYCLES takes the count at each front-end end and keeps it
  task automatic test_bp_cycles();
    reset_both();
    expect_reg(12'h01C, 32'd0);
    bp_count = 32'd17;
    @(negedge clk);
    expect_reg(12'h01C, 32'd0);
    front_end = 1'b1;
    @(negedge clk);
    front_end = 1'b0;
    bp_count  = 32'd0;
    expect_reg(12'h01C, 32'd17);
    bp_count  = 32'hFFFF_FFFF;
    front_end = 1'b1;
    @(negedge clk);
    front_end = 1'b0;
    bp_count  = 32'd3;
    expect_reg(12'h01C, 32'hFFFF_FFFF);

    // engine state: kept by presetn, cleared by rst_n
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    presetn_pin = 1'b1;
    wait_released();
    expect_reg(12'h01C, 32'hFFFF_FFFF);
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    wait_released();
    expect_reg(12'h01C, 32'd0);
  endtask

  // frames aborted during a drain are recorded after it, one per cycle
  task automatic test_abort_records();
    reset_both();
    abort_pulses = 0;
    write_reg(12'h074, 32'h0000_0001);
    next_frame = 16'd20;

    // an abort pulses the command once, in the cycle after the write, also
    // during a drain
    write_reg(12'h00C, 32'd2);
    @(negedge clk);
    if (abort_pulses != 1) fail($sformatf("one ABORT write gave %0d pulses", abort_pulses));
    draining = 1'b1;
    expect_reg(12'h010, 32'h0014_0041);

    // two frames end aborted during the drain, a third after it ends
    for (int unsigned frame = 0; frame < 2; frame++) begin
      frame_end_valid   = 1'b1;
      frame_end_outcome = OUTCOME_ABORTED;
      frame_end_number  = 16'(17 + frame);
      @(negedge clk);
      frame_end_valid = 1'b0;
      repeat (3) @(negedge clk);
    end
    write_reg(12'h00C, 32'd2);
    @(negedge clk);
    if (abort_pulses != 2) fail("ABORT during the drain not presented once");
    expect_reg(12'h020, 32'd0);
    expect_reg(12'h03C, 32'd0);
    expect_reg(12'h070, 32'd0);
    if (irq_frame) fail("irq_frame during the drain");

    // the records follow the engine's replay by one cycle
    draining = 1'b0;
    repeat (2) @(negedge clk);
    expect_reg(12'h03C, 32'd2);
    expect_reg(12'h020, {16'd18, 13'd0, 3'(OUTCOME_ABORTED)});
    expect_reg(12'h070, 32'd1);
    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_ABORTED;
    frame_end_number  = 16'd19;
    @(negedge clk);
    frame_end_valid = 1'b0;
    expect_reg(12'h03C, 32'd3);
    expect_reg(12'h020, {16'd19, 13'd0, 3'(OUTCOME_ABORTED)});
    if (!irq_frame) fail("irq_frame low after the drain");
  endtask

  // A frame aborted while presetn holds the register file in reset is recorded
  // there when the drain ends after the release. PENDING shows only a queued
  // frame that has left the front end.
  task automatic test_abort_across_reset();
    reset_both();
    next_frame = 16'd6;
    draining = 1'b1;
    presetn_pin = 1'b0;
    repeat (2) @(negedge clk);
    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_ABORTED;
    frame_end_number  = 16'd5;
    @(negedge clk);
    frame_end_valid = 1'b0;
    if (presetn) fail("the frame end did not meet the register-file reset");
    repeat (2) @(negedge clk);
    presetn_pin = 1'b1;
    wait_released();
    expect_reg(12'h03C, 32'd0);
    expect_reg(12'h020, 32'd0);
    draining = 1'b0;
    @(negedge clk);
    expect_reg(12'h03C, 32'd1);
    expect_reg(12'h020, {16'd5, 13'd0, 3'(OUTCOME_ABORTED)});

    pending = 1'b1;
    front_busy = 1'b1;
    back_busy = 1'b1;
    expect_reg(12'h010, 32'h0006_0007);
    front_busy = 1'b0;
    expect_reg(12'h010, 32'h0006_000D);
    pending   = 1'b0;
    back_busy = 1'b0;
  endtask

  // a dropped frame sets DROPPED and counts, but sets no FRAME
  task automatic test_drop_records();
    reset_both();
    next_frame = 16'd31;
    write_reg(12'h074, 32'h0000_1000);

    dropping = 1'b1;
    expect_reg(12'h010, 32'h001F_0080);
    dropping = 1'b0;
    expect_reg(12'h010, 32'h001F_0000);

    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_DROPPED;
    frame_end_number  = 16'd30;
    @(negedge clk);
    frame_end_valid = 1'b0;
    expect_reg(12'h020, {16'd30, 13'd0, 3'(OUTCOME_DROPPED)});
    expect_reg(12'h040, 32'd1);
    expect_reg(12'h070, 32'h0000_1000);
    repeat (2) @(negedge clk);
    if (!irq_error) fail("irq_error low with DROPPED pending and enabled");

    // the older frame ends in the next cycle, as the scheduler orders them
    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_DROPPED;
    frame_end_number  = 16'd32;
    @(negedge clk);
    frame_end_outcome = OUTCOME_COMPLETE;
    frame_end_number  = 16'd29;
    @(negedge clk);
    frame_end_valid = 1'b0;
    expect_reg(12'h020, {16'd29, 13'd0, 3'(OUTCOME_COMPLETE)});
    expect_reg(12'h040, 32'd2);
    expect_reg(12'h034, 32'd1);
    expect_reg(12'h070, 32'h0000_1001);

    write_reg(12'h070, 32'h0000_1001);
    expect_reg(12'h070, 32'h0000_0000);
    repeat (2) @(negedge clk);
    if (irq_error) fail("irq_error high after DROPPED was cleared");
  endtask

  // Status consistency. Each run repeats one engine event from reset and reads
  // one register a given number of cycles after it, so the registers of one
  // cycle are compared across runs. A read after a command follows its write
  // back to back. A read after an engine event starts with it.
  typedef enum {
    RUN_ACCEPT,
    RUN_REJECT,
    RUN_DROP,
    RUN_DRAIN,
    RUN_ERROR,
    RUN_ABORT,
    RUN_CUT,
    RUN_ROW,
    RUN_FRONT_END
  } status_run_e;

  localparam int unsigned STATUS_DELAYS = 8;

  // the back end takes a frame and stays busy with it
  task automatic back_takes(logic [FRAME_CNT_W-1:0] frame);
    back_take  = 1'b1;
    back_frame = frame;
    @(negedge clk);
    back_take = 1'b0;
    back_busy = 1'b1;
  endtask

  task automatic back_rows(int unsigned rows);
    repeat (rows) begin
      flow_row_done = 1'b1;
      @(negedge clk);
      flow_row_done = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic status_event(status_run_e kind);
    case (kind)
      RUN_DROP: begin
        back_busy     = 1'b0;
        start_request = 1'b1;
        @(negedge clk);
        start_request = 1'b0;
      end
      RUN_DRAIN: draining = 1'b0;
      RUN_ERROR: begin
        axi_error_valid  = 1'b1;
        axi_error_count  = 2'd1;
        axi_error.addr   = 40'h12_3456_7800;
        axi_error.client = 2'd2;
        axi_error.resp   = 2'b10;
        draining         = 1'b1;
        @(negedge clk);
        axi_error_valid = 1'b0;
      end
      RUN_CUT: begin
        stream_events.truncated = 1'b1;
        @(negedge clk);
        stream_events.truncated = 1'b0;
        repeat (3) @(negedge clk);
        front_end = 1'b1;
        @(negedge clk);
        front_end = 1'b0;
      end
      RUN_ROW: begin
        flow_row_done = 1'b1;
        @(negedge clk);
        flow_row_done = 1'b0;
      end
      RUN_FRONT_END: begin
        bp_count  = 32'd17;
        front_end = 1'b1;
        @(negedge clk);
        front_end  = 1'b0;
        front_busy = 1'b0;
      end
      default:   ;
    endcase
  endtask

  task automatic status_run(status_run_e kind, int unsigned delay, logic [11:0] addr,
                            output logic [31:0] value);
    setup_t setup;
    reset_both();
    model_on = kind inside {RUN_ACCEPT, RUN_REJECT, RUN_ERROR, RUN_ABORT, RUN_CUT};
    setup = first_setup();
    if (kind == RUN_REJECT) setup.src_pitch = 16'd256;
    write_setup(setup);
    ref_flag = kind != RUN_ACCEPT;
    prior_valid = kind != RUN_ACCEPT;
    front_busy = kind == RUN_FRONT_END;

    case (kind)
      RUN_ACCEPT, RUN_REJECT: begin
        write_reg(12'h008, 32'd3);
        write_reg(12'h00C, 32'd1);
      end
      RUN_ABORT: write_reg(12'h00C, 32'd2);
      RUN_DROP: begin
        write_reg(12'h008, 32'd1);
        // the pending frame waits behind a busy back end of the same layout
        accept_start("pending frame");
        back_takes(16'h0123);
        model_on = 1'b1;
        pending  = 1'b1;
        @(negedge clk);
      end
      RUN_DRAIN: begin
        draining = 1'b1;
        for (int unsigned frame = 0; frame < 2; frame++) begin
          frame_end_valid   = 1'b1;
          frame_end_outcome = OUTCOME_ABORTED;
          frame_end_number  = 16'(17 + frame);
          @(negedge clk);
        end
        frame_end_valid = 1'b0;
        @(negedge clk);
      end
      RUN_ROW: begin
        write_reg(12'h008, 32'd1);
        accept_start("row run");
        back_take  = 1'b1;
        back_frame = 16'h0123;
        @(negedge clk);
        back_take = 1'b0;
        for (int unsigned row = 0; row < 2; row++) begin
          @(negedge clk);
          flow_row_done = 1'b1;
          @(negedge clk);
          flow_row_done = 1'b0;
        end
        @(negedge clk);
      end
      default:   ;
    endcase

    fork
      status_event(kind);
      begin
        repeat (delay) @(negedge clk);
        read_reg(addr, value);
      end
    join
    model_on = 1'b0;
    ref_flag = 1'b0;
    prior_valid = 1'b0;
    pending = 1'b0;
    front_busy = 1'b0;
    back_busy = 1'b0;
    draining = 1'b0;
    bp_count = '0;
  endtask

  typedef logic [31:0] status_reads_t[STATUS_DELAYS];

  task automatic status_reads(status_run_e kind, logic [11:0] addr, output status_reads_t reads);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_run(kind, delay, addr, reads[delay]);
    end
  endtask

  function automatic void status_check(string what, int unsigned delay, logic good);
    if (!good) fail($sformatf("%s, %0d cycles after the event", what, delay));
  endfunction

  task automatic test_status_events();
    status_reads_t status;
    status_reads_t first;
    status_reads_t second;
    status_reads_t third;
    take_starts = 1'b1;

    // memory-source START accepted: held until counted, counted with its number and prior flag
    status_reads(RUN_ACCEPT, 12'h010, status);
    status_reads(RUN_ACCEPT, 12'h030, first);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("accepted START neither held nor counted", delay,
                   status[delay][4] || first[delay] == 32'd1);
      status_check("accepted START held and counted", delay,
                   !(status[delay][4] && first[delay] == 32'd1));
      status_check("NEXT_FRAME apart from FRAMES_STARTED", delay,
                   (status[delay][31:16] == 16'd1) == (first[delay] == 32'd1));
      status_check("PRIOR_VALID apart from FRAMES_STARTED", delay,
                   status[delay][8] == (first[delay] == 32'd1));
      status_check("accepted START not busy", delay,
                   status[delay][1:0] == 2'b11 || status[delay][4]);
    end
    if (first[STATUS_DELAYS-1] != 32'd1) fail("accepted START not counted");

    // memory-source START rejected
    status_reads(RUN_REJECT, 12'h010, status);
    status_reads(RUN_REJECT, 12'h048, first);
    status_reads(RUN_REJECT, 12'h070, second);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("rejected START neither held nor counted", delay,
                   status[delay][4] || first[delay] == 32'd1);
      status_check("rejected START held and counted", delay,
                   !(status[delay][4] && first[delay] == 32'd1));
      status_check("INVALID_CONFIG apart from FRAMES_REJECTED", delay,
                   second[delay][13] == (first[delay] == 32'd1));
      status_check("REF_VALID apart from FRAMES_REJECTED", delay,
                   status[delay][5] == (first[delay] != 32'd1));
      status_check("PRIOR_VALID apart from FRAMES_REJECTED", delay,
                   status[delay][8] == (first[delay] != 32'd1));
    end
    if (first[STATUS_DELAYS-1] != 32'd1) fail("rejected START not counted");

    // stream start that drops the pending frame
    status_reads(RUN_DROP, 12'h010, status);
    status_reads(RUN_DROP, 12'h030, first);
    status_reads(RUN_DROP, 12'h040, second);
    status_reads(RUN_DROP, 12'h070, third);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("FRAMES_DROPPED apart from FRAMES_STARTED", delay,
                   first[delay] == second[delay] + 32'd1);
      status_check("NEXT_FRAME apart from FRAMES_STARTED", delay,
                   (status[delay][31:16] == 16'd1) == (first[delay] == 32'd2));
      status_check("DROPPED apart from FRAMES_DROPPED", delay,
                   third[delay][12] == (second[delay] == 32'd1));
      status_check("PENDING apart from FRAMES_DROPPED", delay,
                   status[delay][3] == (second[delay] != 32'd1));
      status_check("REF_VALID apart from FRAMES_DROPPED", delay,
                   status[delay][5] == (second[delay] != 32'd1));
      status_check("PRIOR_VALID apart from FRAMES_DROPPED", delay,
                   status[delay][8] == (second[delay] != 32'd1));
    end
    if (second[STATUS_DELAYS-1] != 32'd1) fail("dropped frame not counted");

    // frames aborted in a drain are recorded before DRAINING reads 0
    status_reads(RUN_DRAIN, 12'h010, status);
    status_reads(RUN_DRAIN, 12'h03C, first);
    status_reads(RUN_DRAIN, 12'h020, second);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("drain ended before its frames were recorded", delay,
                   status[delay][6] || first[delay] == 32'd2 && second[delay][31:16] == 16'd18);
      status_check("DRAINING without BUSY", delay, !status[delay][6] || status[delay][0]);
    end
    if (status[STATUS_DELAYS-1][6]) fail("DRAINING still set after the records");

    // an error response: its drain, its capture and the cleared flags in one read
    status_reads(RUN_ERROR, 12'h010, status);
    status_reads(RUN_ERROR, 12'h060, first);
    status_reads(RUN_ERROR, 12'h070, second);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("DRAINING apart from AXI_ERR_INFO.VALID", delay,
                   status[delay][6] == first[delay][0]);
      status_check("AXI_ERROR apart from AXI_ERR_INFO.VALID", delay,
                   second[delay][14] == first[delay][0]);
      status_check("REF_VALID apart from DRAINING", delay, status[delay][5] == !status[delay][6]);
      status_check("PRIOR_VALID apart from DRAINING", delay, status[delay][8] == !status[delay][6]);
    end
    if (!first[STATUS_DELAYS-1][0]) fail("error not captured");

    // an ABORT write clears both flags from the first read after it
    status_reads(RUN_ABORT, 12'h010, status);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("REF_VALID after an ABORT write", delay, !status[delay][5]);
      status_check("PRIOR_VALID after an ABORT write", delay, !status[delay][8]);
    end
    if (!status[STATUS_DELAYS-1][6]) fail("no drain after an ABORT write");

    // a cut frame clears both flags with INT_STATUS.TRUNCATED, before its padding ends
    status_reads(RUN_CUT, 12'h010, status);
    status_reads(RUN_CUT, 12'h070, first);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("REF_VALID apart from TRUNCATED", delay, status[delay][5] == !first[delay][9]);
      status_check("PRIOR_VALID apart from TRUNCATED", delay, status[delay][8] == !first[delay][9]);
    end
    if (!first[STATUS_DELAYS-1][9]) fail("cut not recorded");

    // ROW_PROGRESS reaches the interval with the ROW interrupt
    status_reads(RUN_ROW, 12'h014, first);
    status_reads(RUN_ROW, 12'h070, second);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("ROW apart from ROW_PROGRESS", delay,
                   second[delay][1] == (first[delay] == {16'h0123, 16'd3}));
    end
    if (first[STATUS_DELAYS-1] != {16'h0123, 16'd3}) fail("rows not counted");

    // a row reported in the cycle of a take belongs to the frame before it
    reset_both();
    write_setup(first_setup());
    write_reg(12'h008, 32'd1);
    accept_start("take with a row");
    back_take     = 1'b1;
    back_frame    = 16'h0123;
    flow_row_done = 1'b1;
    @(negedge clk);
    back_take     = 1'b0;
    flow_row_done = 1'b0;
    repeat (2) @(negedge clk);
    expect_reg(12'h014, {16'h0123, 16'd0});

    // BP_CYCLES takes the frame's count as FRONT_BUSY falls
    status_reads(RUN_FRONT_END, 12'h010, status);
    status_reads(RUN_FRONT_END, 12'h01C, first);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("BP_CYCLES apart from FRONT_BUSY", delay,
                   status[delay][1] == (first[delay] != 32'd17));
    end
    if (first[STATUS_DELAYS-1] != 32'd17) fail("BP_CYCLES not taken");
  endtask

  // STATUS shows each engine event whole. Each run repeats one event from
  // reset and reads one register a given number of cycles after it, as the
  // status_events runs do.
  typedef enum {
    WHOLE_TAKE,
    WHOLE_ABORT,
    WHOLE_ENABLE,
    WHOLE_REJECT,
    WHOLE_RESET,
    WHOLE_ERROR,
    WHOLE_LATE_RECORD,
    WHOLE_ABORT_ERROR,
    WHOLE_ERROR_SHORT
  } whole_run_e;

  task automatic whole_event(whole_run_e kind, int unsigned variant);
    case (kind)
      // The back end ends its frame, stays idle for one cycle and takes the
      // pending frame, as the scheduler does. With variant 0 a stream start
      // request meets the end, holds the take, and its accept drops the pending
      // frame.
      WHOLE_TAKE: begin
        back_busy = 1'b0;
        if (variant == 0) begin
          start_request = 1'b1;
          @(negedge clk);
          start_request = 1'b0;
          @(negedge clk);
          pending    = 1'b0;
          front_busy = 1'b1;
        end else begin
          @(negedge clk);
          back_busy = 1'b1;
          pending   = 1'b0;
          back_take = 1'b1;
          @(negedge clk);
          back_take = 1'b0;
        end
      end
      // a stream start rejected, with the front end dropping its beats variant cycles
      // after the answer
      WHOLE_REJECT: begin
        start_request = 1'b1;
        @(negedge clk);
        start_request = 1'b0;
        repeat (variant) @(negedge clk);
        dropping = 1'b1;
      end
      // as the AXI master does, the drain one cycle after the error response and
      // the error one cycle after that
      WHOLE_ERROR: begin
        draining = 1'b1;
        @(negedge clk);
        axi_error_valid  = 1'b1;
        axi_error_count  = 2'd1;
        axi_error.addr   = 40'h12_3456_7800;
        axi_error.client = 2'd2;
        axi_error.resp   = 2'b10;
        @(negedge clk);
        axi_error_valid = 1'b0;
      end
      // an error drain of variant cycles, over before the error shows
      WHOLE_ERROR_SHORT: begin
        draining = 1'b1;
        @(negedge clk);
        axi_error_valid  = 1'b1;
        axi_error_count  = 2'd1;
        axi_error.addr   = 40'h12_3456_7800;
        axi_error.client = 2'd2;
        axi_error.resp   = 2'b10;
        if (variant == 1) draining = 1'b0;
        @(negedge clk);
        axi_error_valid = 1'b0;
        draining        = 1'b0;
      end
      // An error drain that ends while the back end still holds the frame it
      // aborted. As the scheduler does, the back end reports the frame in its
      // last busy cycle.
      WHOLE_LATE_RECORD: begin
        draining = 1'b1;
        @(negedge clk);
        axi_error_valid = 1'b1;
        axi_error_count = 2'd1;
        @(negedge clk);
        axi_error_valid = 1'b0;
        repeat (2) @(negedge clk);
        draining = 1'b0;
        repeat (2) @(negedge clk);
        frame_end_valid   = 1'b1;
        frame_end_outcome = OUTCOME_ABORTED;
        frame_end_number  = 16'h0123;
        @(negedge clk);
        frame_end_valid = 1'b0;
        back_busy       = 1'b0;
      end
      default: ;
    endcase
  endtask

  task automatic whole_run(whole_run_e kind, int unsigned variant, int unsigned delay,
                           logic [11:0] addr, output logic [31:0] value);
    setup_t setup;
    reset_both();
    setup = first_setup();
    if (kind == WHOLE_REJECT) setup.levels = 3'd0;
    write_setup(setup);
    write_reg(12'h008, (kind inside {WHOLE_ABORT, WHOLE_ABORT_ERROR}) ? 32'd3 : 32'd1);
    ref_flag = 1'b1;
    prior_valid = 1'b1;

    case (kind)
      WHOLE_TAKE: begin
        // the frame in the back end and the pending one have the same layout
        accept_start("frame in the back end");
        back_takes(16'h0123);
        back_rows(2);
        pending = 1'b1;
        repeat (2) @(negedge clk);
      end
      WHOLE_ABORT, WHOLE_ABORT_ERROR: begin
        // frames in flight and a START held behind the busy front end
        model_on    = 1'b1;
        take_starts = 1'b0;
        front_busy  = 1'b1;
        back_busy   = 1'b1;
        write_reg(12'h00C, 32'd1);
        expect_reg(12'h010, 32'h0000_0137);
      end
      WHOLE_ENABLE: begin
        enable_model = 1'b1;
        expect_reg(12'h010, 32'h0123_0120);
      end
      WHOLE_REJECT, WHOLE_ERROR, WHOLE_ERROR_SHORT: model_on = 1'b1;
      WHOLE_LATE_RECORD: begin
        accept_start("frame in flight");
        back_takes(16'h0123);
        repeat (2) @(negedge clk);
      end
      WHOLE_RESET: begin
        // an engine whose status outputs are not reset with rst_n
        front_busy = 1'b1;
        back_busy  = 1'b1;
        pending    = 1'b1;
        draining   = 1'b1;
        dropping   = 1'b1;
        bp_count   = 32'd17;
        front_end  = 1'b1;
        @(negedge clk);
        front_end = 1'b0;
        rst_pin   = 1'b0;
        @(negedge clk);
      end
      default: ;
    endcase

    fork
      begin
        case (kind)
          WHOLE_ABORT, WHOLE_ABORT_ERROR: write_reg(12'h00C, 32'd2);
          WHOLE_ENABLE: write_reg(12'h008, 32'd0);
          default: whole_event(kind, variant);
        endcase
        // a read after a command follows its write back to back
        if (kind inside {WHOLE_ABORT, WHOLE_ABORT_ERROR, WHOLE_ENABLE}) begin
          repeat (delay) @(negedge clk);
          read_reg(addr, value);
        end
      end
      // an error response one cycle before the ABORT write completes, or in its cycle
      if (kind == WHOLE_ABORT_ERROR) begin
        repeat (variant) @(negedge clk);
        draining = 1'b1;
        @(negedge clk);
        axi_error_valid = 1'b1;
        axi_error_count = 2'd1;
        @(negedge clk);
        axi_error_valid = 1'b0;
      end
      // a stream start answered around the CTRL write
      if (kind == WHOLE_ENABLE && variant != 0) begin
        repeat (variant - 1) @(negedge clk);
        start_request = 1'b1;
        @(negedge clk);
        start_request = 1'b0;
      end
      // the read waits through rst_n and completes in the first cycle after it
      if (kind == WHOLE_RESET) begin
        repeat (4) @(negedge clk);
        #0.3 rst_pin = 1'b1;
      end
      if (!(kind inside {WHOLE_ABORT, WHOLE_ABORT_ERROR, WHOLE_ENABLE})) begin
        repeat (delay) @(negedge clk);
        read_reg(addr, value);
      end
    join

    model_on = 1'b0;
    enable_model = 1'b0;
    take_starts = 1'b0;
    ref_flag = 1'b0;
    prior_valid = 1'b0;
    front_busy = 1'b0;
    back_busy = 1'b0;
    pending = 1'b0;
    draining = 1'b0;
    dropping = 1'b0;
    bp_count = '0;
  endtask

  typedef logic [31:0] whole_reads_t[STATUS_DELAYS];

  task automatic whole_reads(whole_run_e kind, int unsigned variant, logic [11:0] addr,
                             output whole_reads_t reads);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      whole_run(kind, variant, delay, addr, reads[delay]);
    end
  endtask

  // rules of every STATUS read
  function automatic void whole_check_status(string what, int unsigned delay, logic [31:0] value);
    status_check($sformatf("%s: PENDING with BACK_BUSY 0 in 0x%08h", what, value), delay,
                 !(value[3] && !value[2]));
    status_check($sformatf("%s: frame or drain without BUSY in 0x%08h", what, value), delay,
                 value[0] || (value[3:1] == 3'b000 && !value[6]));
  endfunction

  // the take of a pending frame after one idle cycle, and a pending frame dropped by a
  // start that holds the take
  task automatic test_status_take();
    whole_reads_t status;
    whole_reads_t rows;
    whole_reads(WHOLE_TAKE, 0, 12'h010, status);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      whole_check_status("drop", delay, status[delay]);
      status_check($sformatf("drop: frame shown taken in 0x%08h", status[delay]), delay,
                   status[delay][3] || status[delay][1]);
      status_check($sformatf("drop: back end shown free while pending in 0x%08h", status[delay]),
                   delay, status[delay][2] || status[delay][1]);
    end
    if (status[STATUS_DELAYS-1][3:1] != 3'b001) fail("drop not shown");
    whole_reads(WHOLE_TAKE, 1, 12'h010, status);
    whole_reads(WHOLE_TAKE, 1, 12'h014, rows);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      whole_check_status("take", delay, status[delay]);
      status_check($sformatf("take: ROW_PROGRESS 0x%08h apart from PENDING", rows[delay]), delay,
                   rows[delay] == (status[delay][3] ? {16'h0123, 16'd2} : {16'h0123, 16'd0}));
      status_check("take: back end shown free", delay, status[delay][2]);
      if (delay > 0 && status[delay-1][3] == 1'b0) begin
        status_check("take: PENDING shown again", delay, !status[delay][3]);
      end
    end
    if (status[STATUS_DELAYS-1][3:2] != 2'b01) fail("take not shown");
  endtask

  // The back end ends frame 0x0123 after two rows while frame 0x0124 waits, and an
  // event around the idle cycle that follows decides whether the scheduler takes it.
  typedef enum {
    TAKE_ABORT,
    TAKE_ERROR,
    TAKE_HELD_REJECT,
    TAKE_END_REJECT,
    TAKE_SHORT_ERROR,
    TAKE_END_ERROR
  } take_run_e;

  take_run_e take_drains[4] = '{TAKE_ABORT, TAKE_ERROR, TAKE_SHORT_ERROR, TAKE_END_ERROR};
  take_run_e take_rejects[2] = '{TAKE_HELD_REJECT, TAKE_END_REJECT};
  logic take_idle = 1'b0;

  task automatic take_setup(take_run_e kind);
    reset_both();
    write_setup(first_setup());
    write_reg(12'h008, 32'd1);
    accept_start("frame in the back end");
    back_takes(16'h0123);
    back_rows(2);
    next_frame = 16'h0124;
    accept_start("pending frame");
    next_frame = 16'h0125;
    pending    = 1'b1;

    // no levels, so that the next start is rejected, once the check has taken them
    if (kind inside {TAKE_HELD_REJECT, TAKE_END_REJECT}) begin
      write_reg(12'h084, 32'd0);
      @(negedge clk);
    end
  endtask

  // last busy cycle of 0x0123, with its record, then the idle cycle
  task automatic take_frame_end();
    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_COMPLETE;
    frame_end_number  = 16'h0123;
    @(negedge clk);
    frame_end_valid = 1'b0;
    back_busy       = 1'b0;
    back_frame      = 16'h0124;
    take_idle       = 1'b1;
  endtask

  task automatic take_event(take_run_e kind);
    case (kind)
      // The AXI master halts one cycle after the ABORT command, here in the idle
      // cycle, and the scheduler sends 0x0124 to its abort instead of taking it.
      TAKE_ABORT: begin
        fork
          write_reg(12'h00C, 32'd2);
          begin
            do @(negedge clk); while (!cmd.abort_frame);
            take_frame_end();
            draining = 1'b1;
            @(negedge clk);
            back_busy = 1'b1;
            pending   = 1'b0;
          end
        join
      end
      // An error response halts the AXI master in the idle cycle, and the error
      // follows one cycle later. The short form drains for one cycle, over before
      // the error shows.
      TAKE_ERROR, TAKE_SHORT_ERROR: begin
        take_frame_end();
        draining = 1'b1;
        @(negedge clk);
        if (kind == TAKE_SHORT_ERROR) draining = 1'b0;
        back_busy       = 1'b1;
        pending         = 1'b0;
        axi_error_valid = 1'b1;
        axi_error_count = 2'd1;
        @(negedge clk);
        axi_error_valid = 1'b0;
      end
      // An error drain that starts in the back end's last cycle removes 0x0124 from the
      // queue there, so the back end stays idle after 0x0123.
      TAKE_END_ERROR: begin
        draining = 1'b1;
        take_frame_end();
        pending         = 1'b0;
        axi_error_valid = 1'b1;
        axi_error_count = 2'd1;
        @(negedge clk);
        axi_error_valid = 1'b0;
      end
      // a start request in the idle cycle holds the take, and the take follows its reject
      TAKE_HELD_REJECT: begin
        take_frame_end();
        start_request = 1'b1;
        @(negedge clk);
        start_request = 1'b0;
        @(negedge clk);
        back_take = 1'b1;
        back_busy = 1'b1;
        pending   = 1'b0;
        @(negedge clk);
        back_take = 1'b0;
      end
      // a start rejected in the last busy cycle, and the take after the idle cycle
      TAKE_END_REJECT: begin
        start_request = 1'b1;
        @(negedge clk);
        start_request = 1'b0;
        take_frame_end();
        @(negedge clk);
        back_take = 1'b1;
        back_busy = 1'b1;
        pending   = 1'b0;
        @(negedge clk);
        back_take = 1'b0;
      end
      default: ;
    endcase
  endtask

  // one read, a given number of cycles after the start of the idle cycle
  task automatic take_run(take_run_e kind, int unsigned delay, logic [11:0] addr,
                          output logic [31:0] value);
    take_setup(kind);
    fork
      take_event(kind);
      begin
        wait (take_idle);
        repeat (delay) @(negedge clk);
        read_reg(addr, value);
      end
    join
    take_idle  = 1'b0;
    back_busy  = 1'b0;
    pending    = 1'b0;
    draining   = 1'b0;
    back_frame = '0;
    next_frame = 16'h0123;
  endtask

  typedef logic [31:0] take_reads_t[STATUS_DELAYS];

  // STATUS and ROW_PROGRESS of one run at every delay, with the rules of every take:
  // the back end is shown busy throughout unless the drain removed the pending frame,
  // and PENDING, once 0, stays 0
  task automatic take_reads(take_run_e kind, string what, output take_reads_t status,
                            output take_reads_t rows);
    logic [1:0] last_busy;
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      take_run(kind, delay, 12'h010, status[delay]);
      take_run(kind, delay, 12'h014, rows[delay]);
    end
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      whole_check_status(what, delay, status[delay]);
      status_check($sformatf("%s: back end shown free in 0x%08h", what, status[delay]), delay,
                   status[delay][2] || kind == TAKE_END_ERROR && status[delay][6]);
      if (delay > 0 && !status[delay-1][3]) begin
        status_check($sformatf("%s: PENDING shown again in 0x%08h", what, status[delay]), delay,
                     !status[delay][3]);
      end
    end
    last_busy = (kind == TAKE_END_ERROR) ? 2'b00 : 2'b01;
    if (status[STATUS_DELAYS-1][3:2] != last_busy) begin
      fail($sformatf("%s: STATUS 0x%08h at the end", what, status[STATUS_DELAYS-1]));
    end
  endtask

  // A drain that reaches the idle cycle aborts the pending frame, which the back end
  // never takes, so ROW_PROGRESS keeps showing the frame before it. PENDING falls
  // in the read that first shows the drain.
  task automatic test_status_take_drain();
    take_reads_t status;
    take_reads_t rows;
    foreach (take_drains[index]) begin
      take_reads(take_drains[index], take_drains[index].name(), status, rows);
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        status_check($sformatf("%s: ROW_PROGRESS 0x%08h", take_drains[index].name(), rows[delay]),
                     delay, rows[delay] == {16'h0123, 16'd2});
        if (delay == 0 || status[delay-1][3]) begin
          status_check($sformatf(
                       "%s: PENDING falls without the drain in 0x%08h",
                       take_drains[index].name(),
                       status[delay]
                       ), delay, status[delay][3] || status[delay][6]);
        end
      end
    end
  endtask

  // A rejected start lets the take through one cycle later. ROW_PROGRESS shows the
  // new frame with 0 rows in the read in which PENDING falls, and never goes back.
  task automatic test_status_take_reject();
    take_reads_t status;
    take_reads_t rows;
    foreach (take_rejects[index]) begin
      take_reads(take_rejects[index], take_rejects[index].name(), status, rows);
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        status_check($sformatf(
                     "%s: ROW_PROGRESS 0x%08h apart from PENDING in 0x%08h",
                     take_rejects[index].name(),
                     rows[delay],
                     status[delay]
                     ), delay,
                     rows[delay] == (status[delay][3] ? {16'h0123, 16'd2} : {16'h0124, 16'd0}));
        if (delay > 0 && rows[delay-1] == {16'h0124, 16'd0}) begin
          status_check($sformatf(
                       "%s: ROW_PROGRESS back to 0x%08h", take_rejects[index].name(), rows[delay]),
                       delay, rows[delay] == {16'h0124, 16'd0});
        end
      end
      if (rows[STATUS_DELAYS-1] != {16'h0124, 16'd0}) begin
        fail($sformatf("%s: take not shown", take_rejects[index].name()));
      end
    end
  endtask

  // Frame 0x0124 waits behind 0x0123 in the back end when an ABORT write or an error
  // drain ends it. As in the engine, the AXI master halts one cycle after the command
  // and the scheduler removes the pending frame one cycle after the halt.
  typedef enum {
    PEND_ABORT,
    PEND_ABORT_SHORT,
    PEND_ABORT_TAKE,
    PEND_ERROR_REJECT,
    PEND_ABORT_START
  } pend_run_e;

  // cycle of the stream start request, from the cycle of the ABORT write, and its answer
  int unsigned pend_start_at = 0;
  logic pend_start_accepted = 1'b0;

  localparam int unsigned PEND_DELAYS = 20;

  // the back end ends both frames aborted after the drain, in frame order
  task automatic pend_records();
    frame_end_valid   = 1'b1;
    frame_end_outcome = OUTCOME_ABORTED;
    frame_end_number  = 16'h0123;
    @(negedge clk);
    frame_end_number = 16'h0124;
    back_busy        = 1'b0;
    @(negedge clk);
    frame_end_valid = 1'b0;
  endtask

  task automatic pend_event(pend_run_e kind);
    case (kind)
      // a drain of ten cycles, or of one
      PEND_ABORT, PEND_ABORT_SHORT: begin
        wait (psel && penable);
        repeat (2) @(negedge clk);
        draining = 1'b1;
        @(negedge clk);
        pending = 1'b0;
        if (kind == PEND_ABORT) repeat (9) @(negedge clk);
        draining = 1'b0;
        @(negedge clk);
        pend_records();
      end
      // a drain of one cycle and a stream start answered around it, which holds the
      // status copy for a cycle
      PEND_ABORT_START: begin
        wait (psel && penable);
        fork
          begin
            repeat (pend_start_at) @(negedge clk);
            start_request = 1'b1;
            @(negedge clk);
            start_request = 1'b0;
          end
          begin
            repeat (2) @(negedge clk);
            draining = 1'b1;
            @(negedge clk);
            pending  = 1'b0;
            draining = 1'b0;
            @(negedge clk);
            pend_records();
          end
        join
      end
      // 0x0123 ends at the edge of the write, and the scheduler takes 0x0124 in the
      // idle cycle after it, before the halt reaches it
      PEND_ABORT_TAKE: begin
        wait (psel && penable);
        frame_end_valid   = 1'b1;
        frame_end_outcome = OUTCOME_COMPLETE;
        frame_end_number  = 16'h0123;
        @(negedge clk);
        frame_end_valid = 1'b0;
        back_busy       = 1'b0;
        back_frame      = 16'h0124;
        @(negedge clk);
        back_take = 1'b1;
        back_busy = 1'b1;
        pending   = 1'b0;
        draining  = 1'b1;
        @(negedge clk);
        back_take = 1'b0;
        repeat (9) @(negedge clk);
        draining = 1'b0;
        @(negedge clk);
        frame_end_valid   = 1'b1;
        frame_end_outcome = OUTCOME_ABORTED;
        frame_end_number  = 16'h0124;
        @(negedge clk);
        frame_end_valid = 1'b0;
        back_busy       = 1'b0;
      end
      // a stream start requested in the first cycle of an error drain and rejected
      PEND_ERROR_REJECT: begin
        draining      = 1'b1;
        start_request = 1'b1;
        @(negedge clk);
        start_request   = 1'b0;
        pending         = 1'b0;
        axi_error_valid = 1'b1;
        axi_error_count = 2'd1;
        @(negedge clk);
        axi_error_valid = 1'b0;
        repeat (8) @(negedge clk);
        draining = 1'b0;
        @(negedge clk);
        pend_records();
      end
      default: ;
    endcase
  endtask

  // one read, back to back after the ABORT write or from the start of the drain
  task automatic pend_run(pend_run_e kind, int unsigned delay, logic [11:0] addr,
                          output logic [31:0] value);
    logic reject;
    reject = kind == PEND_ERROR_REJECT || kind == PEND_ABORT_START && !pend_start_accepted;
    take_setup(reject ? TAKE_HELD_REJECT : TAKE_ABORT);
    fork
      pend_event(kind);
      begin
        if (kind != PEND_ERROR_REJECT) write_reg(12'h00C, 32'd2);
        repeat (delay) @(negedge clk);
        read_reg(addr, value);
      end
    join
    repeat (4) @(negedge clk);
    back_busy  = 1'b0;
    pending    = 1'b0;
    draining   = 1'b0;
    back_frame = '0;
    next_frame = 16'h0123;
  endtask

  typedef logic [31:0] pend_reads_t[PEND_DELAYS];

  // STATUS, ROW_PROGRESS and AXI_ERR_INFO at every delay. From the first read that
  // shows the drain, no read shows the pending frame, neither waiting nor taken.
  task automatic pend_reads(pend_run_e kind);
    pend_reads_t status;
    pend_reads_t rows;
    pend_reads_t info;
    string what;
    logic drain_seen;
    logic error_seen;
    what = kind.name();
    if (kind == PEND_ABORT_START) begin
      what = $sformatf(
          "%s, start %s in cycle %0d",
          what,
          pend_start_accepted ? "accepted" : "rejected",
          pend_start_at
      );
    end
    for (int unsigned delay = 0; delay < PEND_DELAYS; delay++) begin
      pend_run(kind, delay, 12'h010, status[delay]);
      pend_run(kind, delay, 12'h014, rows[delay]);
      pend_run(kind, delay, 12'h060, info[delay]);
    end
    drain_seen = 1'b0;
    error_seen = 1'b0;
    for (int unsigned delay = 0; delay < PEND_DELAYS; delay++) begin
      whole_check_status(what, delay, status[delay]);
      drain_seen = drain_seen || status[delay][6];
      status_check($sformatf("%s: PENDING with DRAINING in 0x%08h", what, status[delay]), delay,
                   !(status[delay][3] && status[delay][6]));
      status_check($sformatf("%s: PENDING after the drain showed in 0x%08h", what, status[delay]),
                   delay, !(drain_seen && status[delay][3]));
      status_check($sformatf("%s: ROW_PROGRESS 0x%08h", what, rows[delay]), delay,
                   rows[delay] == {16'h0123, 16'd2});
      if (kind == PEND_ERROR_REJECT) begin
        // the reads before the error shows the frame pending, the first read of it the drain
        if (!error_seen) begin
          status_check(
              $sformatf(
              "%s: STATUS 0x%08h with AXI_ERR_INFO 0x%08h", what, status[delay], info[delay]),
              delay,
              info[delay][0] ? status[delay][6:3] == 4'b1000 : status[delay][6:3] == 4'b0001);
        end
        error_seen = error_seen || info[delay][0];
      end else begin
        status_check($sformatf("%s: PENDING after the ABORT write in 0x%08h", what, status[delay]),
                     delay, !status[delay][3]);
      end
    end
    if (!drain_seen) fail($sformatf("%s: drain not shown", what));
    if (kind == PEND_ERROR_REJECT && !error_seen) fail($sformatf("%s: error not captured", what));
    if (status[PEND_DELAYS-1][8:0] != '0) begin
      fail($sformatf("%s: STATUS 0x%08h at the end", what, status[PEND_DELAYS-1]));
    end
  endtask

  task automatic test_status_abort_pending();
    pend_reads(PEND_ABORT);
  endtask

  task automatic test_status_abort_pending_short();
    pend_reads(PEND_ABORT_SHORT);
  endtask

  task automatic test_status_abort_take();
    pend_reads(PEND_ABORT_TAKE);
  endtask

  task automatic test_status_error_reject();
    pend_reads(PEND_ERROR_REJECT);
  endtask

  task automatic test_status_abort_start();
    for (int accepted = 0; accepted < 2; accepted++) begin
      for (int unsigned start_at = 0; start_at < 4; start_at++) begin
        pend_start_accepted = accepted != 0;
        pend_start_at = start_at;
        pend_reads(PEND_ABORT_START);
      end
    end
  endtask

  // ABORT with frames in flight and a START held: the first read after the write shows
  // the drain, the discarded START and both flags cleared
  task automatic test_status_abort();
    whole_reads_t status;
    whole_reads(WHOLE_ABORT, 0, 12'h010, status);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      whole_check_status("abort", delay, status[delay]);
      status_check($sformatf("abort shown in part in 0x%08h", status[delay]), delay,
                   status[delay][8:4] == 5'b00100);
    end
  endtask

  // ENABLE cleared, alone and with a stream start answered around the write
  task automatic test_status_enable();
    whole_reads_t status;
    for (int unsigned offset = 0; offset <= 4; offset++) begin
      whole_reads(WHOLE_ENABLE, offset, 12'h010, status);
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        status_check($sformatf("REF_VALID after ENABLE cleared, start at %0d", offset), delay,
                     !status[delay][5]);
        status_check($sformatf("PRIOR_VALID after ENABLE cleared, start at %0d", offset), delay,
                     !status[delay][8]);
      end
    end
  endtask

  // A rejected stream start whose beats the front end drops from the second cycle
  // after the answer. DROPPING rises in the read that shows the count.
  task automatic test_status_reject_drop();
    whole_reads_t status;
    whole_reads_t count;
    for (int unsigned lag = 2; lag <= 2; lag++) begin
      whole_reads(WHOLE_REJECT, lag, 12'h010, status);
      whole_reads(WHOLE_REJECT, lag, 12'h048, count);
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        status_check($sformatf("DROPPING apart from FRAMES_REJECTED, drop after %0d", lag), delay,
                     status[delay][7] == (count[delay] == 32'd1));
        status_check($sformatf("REF_VALID apart from FRAMES_REJECTED, drop after %0d", lag), delay,
                     status[delay][5] == (count[delay] != 32'd1));
        status_check($sformatf("PRIOR_VALID apart from FRAMES_REJECTED, drop after %0d", lag),
                     delay, status[delay][8] == (count[delay] != 32'd1));
      end
      if (count[STATUS_DELAYS-1] != 32'd1) fail("rejected start not counted");
    end
  endtask

  // an error response meeting the ABORT write: the drain shows from the first
  // read after the write, without a gap
  task automatic test_status_abort_error();
    whole_reads_t status;
    for (int unsigned offset = 0; offset <= 3; offset++) begin
      whole_reads(WHOLE_ABORT_ERROR, offset, 12'h010, status);
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        status_check($sformatf("abort with an error at %0d: 0x%08h", offset, status[delay]), delay,
                     status[delay][8:4] == 5'b00100);
      end
    end
  endtask

  // an AXI error: the drain, the cleared flags and the error's records in one read
  task automatic test_status_error();
    whole_reads_t status;
    whole_reads_t info;
    whole_reads(WHOLE_ERROR, 0, 12'h010, status);
    whole_reads(WHOLE_ERROR, 0, 12'h060, info);
    for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
      status_check("DRAINING apart from AXI_ERR_INFO.VALID", delay,
                   status[delay][6] == info[delay][0]);
      status_check("REF_VALID apart from AXI_ERR_INFO.VALID", delay,
                   status[delay][5] == !info[delay][0]);
      status_check("PRIOR_VALID apart from AXI_ERR_INFO.VALID", delay,
                   status[delay][8] == !info[delay][0]);
    end
    if (!info[STATUS_DELAYS-1][0]) fail("error not captured");
  endtask

  // An error drain of one or two cycles ends before the error shows. The read that
  // first shows the error shows DRAINING 1 and both flags cleared, and the reads
  // before it show neither.
  task automatic test_status_error_short();
    whole_reads_t status;
    whole_reads_t info;
    for (int unsigned cycles = 1; cycles <= 2; cycles++) begin
      logic shown;
      whole_reads(WHOLE_ERROR_SHORT, cycles, 12'h010, status);
      whole_reads(WHOLE_ERROR_SHORT, cycles, 12'h060, info);
      shown = 1'b0;
      for (int unsigned delay = 0; delay < STATUS_DELAYS; delay++) begin
        if (!shown && info[delay][0]) begin
          status_check(
              $sformatf(
              "%0d-cycle drain: first read of the error gave STATUS 0x%08h", cycles, status[delay]),
              delay, status[delay][8:5] == 4'b0010);
        end else if (!shown) begin
          status_check(
              $sformatf(
              "%0d-cycle drain: STATUS 0x%08h before the error shows", cycles, status[delay]),
              delay, status[delay][8:5] == 4'b1001);
        end else begin
          status_check($sformatf("%0d-cycle drain: flags back in 0x%08h", cycles, status[delay]),
                       delay, status[delay][5] == 1'b0 && status[delay][8] == 1'b0);
        end
        shown = shown || info[delay][0];
      end
      if (!shown) fail($sformatf("%0d-cycle drain: error not captured", cycles));
    end
  endtask

  // A frame that the back end still holds when the drain ends is recorded after
  // DRAINING falls, and BUSY stays 1 up to the record
  localparam int unsigned LATE_DELAYS = 10;

  task automatic test_status_late_record();
    logic [31:0] status      [LATE_DELAYS];
    logic [31:0] aborted     [LATE_DELAYS];
    logic        drain_shown;
    for (int unsigned delay = 0; delay < LATE_DELAYS; delay++) begin
      whole_run(WHOLE_LATE_RECORD, 0, delay, 12'h010, status[delay]);
      whole_run(WHOLE_LATE_RECORD, 0, delay, 12'h03C, aborted[delay]);
    end
    drain_shown = 1'b0;
    for (int unsigned delay = 0; delay < LATE_DELAYS; delay++) begin
      drain_shown = drain_shown || status[delay][6];
      status_check($sformatf("frame recorded while DRAINING reads 1 in 0x%08h", status[delay]),
                   delay, !status[delay][6] || aborted[delay] == 32'd0);
      status_check($sformatf("BUSY 0 before the record in 0x%08h", status[delay]), delay,
                   status[delay][0] || aborted[delay] == 32'd1);
    end
    if (!drain_shown) fail("drain not shown");
    if (aborted[LATE_DELAYS-1] != 32'd1) fail("aborted frame not recorded");
    if (status[LATE_DELAYS-1][6] || status[LATE_DELAYS-1][0]) begin
      fail($sformatf("STATUS 0x%08h after the record", status[LATE_DELAYS-1]));
    end
  endtask

  // the first read after rst_n shows the engine's reset state
  task automatic test_status_reset();
    logic [31:0] value;
    logic [11:0] addrs [3];
    addrs = '{12'h010, 12'h018, 12'h01C};
    foreach (addrs[index]) begin
      whole_run(WHOLE_RESET, 0, 0, addrs[index], value);
      if (value !== 32'd0) begin
        fail($sformatf("first read of %h after rst_n gave %h, expected 0", addrs[index], value));
      end
    end
  endtask

  // coarsest-level width as the specification's level sizes give it
  function automatic int unsigned coarse_width(int unsigned width, int unsigned levels);
    int unsigned size;
    size = width;
    for (int unsigned level = 1; level < levels; level++) size = (size + 1) / 2;
    return size;
  endfunction

  function automatic int unsigned prior_max_width();
    int unsigned size;
    size = MAX_WIDTH;
    for (int unsigned level = 1; level < MAX_LEVELS; level++) size = (size + 1) / 2;
    return size;
  endfunction

  // the prior registers: reset values, masks, strobes and shadow copies
  task automatic test_prior_registers();
    setup_t value;
    dof_cfg_t want;
    logic [31:0] masks[3];
    logic [11:0] addrs[3];
    reset_both();

    // reset values
    expect_reg(12'h04C, 32'd0);
    expect_reg(12'h200, 32'd0);
    expect_reg(12'h204, 32'd0);
    expect_reg(12'h010, 32'h0123_0000);
    expect_reg(12'h020, 32'd0);
    expect_reg(12'h084, 32'd0);

    // every byte lane alone, then all of them
    addrs = '{12'h084, 12'h200, 12'h204};
    masks = '{32'h00FF_7337, 32'hFFFF_FFC0, 32'h0000_FFC0};
    foreach (addrs[index]) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        write_reg(addrs[index], 32'hFFFF_FFFF, 4'(1 << lane));
        expect_reg(addrs[index], masks[index] & (32'hFF << (8 * lane)));
        write_reg(addrs[index], 32'd0);
      end
      write_reg(addrs[index], 32'hFFFF_FFFF);
      expect_reg(addrs[index], masks[index]);
      write_reg(addrs[index], 32'd0);
      expect_reg(addrs[index], 32'd0);
    end
    write_reg(12'h084, 32'h0000_4000);
    expect_reg(12'h084, 32'h0000_4000);
    write_reg(12'h084, 32'd0);

    // FRAMES_PRIOR is read only
    write_reg(12'h04C, 32'hFFFF_FFFF);
    expect_reg(12'h04C, 32'd0);

    // STATUS.PRIOR_VALID shows the flag
    prior_valid = 1'b1;
    expect_reg(12'h010, 32'h0123_0100);
    prior_valid = 1'b0;
    expect_reg(12'h010, 32'h0123_0000);

    // a start copies the three fields, later writes reach only later starts
    value = second_setup();
    write_setup(value);
    write_reg(12'h008, 32'd1);
    accept_start("prior fields");
    want = expected_cfg(value);
    if (!cfg_front.prior_enable || cfg_front.prior_offset != OFFSET_W'(value.prior_offset)
        || cfg_front.prior_pitch != PITCH_W'(value.prior_pitch) || cfg_front !== want) begin
      fail("front copy differs from the prior registers");
    end
    write_reg(12'h084, 32'h0021_0311);
    write_reg(12'h200, 32'h0BAD_0040);
    write_reg(12'h204, 32'h0000_1000);
    if (cfg_front !== want) fail("front copy followed a prior register write");
    back_take  = 1'b1;
    back_frame = 16'h0123;
    @(negedge clk);
    back_take = 1'b0;
    if (cfg_back !== want) fail("back copy differs from the front copy of the prior fields");

    // CFG_HOLD keeps the old fields, and the next start without it takes the new ones
    write_reg(12'h008, 32'd5);
    accept_start("prior fields under CFG_HOLD");
    if (cfg_front !== want) fail("start under CFG_HOLD took the new prior registers");
    write_reg(12'h008, 32'd1);
    accept_start("prior fields after CFG_HOLD");
    if (cfg_front.prior_enable || cfg_front.prior_offset != OFFSET_W'(32'h0BAD_0040)
        || cfg_front.prior_pitch != PITCH_W'(16'h1000)) begin
      fail("start after CFG_HOLD did not take the new prior registers");
    end
    if (cfg_back !== want) fail("back copy followed a later start");

    // engine reset keeps the registers, register-file reset clears them
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    wait_released();
    expect_reg(12'h200, 32'h0BAD_0040);
    expect_reg(12'h204, 32'h0000_1000);
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    presetn_pin = 1'b1;
    wait_released();
    expect_reg(12'h084, 32'd0);
    expect_reg(12'h200, 32'd0);
    expect_reg(12'h204, 32'd0);
  endtask

  // the coarsest width and PRIOR_PITCH against the prior map limits
  task automatic check_prior_start(int unsigned width, int unsigned levels, logic enable,
                                   int unsigned pitch);
    setup_t value;
    logic want;
    logic accepted;
    logic [31:0] rejected_before;
    logic [31:0] rejected_after;
    int unsigned coarse;
    value = first_setup();
    value.width = 12'(width);
    value.height = 12'd1080;
    value.levels = 3'(levels);
    value.prior_enable = enable;
    value.prior_pitch = 16'(pitch);
    value.flow_pitch = 16'hFFC0;
    for (int level = 0; level < MAX_LEVELS; level++) value.pitch[level] = 16'hFFC0;
    write_setup(value);
    write_reg(12'h070, 32'hFFFF_FFFF);
    read_reg(12'h048, rejected_before);
    coarse = coarse_width(width, levels);
    want   = !enable || coarse <= prior_max_width() && pitch >= 4 * coarse;
    request_start(accepted);
    read_reg(12'h048, rejected_after);
    if (accepted !== want) begin
      fail($sformatf(
           "WIDTH %0d LEVELS %0d PRIOR_ENABLE %0d PRIOR_PITCH %0d: start %s",
           width,
           levels,
           enable,
           pitch,
           accepted ? "accepted" : "rejected"
           ));
    end
    if (!want) begin
      if (rejected_after != rejected_before + 1) fail("rejected start not counted");
      expect_reg(12'h070, 32'h0000_2000);
    end else if (cfg_front !== expected_cfg(value)) begin
      fail("accepted start did not copy the registers");
    end
  endtask

  task automatic test_prior_check();
    logic [MAX_LEVELS:1] accepted_1920;
    reset_both();
    write_reg(12'h008, 32'd1);

    // 1920 wide at every level count, with and without the map
    for (int unsigned levels = 1; levels <= MAX_LEVELS; levels++) begin
      check_prior_start(1920, levels, 1'b1, 32'hFFC0);
      accepted_1920[levels] = coarse_width(1920, levels) <= prior_max_width();
      check_prior_start(1920, levels, 1'b0, 0);
    end
    if (MAX_WIDTH == 1920 && MAX_LEVELS == 4 && accepted_1920 != 4'b1000) begin
      fail("the default build does not take LEVELS 4 alone at 1920 wide");
    end

    // PRIOR_PITCH at 4 x W(L-1), which is 960 at 1920 wide and L = 4, and one step below
    check_prior_start(1920, MAX_LEVELS, 1'b1, 4 * coarse_width(1920, MAX_LEVELS));
    check_prior_start(1920, MAX_LEVELS, 1'b1, 4 * coarse_width(1920, MAX_LEVELS) - 64);
    check_prior_start(1920, MAX_LEVELS, 1'b0, 4 * coarse_width(1920, MAX_LEVELS) - 64);

    // coarsest widths rounded up
    check_prior_start(1000, 4, 1'b1, 512);
    check_prior_start(1000, 4, 1'b1, 448);
    check_prior_start(1000, 3, 1'b1, 1024);
    check_prior_start(968, 3, 1'b1, 1024);
    check_prior_start(1912, 4, 1'b1, 960);
    check_prior_start(1912, 4, 1'b1, 896);
    check_prior_start(17, 2, 1'b1, 64);
    check_prior_start(17, 2, 1'b1, 0);
  endtask

  // PRIOR_OFFSET and PRIOR_PITCH belong to the layout whatever PRIOR_ENABLE is
  task automatic test_prior_layout();
    setup_t value;
    setup_t moved;
    reset_both();
    write_reg(12'h008, 32'd1);
    for (int unsigned enable = 0; enable < 2; enable++) begin
      for (int unsigned which = 0; which < 2; which++) begin
        for (int unsigned busy = 0; busy < 3; busy++) begin
          value = second_setup();
          value.prior_enable = 1'(enable);
          moved = value;
          if (which == 0) moved.prior_offset = value.prior_offset + 32'h40;
          else moved.prior_pitch = value.prior_pitch + 16'h40;

          // the frame in flight, in the front end, pending or in the back end
          write_setup(value);
          accept_start("frame in flight");
          back_take  = 1'b1;
          back_frame = 16'h0123;
          @(negedge clk);
          back_take  = 1'b0;
          front_busy = busy == 0;
          pending    = busy == 1;
          back_busy  = busy != 0;
          write_setup(moved);

          // The scheduler takes a pending frame in the cycle after the back end
          // becomes free, so the check sees the pending frame alone only in the
          // cycle before a request that meets the take.
          if (busy == 1) back_busy = 1'b0;
          fork
            expect_start($sformatf(
                         "prior %s changed in flight (%0d, PRIOR_ENABLE %0d)",
                         which == 0 ? "offset" : "pitch",
                         busy,
                         enable
                         ), 1'b0);
            if (busy == 1) begin
              @(negedge clk);
              back_take = 1'b1;
              back_busy = 1'b1;
              pending   = 1'b0;
              @(negedge clk);
              back_take = 1'b0;
            end
          join
          if (cfg_front !== expected_cfg(value)) fail("rejected layout change reached the copy");

          // PRIOR_ENABLE alone is not part of the layout
          value.prior_enable = !value.prior_enable;
          write_setup(value);
          expect_start("PRIOR_ENABLE changed in flight", 1'b1);
          front_busy = 1'b0;
          pending    = 1'b0;
          back_busy  = 1'b0;
          write_setup(moved);
          expect_start("prior map moved while idle", 1'b1);
          if (cfg_front !== expected_cfg(moved)) fail("idle layout change did not copy");
        end
      end
    end
  endtask

  // LAST_FRAME.PRIOR for every outcome, FRAMES_PRIOR for complete and truncated only
  task automatic end_frame(dof_outcome_e outcome, logic [15:0] number, logic prior);
    frame_end_valid   = 1'b1;
    frame_end_outcome = outcome;
    frame_end_number  = number;
    frame_end_prior   = prior;
    @(negedge clk);
    frame_end_valid = 1'b0;
    frame_end_prior = 1'b0;
  endtask

  task automatic test_prior_records();
    dof_outcome_e outcomes[5];
    int unsigned counts[5];
    int unsigned prior_count;
    logic [15:0] number;
    outcomes = '{
        OUTCOME_COMPLETE,
        OUTCOME_TRUNCATED,
        OUTCOME_ABORTED,
        OUTCOME_DROPPED,
        OUTCOME_NO_REFERENCE
    };
    counts = '{0, 0, 0, 0, 0};
    prior_count = 0;
    number = 16'd60;
    reset_both();

    for (int unsigned prior = 0; prior < 2; prior++) begin
      for (int unsigned kind = 0; kind < 5; kind++) begin
        end_frame(outcomes[kind], number, 1'(prior));
        counts[kind]++;
        if (prior == 1 && kind < 2) prior_count++;
        expect_reg(12'h020, {number, 11'd0, 1'(prior), 1'b0, 3'(outcomes[kind])});
        expect_reg(12'h04C, 32'(prior_count));
        number++;
      end
    end
    for (int unsigned kind = 0; kind < 5; kind++) begin
      expect_reg(12'h034 + 12'(4 * kind), 32'(counts[kind]));
    end

    // back to back, each record with its own flag
    end_frame(OUTCOME_COMPLETE, 16'd70, 1'b1);
    end_frame(OUTCOME_TRUNCATED, 16'd71, 1'b1);
    end_frame(OUTCOME_DROPPED, 16'd72, 1'b1);
    end_frame(OUTCOME_COMPLETE, 16'd73, 1'b0);
    prior_count += 2;
    expect_reg(12'h020, {16'd73, 13'd0, 3'(OUTCOME_COMPLETE)});
    expect_reg(12'h04C, 32'(prior_count));

    // frames aborted during a drain keep their flags through the replay
    replay_records.delete();
    draining = 1'b1;
    end_frame(OUTCOME_ABORTED, 16'd80, 1'b1);
    end_frame(OUTCOME_ABORTED, 16'd81, 1'b0);
    end_frame(OUTCOME_ABORTED, 16'd82, 1'b1);
    expect_reg(12'h020, {16'd73, 13'd0, 3'(OUTCOME_COMPLETE)});
    draining = 1'b0;
    repeat (4) @(negedge clk);
    expect_reg(12'h020, {16'd82, 11'd0, 1'b1, 1'b0, 3'(OUTCOME_ABORTED)});
    expect_reg(12'h03C, 32'(counts[2] + 3));
    expect_reg(12'h04C, 32'(prior_count));
    if (replay_records.size() != 3 || replay_records[0] != 17'h1_0050
        || replay_records[1] != 17'h0_0051 || replay_records[2] != 17'h1_0052) begin
      fail("aborted frames replayed with the wrong prior flags");
    end

    // engine reset keeps the records, register-file reset clears them
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    wait_released();
    expect_reg(12'h020, {16'd82, 11'd0, 1'b1, 1'b0, 3'(OUTCOME_ABORTED)});
    expect_reg(12'h04C, 32'(prior_count));
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    presetn_pin = 1'b1;
    wait_released();
    expect_reg(12'h020, 32'd0);
    expect_reg(12'h04C, 32'd0);
    if (prior_counts_alone != 0) fail("FRAMES_PRIOR counted without an outcome counter");
  endtask

  // abort pulses, and the replayed records in their order
  int unsigned abort_pulses;
  logic [15:0] replay_numbers[$];
  logic [16:0] replay_records[$];

  always @(posedge clk) begin
    if (cmd.abort_frame) abort_pulses <= abort_pulses + 1;
    if (monitor_edges > 1 && u_dut.record_valid && u_dut.abort_replay) begin
      replay_numbers.push_back(u_dut.record_number);
      replay_records.push_back({u_dut.record_prior, u_dut.record_number});
    end
  end

  // FRAMES_PRIOR moves only at an edge that moves FRAMES_COMPLETE or FRAMES_TRUNCATED
  int unsigned prior_counts_alone = 0;
  logic [15:0] seen_prior;
  logic [15:0] seen_complete;
  logic [15:0] seen_truncated;

  always @(negedge clk) begin
    if (monitor_edges > 1 && presetn && seen_prior != u_dut.frames_prior
        && seen_complete == u_dut.frames_complete && seen_truncated == u_dut.frames_truncated) begin
      prior_counts_alone++;
    end
    seen_prior     = u_dut.frames_prior;
    seen_complete  = u_dut.frames_complete;
    seen_truncated = u_dut.frames_truncated;
  end

  final begin
    if (test == "abort_records" && replay_numbers != '{16'd17, 16'd18}) begin
      $error("tb: aborted frames replayed out of order");
    end
  end

  initial begin
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 100000;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    errors = 0;
    cycle = 0;
    take_starts = 1'b0;
    model_on = 1'b0;
    enable_model = 1'b0;
    ref_flag = 1'b0;
    starts_taken = 0;
    pin_high_edges = 0;
    completion_edges = 0;
    completions = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    start_request = 1'b0;
    back_take = 1'b0;
    back_frame = '0;
    draining = 1'b0;
    next_frame = 16'h0123;
    front_end = 1'b0;
    bp_count = '0;
    front_busy = 1'b0;
    back_busy = 1'b0;
    pending = 1'b0;
    dropping = 1'b0;
    prior_valid = 1'b0;
    flow_row_done = 1'b0;
    frame_end_valid = 1'b0;
    frame_end_outcome = OUTCOME_NONE;
    frame_end_number = '0;
    frame_end_prior = 1'b0;
    stream_events = '0;
    axi_error_valid = 1'b0;
    axi_error_count = '0;
    axi_error = '0;
    stats_valid = 1'b0;
    stats_frame = '0;
    stats_count = 32'd1234;
    for (int tile = 0; tile < TILES; tile++) stats_tiles[tile] = 32'h1000_0000 + 32'(tile);

    // a falling edge, because a pin that starts low clears nothing until a clock edge
    rst_pin = 1'b1;
    presetn_pin = 1'b1;
    #0.1;
    rst_pin = 1'b0;
    presetn_pin = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin = 1'b1;
    presetn_pin = 1'b1;
    repeat (3) @(negedge clk);

    case (test)
      "registers": test_registers();
      "reset_crossing": test_reset_crossing();
      "access_after_reset": test_access_after_reset();
      "cfg_hold": test_cfg_hold();
      "frame_outcomes": test_frame_outcomes();
      "source_pitch": test_source_pitch();
      "back_copy": test_back_copy();
      "bp_cycles": test_bp_cycles();
      "abort_records": test_abort_records();
      "drop_records": test_drop_records();
      "abort_across_reset": test_abort_across_reset();
      "stats_across_reset": test_stats_across_reset();
      "prior_registers": test_prior_registers();
      "prior_check": test_prior_check();
      "prior_layout": test_prior_layout();
      "prior_records": test_prior_records();
      "status_events": test_status_events();
      "status_take": test_status_take();
      "status_take_drain": test_status_take_drain();
      "status_take_reject": test_status_take_reject();
      "status_error_short": test_status_error_short();
      "status_abort": test_status_abort();
      "status_enable": test_status_enable();
      "status_reject_drop": test_status_reject_drop();
      "status_reset": test_status_reset();
      "status_error": test_status_error();
      "status_abort_error": test_status_abort_error();
      "status_late_record": test_status_late_record();
      "status_abort_pending": test_status_abort_pending();
      "status_abort_pending_short": test_status_abort_pending_short();
      "status_abort_take": test_status_abort_take();
      "status_error_reject": test_status_error_reject();
      "status_abort_start": test_status_abort_start();
      default: $fatal(1, "tb: unknown test %s", test);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
