`timescale 1ns / 1ps

module tb;
  import dof_pkg::*;
  import tb_axi_pkg::*;

  localparam int unsigned PYRAMID = 0;
  localparam int unsigned FLOW = 1;
  localparam int unsigned BAND = 2;
  localparam int unsigned SOURCE = 3;

  logic                             clk;
  logic                             rst_pin;
  logic                             rst_n;
  logic                             port_enable;
  logic                             reset_seen;
  logic                             engine_rst_n;

  // clients
  logic                             pyr_req_valid;
  logic                             pyr_req_ready;
  dof_row_write_t                   pyr_req;
  logic                             pyr_beat_valid;
  logic                             pyr_beat_ready;
  dof_beat_t                        pyr_beat;
  logic            [MAX_LEVELS-1:0] pyr_accepted;
  logic                             pyr_done_valid;
  dof_row_done_t                    pyr_done;
  logic                             flow_req_valid;
  logic                             flow_req_ready;
  dof_row_write_t                   flow_req;
  logic                             flow_beat_valid;
  logic                             flow_beat_ready;
  dof_beat_t                        flow_beat;
  logic                             flow_done_valid;
  dof_row_done_t                    flow_done;
  logic                             band_req_valid;
  logic                             band_req_ready;
  dof_read_req_t                    band_req;
  logic                             band_rsp_valid;
  logic                             band_rsp_ready;
  dof_read_rsp_t                    band_rsp;
  dof_row_done_t                    band_rsp_tag;
  logic                             source_req_valid;
  logic                             source_req_ready;
  dof_read_req_t                    source_req;
  dof_row_write_t                   pyr_req_client;
  dof_row_write_t                   flow_req_client;
  dof_read_req_t                    band_req_client;
  dof_read_req_t                    source_req_client;
  logic                             source_rsp_valid;
  logic                             source_rsp_ready;
  dof_read_rsp_t                    source_rsp;
  dof_row_done_t                    source_rsp_tag;

  // control
  logic                             abort_frame;
  logic                             resume;
  logic                             error_valid;
  logic            [           1:0] error_count;
  dof_axi_error_t                   error;
  logic                             halted;
  logic                             drained;

  // AXI
  logic            [  AXI_ID_W-1:0] awid;
  logic            [AXI_ADDR_W-1:0] awaddr;
  logic            [ AXI_LEN_W-1:0] awlen;
  logic            [           2:0] awsize;
  logic            [           1:0] awburst;
  logic            [           3:0] awcache;
  logic            [           2:0] awprot;
  logic                             awvalid;
  logic                             awready;
  logic            [AXI_DATA_W-1:0] wdata;
  logic            [AXI_STRB_W-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready;
  logic            [  AXI_ID_W-1:0] bid;
  logic            [           1:0] bresp;
  logic                             bvalid;
  logic                             bready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [ AXI_LEN_W-1:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic                             arvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;
  logic                             rvalid;
  logic                             rready;

  // test control
  logic                             run;
  logic                             stop;
  int unsigned                      phase;
  int unsigned                      rows;
  int unsigned                      reads;
  int unsigned                      seed;
  int unsigned                      timeout;
  int unsigned                      abort_cycle;
  int unsigned                      abort_response;
  int unsigned                      abort_response_id;
  int unsigned                      abort_delay;
  int                               abort_row;
  int unsigned                      reset_cycle;
  int unsigned                      expect_peak;
  int unsigned                      error_write;
  int unsigned                      error_read;
  int unsigned                      prior_flags;
  int unsigned                      prior_tags        [         2];
  longint unsigned                  cycle;
  int unsigned                      errors;
  int unsigned                      done_count        [         2];
  int unsigned                      accepted_count    [MAX_LEVELS];
  int unsigned                      rows_checked;
  logic                             error_seen;
  dof_axi_error_t                   error_expected;
  logic                             halt_seen;
  int unsigned                      aw_after_halt;
  int unsigned                      ar_after_halt;
  int unsigned                      aw_allowed;
  int unsigned                      ar_allowed;
  logic                             abort_taken;
  bit                               late_ack          [logic [AXI_ADDR_W-1:0]];
  int unsigned                      live_beats        [         4];
  int unsigned                      delivered_beats   [         4];

  // The memory and its interconnect are reset by the pin, and the unit and
  // its clients by the synchronized reset. Until the pin has been sampled
  // low, the synchronizer keeps its power-up state and may show the engine
  // out of reset over random flop contents while the pin keeps the port
  // closed, so the clients, the checks and the unit's assertions are held
  // off until the synchronized reset has asserted once.
  dof_reset_sync u_reset (
      .clk             (clk),
      .rst_n_in        (rst_pin),
      .rst_n_out       (rst_n),
      .port_enable     (port_enable),
      .port_enable_next()
  );

  dof_axi u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_enable     (port_enable),
      .pyr_req_valid   (pyr_req_valid),
      .pyr_req_ready   (pyr_req_ready),
      .pyr_req         (pyr_req),
      .pyr_beat_valid  (pyr_beat_valid),
      .pyr_beat_ready  (pyr_beat_ready),
      .pyr_beat        (pyr_beat),
      .pyr_accepted    (pyr_accepted),
      .pyr_done_valid  (pyr_done_valid),
      .pyr_done        (pyr_done),
      .flow_req_valid  (flow_req_valid),
      .flow_req_ready  (flow_req_ready),
      .flow_req        (flow_req),
      .flow_beat_valid (flow_beat_valid),
      .flow_beat_ready (flow_beat_ready),
      .flow_beat       (flow_beat),
      .flow_done_valid (flow_done_valid),
      .flow_done       (flow_done),
      .band_req_valid  (band_req_valid),
      .band_req_ready  (band_req_ready),
      .band_req        (band_req),
      .band_rsp_valid  (band_rsp_valid),
      .band_rsp_ready  (band_rsp_ready),
      .band_rsp        (band_rsp),
      .band_rsp_tag    (band_rsp_tag),
      .source_req_valid(source_req_valid),
      .source_req_ready(source_req_ready),
      .source_req      (source_req),
      .source_rsp_valid(source_rsp_valid),
      .source_rsp_ready(source_rsp_ready),
      .source_rsp      (source_rsp),
      .source_rsp_tag  (source_rsp_tag),
      .abort_frame     (abort_frame),
      .resume          (resume),
      .error_valid     (error_valid),
      .error_count     (error_count),
      .error           (error),
      .halted          (halted),
      .drained         (drained),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready)
  );

  tb_axi_memory u_memory (
      .clk    (clk),
      .rst_n  (rst_pin),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  tb_axi_writer #(
      .SEED_OFFSET(1),
      .BASE       (40'h12_3400_0000),
      .PIXEL_BYTES(2),
      .LEVELS     (MAX_LEVELS)
  ) u_pyramid (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .run           (run),
      .stop          (stop),
      .phase         (phase),
      .rows_per_phase(rows),
      .req_valid     (pyr_req_valid),
      .req_ready     (pyr_req_ready),
      .req           (pyr_req_client),
      .beat_valid    (pyr_beat_valid),
      .beat_ready    (pyr_beat_ready),
      .beat          (pyr_beat),
      .finished      ()
  );

  tb_axi_writer #(
      .SEED_OFFSET(2),
      .BASE       (40'h56_0000_0000),
      .PIXEL_BYTES(4),
      .LEVELS     (1)
  ) u_flow (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .run           (run),
      .stop          (stop),
      .phase         (phase),
      .rows_per_phase(rows),
      .req_valid     (flow_req_valid),
      .req_ready     (flow_req_ready),
      .req           (flow_req_client),
      .beat_valid    (flow_beat_valid),
      .beat_ready    (flow_beat_ready),
      .beat          (flow_beat),
      .finished      ()
  );

  tb_axi_reader #(
      .SEED_OFFSET(3),
      .BASE       (40'h80_0000_0000),
      .BAND       (1'b1)
  ) u_band (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .run               (run),
      .stop              (stop),
      .phase             (phase),
      .requests_per_phase(reads),
      .req_valid         (band_req_valid),
      .req_ready         (band_req_ready),
      .req               (band_req_client),
      .rsp_valid         (band_rsp_valid),
      .rsp_ready         (band_rsp_ready),
      .rsp               (band_rsp),
      .rsp_tag           (band_rsp_tag),
      .finished          ()
  );

  tb_axi_reader #(
      .SEED_OFFSET(4),
      .BASE       (40'h90_0000_0000),
      .BAND       (1'b0)
  ) u_source (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .run               (run),
      .stop              (stop),
      .phase             (phase),
      .requests_per_phase(reads / 8),
      .req_valid         (source_req_valid),
      .req_ready         (source_req_ready),
      .req               (source_req_client),
      .rsp_valid         (source_rsp_valid),
      .rsp_ready         (source_rsp_ready),
      .rsp               (source_rsp),
      .rsp_tag           (source_rsp_tag),
      .finished          ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // With prior_flags set, the prior flag of every request is a function of
  // its client, level and row, and every response tag must return it.
  // Without it every flag is 0.
  function automatic logic prior_flag(int unsigned client, logic [LEVEL_W-1:0] level,
                                      logic [Y_W-1:0] row);
    int unsigned mix;
    if (prior_flags == 0) return 1'b0;
    mix = 32'(row) * 7 + 32'(level) * 3 + client;
    return mix[0] ^ mix[2];
  endfunction

  always_comb begin
    pyr_req          = pyr_req_client;
    pyr_req.prior    = prior_flag(PYRAMID, pyr_req_client.level, pyr_req_client.row);
    flow_req         = flow_req_client;
    flow_req.prior   = prior_flag(FLOW, flow_req_client.level, flow_req_client.row);
    band_req         = band_req_client;
    band_req.prior   = prior_flag(BAND, band_req_client.level, band_req_client.row);
    source_req       = source_req_client;
    source_req.prior = prior_flag(SOURCE, source_req_client.level, source_req_client.row);
  end

  function automatic void check_tag(int unsigned client, dof_row_done_t tag);
    logic want;
    want = prior_flag(client, tag.level, tag.row);
    if (tag.prior !== want)
      fail($sformatf(
           "client %0d response of row %0d/%0d has prior flag %b, expected %b",
           client,
           tag.level,
           tag.row,
           tag.prior,
           want
           ));
    if (tag.prior === 1'b1) prior_tags[client/2]++;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  // Every valid and ready at the port falls with the pin, without a clock
  // edge, and stays low until the synchronized reset has released.
  always @(posedge clk) begin
    if ((!rst_pin || !rst_n) && (awvalid || wvalid || arvalid || bready || rready)) begin
      fail("AXI valid or ready high in reset");
    end
  end

  always @(negedge rst_pin) begin
    #0.01;
    if (awvalid !== 1'b0 || wvalid !== 1'b0 || arvalid !== 1'b0 || bready !== 1'b0
        || rready !== 1'b0) begin
      fail("AXI valid or ready did not fall with the reset pin");
    end
  end

  assign engine_rst_n = rst_n && reset_seen;

  initial begin
    reset_seen = 1'b0;
    $assertoff(0, tb.u_dut);
    wait (rst_n === 1'b0);
    reset_seen = 1'b1;
    $asserton(0, tb.u_dut);
  end

  // a completed row has every byte acknowledged with the data written
  function automatic void check_done(int unsigned client, dof_row_done_t done);
    tb_request_t row;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] want;
    int unsigned total;
    total = (client == PYRAMID) ? u_pyramid.rows.size() : u_flow.rows.size();
    if (done_count[client] >= total) begin
      fail($sformatf("client %0d completed a row never requested", client));
      return;
    end
    row = (client == PYRAMID) ? u_pyramid.rows[done_count[client]] : u_flow.rows[done_count[client]];
    done_count[client]++;
    check_tag(client, done);
    if (done.level !== row.level || done.row !== row.row) begin
      fail($sformatf(
           "client %0d completed row %0d/%0d, expected %0d/%0d",
           client,
           done.level,
           done.row,
           row.level,
           row.row
           ));
    end
    for (int unsigned offset = 0; offset < 32'(row.bytes); offset++) begin
      addr = row.addr + AXI_ADDR_W'(offset);
      want = (client == PYRAMID) ? u_pyramid.expected[addr] : u_flow.expected[addr];
      if (!u_memory.acked.exists(addr)) begin
        fail($sformatf(
             "client %0d row %0d/%0d complete before byte %h was acknowledged",
             client,
             row.level,
             row.row,
             addr
             ));
        break;
      end
      if (late_ack.exists(addr)) begin
        fail($sformatf(
             "client %0d row %0d/%0d completed by a response accepted after the abort",
             client,
             row.level,
             row.row
             ));
        break;
      end
      if (u_memory.memory[addr] !== want) begin
        fail($sformatf("byte %h holds %h, expected %h", addr, u_memory.memory[addr], want));
        break;
      end
    end
    rows_checked++;
  endfunction

  // row completions and acceptance, sampled between rising edges
  always @(negedge clk) begin
    if (engine_rst_n) begin
      cycle++;
      if (pyr_done_valid) check_done(PYRAMID, pyr_done);
      if (flow_done_valid) check_done(FLOW, flow_done);
      if (band_rsp_valid && band_rsp_ready) check_tag(BAND, band_rsp_tag);
      if (source_rsp_valid && source_rsp_ready) check_tag(SOURCE, source_rsp_tag);
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (pyr_accepted[level]) begin
          accepted_count[level]++;
          if (accepted_count[level] > u_pyramid.last_sent[level]) begin
            fail($sformatf("level %0d row accepted before its last beat", level));
          end
        end
      end
    end
  end

  // Responses accepted at the edge that ends a cycle of the abort input, or
  // after the edge that accepts an error response, complete no row and deliver
  // no beat. Every handshake is sampled at the edge that completes it.
  always @(posedge clk) begin
    if (!engine_rst_n) begin
      abort_taken = 1'b0;
      late_ack.delete();
      live_beats = '{default: 0};
      delivered_beats = '{default: 0};
    end else begin
      if (resume) abort_taken = 1'b0;
      if (abort_frame) abort_taken = 1'b1;
      if (bvalid && bready && abort_taken) begin
        for (int unsigned offset = 0; offset < u_memory.b_current.beats * BEAT_BYTES; offset++) begin
          late_ack[u_memory.b_current.addr+AXI_ADDR_W'(offset)] = 1'b1;
        end
      end
      if (rvalid && rready && !abort_taken) live_beats[rid]++;
      if (band_rsp_valid && band_rsp_ready) delivered_beats[AXI_ID_BAND]++;
      if (source_rsp_valid && source_rsp_ready) delivered_beats[AXI_ID_SOURCE]++;
      for (int id = 0; id < 4; id++) begin
        if (delivered_beats[id] > live_beats[id]) begin
          fail($sformatf("id %0d read beat delivered from a response accepted after the abort", id));
          delivered_beats[id] = live_beats[id];
        end
      end
      if (bvalid && bready && bresp[1] || rvalid && rready && rresp[1]) abort_taken = 1'b1;
    end
  end

  // index of the row that the write response on offer ends, or -1
  function automatic int row_ended(int unsigned client);
    tb_request_t row;
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] last;
    int count;
    first = u_memory.b_current.addr;
    last  = first + AXI_ADDR_W'(u_memory.b_current.beats * BEAT_BYTES);
    count = (client == PYRAMID) ? u_pyramid.rows.size() : u_flow.rows.size();
    for (int index = count - 1; index >= 0; index--) begin
      row = (client == PYRAMID) ? u_pyramid.rows[index] : u_flow.rows[index];
      if (first >= row.addr && first < row.addr + AXI_ADDR_W'(row.bytes)) begin
        return (last >= row.addr + AXI_ADDR_W'(row.bytes)) ? index : -1;
      end
    end
    return -1;
  endfunction

  // The abort input is raised in the cycle in which the chosen row's last
  // write response is accepted, or abort_delay cycles later.
  task automatic abort_on_response();
    int unsigned found;
    int index;
    found = 0;
    forever begin
      @(negedge clk);
      if (bvalid && bready && bid == AXI_ID_W'(abort_response_id)) begin
        index = row_ended(abort_response_id);
        if (index >= 0) begin
          found++;
          if (found == abort_response) break;
        end
      end
    end
    abort_row = index;
    repeat (abort_delay) @(negedge clk);
    abort_frame = 1'b1;
    @(negedge clk);
    abort_frame = 1'b0;
    $display("tb: abort %0d cycles after the last response of client %0d row %0d", abort_delay,
             abort_response_id, abort_row);
  endtask

  // error capture
  always @(negedge clk) begin
    if (engine_rst_n && error_valid) begin
      if (error_seen) fail("second error reported");
      error_seen = 1'b1;
      $display("tb: error reported at cycle %0d: address %h, client %0d, response %0d", cycle,
               error.addr, error.client, error.resp);
      error_expected.addr   = u_memory.injected_addr;
      error_expected.client = u_memory.injected_id;
      error_expected.resp   = u_memory.injected_resp;
      if (error_count != 2'd1) fail($sformatf("error count %0d", error_count));
      if (error !== error_expected) begin
        fail($sformatf(
             "error %h/%0d/%0d, expected %h/%0d/%0d",
             error.addr,
             error.client,
             error.resp,
             error_expected.addr,
             error_expected.client,
             error_expected.resp
             ));
      end
    end
  end

  // nothing new is issued once halted
  always @(negedge clk) begin
    if (engine_rst_n && halted) begin
      if (!halt_seen) begin
        aw_allowed = awvalid ? 1 : 0;
        ar_allowed = arvalid ? 1 : 0;
        aw_after_halt = 0;
        ar_after_halt = 0;
      end
      halt_seen = 1'b1;
      if (awvalid && awready) aw_after_halt++;
      if (arvalid && arready) ar_after_halt++;
      if (aw_after_halt > aw_allowed || ar_after_halt > ar_allowed) begin
        fail("burst issued after halt");
      end
    end else begin
      halt_seen = 1'b0;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > longint'(timeout)) begin
      $fatal(1, "tb: watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic bit memory_quiet();
    for (int id = 0; id < 4; id++) begin
      if (u_memory.write_outstanding[id] != 0 || u_memory.read_outstanding[id] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_finished();
    while (!(u_pyramid.finished && u_flow.finished && u_band.finished && u_source.finished
             && done_count[PYRAMID] == u_pyramid.rows.size()
             && done_count[FLOW] == u_flow.rows.size())) begin
      @(negedge clk);
    end
  endtask

  task automatic start_phase(int unsigned number);
    run = 1'b0;
    repeat (2) @(negedge clk);
    phase = number;
    stop  = 1'b0;
    run   = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // forget what a halt or a reset cut off
  task automatic settle_clients();
    while (!(u_pyramid.finished && u_flow.finished && u_band.finished && u_source.finished)) begin
      @(negedge clk);
    end
    done_count[PYRAMID] = u_pyramid.rows.size();
    done_count[FLOW] = u_flow.rows.size();
    for (int level = 0; level < MAX_LEVELS; level++)
      accepted_count[level] = u_pyramid.last_sent[level];
    u_band.forget();
    u_source.forget();
  endtask

  // writes land once, inside rows, with the data sent
  task automatic check_memory();
    foreach (u_memory.writes[addr]) begin
      if (u_pyramid.expected.exists(addr)) begin
        if (u_memory.memory[addr] !== u_pyramid.expected[addr])
          fail($sformatf("byte %h wrong", addr));
      end else if (u_flow.expected.exists(addr)) begin
        if (u_memory.memory[addr] !== u_flow.expected[addr]) fail($sformatf("byte %h wrong", addr));
      end else begin
        fail($sformatf("byte %h written outside every row", addr));
      end
      if (u_memory.writes[addr] != 1) begin
        fail($sformatf("byte %h written %0d times", addr, u_memory.writes[addr]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rows=%d", rows)) rows = 24;
    if (!$value$plusargs("reads=%d", reads)) reads = 200;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("abort_cycle=%d", abort_cycle)) abort_cycle = 0;
    if (!$value$plusargs("abort_response=%d", abort_response)) abort_response = 0;
    if (!$value$plusargs("abort_response_id=%d", abort_response_id)) abort_response_id = FLOW;
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 0;
    if (!$value$plusargs("reset_cycle=%d", reset_cycle)) reset_cycle = 0;
    if (!$value$plusargs("expect_peak=%d", expect_peak)) expect_peak = 0;
    if (!$value$plusargs("error_write=%d", error_write)) error_write = 0;
    if (!$value$plusargs("error_read=%d", error_read)) error_read = 0;
    if (!$value$plusargs("prior_flags=%d", prior_flags)) prior_flags = 0;
    prior_tags = '{default: 0};
    errors = 0;
    cycle = 0;
    rows_checked = 0;
    done_count = '{default: 0};
    accepted_count = '{default: 0};
    error_seen = 1'b0;
    error_expected = '0;
    halt_seen = 1'b0;
    abort_row = -1;
    abort_frame = 1'b0;
    resume = 1'b0;
    run = 1'b0;
    stop = 1'b0;
    phase = 0;

    // a falling edge, because a pin that starts low clears nothing until a clock edge
    rst_pin = 1'b1;
    #0.1;
    rst_pin = 1'b0;
    repeat (4) @(negedge clk);
    #0.5 rst_pin = 1'b1;

    start_phase(0);

    if (error_write != 0 || error_read != 0 || abort_cycle != 0 || abort_response != 0) begin
      // halt, drain, resume, then a clean phase
      if (abort_cycle != 0) begin
        while (cycle < longint'(abort_cycle)) @(negedge clk);
        abort_frame = 1'b1;
        @(negedge clk);
        abort_frame = 1'b0;
      end else if (abort_response != 0) begin
        abort_on_response();
      end else begin
        while (!error_seen) @(negedge clk);
      end
      stop = 1'b1;
      $display("tb: halting at cycle %0d", cycle);
      while (!drained) @(negedge clk);
      $display("tb: drained at cycle %0d", cycle);
      if (!memory_quiet()) fail("drained with transactions outstanding");
      if (abort_cycle == 0 && abort_response == 0 && !error_seen) begin
        fail("expected error not reported");
      end

      // the row ends complete only if its last response came before the abort
      if (abort_response != 0) begin
        repeat (4) @(negedge clk);
        if (abort_delay == 0 && int'(done_count[abort_response_id]) > abort_row) begin
          fail($sformatf("client %0d row %0d completed by a response that came with the abort",
                         abort_response_id, abort_row));
        end
        if (abort_delay != 0 && int'(done_count[abort_response_id]) <= abort_row) begin
          fail($sformatf("client %0d row %0d not completed, its last response preceded the abort",
                         abort_response_id, abort_row));
        end
      end
      settle_clients();
      resume = 1'b1;
      @(negedge clk);
      resume = 1'b0;
      @(negedge clk);
      if (halted) fail("still halted after resume");
      start_phase(1);
    end else if (reset_cycle != 0) begin
      // reset in mid-traffic, then a request in the first cycle after it
      while (cycle < longint'(reset_cycle)) @(negedge clk);
      stop = 1'b1;
      $display("tb: reset at cycle %0d", cycle);
      #0.3 rst_pin = 1'b0;
      repeat (3) @(negedge clk);
      settle_clients();
      run = 1'b0;
      repeat (2) @(negedge clk);
      phase = 1;
      stop  = 1'b0;
      @(posedge clk);
      #0.5;
      rst_pin = 1'b1;
      @(posedge rst_n);
      run = 1'b1;
      repeat (2) @(negedge clk);
    end

    wait_finished();
    repeat (20) @(negedge clk);
    if (!memory_quiet()) fail("transactions outstanding at the end");
    check_memory();

    if (expect_peak != 0) begin
      if (u_memory.write_total_peak != WRITE_OUTSTANDING
          || u_memory.read_peak[AXI_ID_BAND] != BAND_OUTSTANDING
          || u_memory.read_peak[AXI_ID_SOURCE] != SOURCE_OUTSTANDING) begin
        fail("outstanding limits not reached");
      end
    end

    $display("tb: %0d cycles, %0d rows checked, %0d band and %0d source reads", cycle,
             rows_checked, u_band.completed, u_source.completed);
    $display("tb: %0d source reads across a 4 KB boundary", u_source.page_crossings);
    if (reset_cycle == 0 && u_source.page_crossings == 0) fail("no source read crossed 4 KB");
    $display("tb: peak outstanding writes %0d (pyramid %0d, flow %0d), band %0d, source %0d",
             u_memory.write_total_peak, u_memory.write_peak[AXI_ID_PYRAMID],
             u_memory.write_peak[AXI_ID_FLOW], u_memory.read_peak[AXI_ID_BAND],
             u_memory.read_peak[AXI_ID_SOURCE]);
    $display("tb: prior flag set in %0d write completions and %0d read beats", prior_tags[0],
             prior_tags[1]);
    if (prior_flags != 0 && (prior_tags[0] == 0 || prior_tags[1] == 0))
      fail("no response carried a prior flag");
    errors += u_memory.errors + u_band.errors + u_source.errors + u_pyramid.errors + u_flow.errors;
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
