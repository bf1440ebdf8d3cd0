module tb_gate_reset;

  import dof_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned RUN_CYCLES = 64;
  localparam int unsigned CONTROL_W = 11;

  // every control output but pslverr is held low while both pins are low
  localparam logic [CONTROL_W-1:0] LOW_IN_RESET = 11'b101_1111_1111;
  // rst_n alone closes the stream, AXI and APB handshakes
  localparam logic [CONTROL_W-1:0] LOW_IN_ENGINE_RESET = 11'b101_1111_1000;
  // presetn alone closes the APB handshake and the interrupts
  localparam logic [CONTROL_W-1:0] LOW_IN_REGISTER_RESET = 11'b100_0000_0111;

  logic                         clk;
  logic                         rst_n;
  logic                         presetn;

  logic        [          11:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [          31:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic                         pready;
  logic        [          31:0] prdata;
  logic                         pslverr;

  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic        [          15:0] s_axis_tdata;
  logic                         s_axis_tuser;
  logic                         s_axis_tlast;

  logic        [  AXI_ID_W-1:0] m_axi_awid;
  logic        [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic        [ AXI_LEN_W-1:0] m_axi_awlen;
  logic        [           2:0] m_axi_awsize;
  logic        [           1:0] m_axi_awburst;
  logic        [           3:0] m_axi_awcache;
  logic        [           2:0] m_axi_awprot;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic        [AXI_DATA_W-1:0] m_axi_wdata;
  logic        [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic        [  AXI_ID_W-1:0] m_axi_bid;
  logic        [           1:0] m_axi_bresp;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic        [  AXI_ID_W-1:0] m_axi_arid;
  logic        [AXI_ADDR_W-1:0] m_axi_araddr;
  logic        [ AXI_LEN_W-1:0] m_axi_arlen;
  logic        [           2:0] m_axi_arsize;
  logic        [           1:0] m_axi_arburst;
  logic        [           3:0] m_axi_arcache;
  logic        [           2:0] m_axi_arprot;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic        [  AXI_ID_W-1:0] m_axi_rid;
  logic        [AXI_DATA_W-1:0] m_axi_rdata;
  logic        [           1:0] m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;

  logic                         irq_frame;
  logic                         irq_row;
  logic                         irq_error;

  logic        [ CONTROL_W-1:0] control;
  int unsigned                  errors = 0;
  logic                         clock_on;

  // the clock stops low
  initial begin
    clk = 1'b0;
    forever begin
      #5;
      if (clock_on || clk) clk = ~clk;
    end
  end

  dof_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq_frame    (irq_frame),
      .irq_row      (irq_row),
      .irq_error    (irq_error)
  );

  assign control = {
    pready,
    pslverr,
    s_axis_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_frame,
    irq_row,
    irq_error
  };

  // idle bus inputs
  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = 1'b0;
    s_axis_tlast = 1'b0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
  end

  task automatic check_control(input string phase, input logic [CONTROL_W-1:0] low_mask);
    if ($isunknown(control) || (control & low_mask) != '0) begin
      $error("%s: control outputs %b at %0t", phase, control, $time);
      errors++;
    end
  endtask

  task automatic run_and_check(input string phase, input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      check_control(phase, '0);
    end
  endtask

  // From power-up both pins are low with the clock stopped, so the outputs
  // must be known from the asynchronous clear alone.
  initial begin
    clock_on = 1'b0;
    rst_n    = 1'b0;
    presetn  = 1'b0;
    #3;
    check_control("both pins low, clock stopped", LOW_IN_RESET);

    clock_on = 1'b1;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_control("in reset", LOW_IN_RESET);
    end

    @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    run_and_check("after reset", RUN_CYCLES);

    // rst_n pulse with the clock stopped, released before the clock restarts
    clock_on = 1'b0;
    #20;
    rst_n = 1'b0;
    #1;
    check_control("rst_n low, clock stopped", LOW_IN_ENGINE_RESET);
    #10;
    rst_n = 1'b1;
    #10;
    check_control("rst_n released, clock stopped", LOW_IN_ENGINE_RESET);
    clock_on = 1'b1;
    repeat (SYNC_CYCLES) begin
      @(negedge clk);
      check_control("rst_n synchronizer", LOW_IN_ENGINE_RESET);
    end
    run_and_check("after rst_n", RUN_CYCLES);

    // presetn alone, falling between edges with the clock running
    @(negedge clk);
    #2;
    presetn = 1'b0;
    #1;
    check_control("presetn low", LOW_IN_REGISTER_RESET);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_control("presetn low", LOW_IN_REGISTER_RESET);
    end
    presetn = 1'b1;
    repeat (SYNC_CYCLES) begin
      @(negedge clk);
      check_control("presetn synchronizer", LOW_IN_REGISTER_RESET);
    end
    run_and_check("after presetn", RUN_CYCLES);

    if (errors == 0) begin
      $display("PASS every control output known from reset");
    end else begin
      $error("FAIL %0d cycles with control outputs unknown or set", errors);
    end
    $finish;
  end

endmodule
