module dof_axi
  import dof_pkg::*;
#(
    parameter type row_write_t = dof_row_write_t,
    parameter type beat_t = dof_beat_t,
    parameter type row_done_t = dof_row_done_t,
    parameter type read_req_t = dof_read_req_t,
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type axi_error_t = dof_axi_error_t
) (
    input  logic                        clk,
    // rst_n is the synchronized engine reset, and it also closes the port
    // handshakes, which the assertions sample in their disable clauses
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // low from the reset pin's edge until the synchronized reset releases
    input  logic                        port_enable,
    // pyramid writes
    input  logic                        pyr_req_valid,
    output logic                        pyr_req_ready,
    input  row_write_t                  pyr_req,
    input  logic                        pyr_beat_valid,
    output logic                        pyr_beat_ready,
    input  beat_t                       pyr_beat,
    output logic       [MAX_LEVELS-1:0] pyr_accepted,
    output logic                        pyr_done_valid,
    output row_done_t                   pyr_done,
    // flow writes
    input  logic                        flow_req_valid,
    output logic                        flow_req_ready,
    input  row_write_t                  flow_req,
    input  logic                        flow_beat_valid,
    output logic                        flow_beat_ready,
    input  beat_t                       flow_beat,
    output logic                        flow_done_valid,
    output row_done_t                   flow_done,
    // band reads
    input  logic                        band_req_valid,
    output logic                        band_req_ready,
    input  read_req_t                   band_req,
    output logic                        band_rsp_valid,
    input  logic                        band_rsp_ready,
    output read_rsp_t                   band_rsp,
    output row_done_t                   band_rsp_tag,
    // source reads
    input  logic                        source_req_valid,
    output logic                        source_req_ready,
    input  read_req_t                   source_req,
    output logic                        source_rsp_valid,
    input  logic                        source_rsp_ready,
    output read_rsp_t                   source_rsp,
    output row_done_t                   source_rsp_tag,
    // abort and errors
    input  logic                        abort_frame,
    input  logic                        resume,
    output logic                        error_valid,
    output logic       [           1:0] error_count,
    output axi_error_t                  error,
    output logic                        halted,
    output logic                        drained,
    // write address
    output logic       [  AXI_ID_W-1:0] m_axi_awid,
    output logic       [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic       [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic       [           2:0] m_axi_awsize,
    output logic       [           1:0] m_axi_awburst,
    output logic       [           3:0] m_axi_awcache,
    output logic       [           2:0] m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    // write data
    output logic       [AXI_DATA_W-1:0] m_axi_wdata,
    output logic       [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    // write response
    input  logic       [  AXI_ID_W-1:0] m_axi_bid,
    input  logic       [           1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    // read address
    output logic       [  AXI_ID_W-1:0] m_axi_arid,
    output logic       [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic       [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic       [           2:0] m_axi_arsize,
    output logic       [           1:0] m_axi_arburst,
    output logic       [           3:0] m_axi_arcache,
    output logic       [           2:0] m_axi_arprot,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    // read data
    input  logic       [  AXI_ID_W-1:0] m_axi_rid,
    input  logic       [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic       [           1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready
);

  localparam int unsigned WRITE_BEATS = WRITE_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned BAND_BEATS = BAND_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned SOURCE_BEATS = WRITE_BEATS;
  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned W_PENDING_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int unsigned WRITES_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam int unsigned PYRAMID = 0;
  localparam int unsigned FLOW = 1;
  localparam int unsigned BAND = 0;
  localparam int unsigned SOURCE = 1;

  // normal non-cacheable bufferable, unprivileged secure data access
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_STRB_W-1:0] strb;
  } write_burst_t;

  typedef struct packed {
    logic                  client;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_STRB_W-1:0] strb;
  } w_order_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } read_burst_t;

  typedef logic [AXI_DATA_W-1:0] data_t;

  // control
  logic                                           port_open;
  logic                                           halt;
  logic                                           halting;
  logic                                           stop_issue;
  logic                                           port_error;
  logic                                           b_error;
  logic                                           r_error;
  logic         [            1:0]                 read_error_first;
  logic         [            1:0]                 write_idle;
  logic         [            1:0]                 read_idle;

  // write clients
  logic         [            1:0]                 write_offer;
  logic         [            1:0]                 write_grant;
  write_burst_t [            1:0]                 write_burst;
  logic         [            1:0]                 data_pop;
  logic         [            1:0]                 data_valid;
  data_t        [            1:0]                 data;
  logic         [            1:0]                 response_valid;
  logic         [            1:0][AXI_ADDR_W-1:0] response_addr;
  logic                                           pyr_accepted_valid;
  // only the level of an accepted row is reported
  /* verilator lint_off UNUSEDSIGNAL */
  row_done_t                                      pyr_accepted_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // write address and data
  logic                                           write_slot;
  logic                                           write_pick_valid;
  write_burst_t                                   write_pick;
  logic                                           write_index;
  logic                                           aw_valid;
  logic                                           aw_client;
  logic         [ AXI_STRB_W-1:0]                 aw_strb;
  logic                                           aw_fire;
  w_order_t                                       w_order_in;
  w_order_t                                       w_head;
  logic                                           w_order_valid;
  logic                                           w_order_pop;
  logic         [W_PENDING_W-1:0]                 w_pending;
  logic         [   WRITES_W-1:0]                 writes_outstanding;
  logic         [  AXI_LEN_W-1:0]                 w_beat;
  logic                                           w_valid;
  logic                                           w_load;
  logic                                           w_head_last;
  logic                                           w_fire;

  // write response
  logic                                           b_fire;
  logic                                           b_valid;
  logic                                           b_halted;
  logic         [   AXI_ID_W-1:0]                 b_id;
  logic         [            1:0]                 b_resp;

  // read clients
  logic         [            1:0]                 read_offer;
  logic         [            1:0]                 read_grant;
  read_burst_t  [            1:0]                 read_burst;
  logic         [            1:0]                 beat_valid;
  logic         [            1:0][AXI_ADDR_W-1:0] beat_addr;

  // read address and data
  logic                                           read_slot;
  logic                                           read_pick_valid;
  read_burst_t                                    read_pick;
  logic                                           read_index;
  logic                                           ar_valid;
  dof_axi_r_t                                     r_in;
  dof_axi_r_t                                     r_head;
  logic                                           r_in_ready;
  logic                                           r_head_valid;

  // Every valid and ready at the port is gated by the synchronizer's flop,
  // which the reset pin clears at once, so no transfer is offered or accepted
  // from the pin's edge until the release has passed the synchronizer.
  assign port_open = port_enable && rst_n;

  // pyramid writes
  dof_axi_write #(
      .BUFFER_BEATS(WRITE_BEATS),
      .OUTSTANDING (WRITE_OUTSTANDING),
      .row_write_t (row_write_t),
      .beat_t      (beat_t),
      .row_done_t  (row_done_t)
  ) u_pyramid (
      .clk            (clk),
      .rst_n          (rst_n),
      .halt           (halt),
      .halted_response(b_halted),
      .req_valid      (pyr_req_valid),
      .req_ready      (pyr_req_ready),
      .req            (pyr_req),
      .beat_valid     (pyr_beat_valid),
      .beat_ready     (pyr_beat_ready),
      .beat           (pyr_beat),
      .accepted_valid (pyr_accepted_valid),
      .accepted       (pyr_accepted_row),
      .done_valid     (pyr_done_valid),
      .done           (pyr_done),
      .burst_valid    (write_offer[PYRAMID]),
      .burst_addr     (write_burst[PYRAMID].addr),
      .burst_len      (write_burst[PYRAMID].len),
      .burst_strb     (write_burst[PYRAMID].strb),
      .burst_grant    (write_grant[PYRAMID]),
      .data_pop       (data_pop[PYRAMID]),
      .data_valid     (data_valid[PYRAMID]),
      .data           (data[PYRAMID]),
      .response_valid (response_valid[PYRAMID]),
      .response_error (b_resp[1]),
      .response_addr  (response_addr[PYRAMID]),
      .idle           (write_idle[PYRAMID])
  );

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      pyr_accepted[level] = pyr_accepted_valid && 32'(pyr_accepted_row.level) == level;
    end
  end

  // occupancy outputs of the queues, and the flow client's acceptance events,
  // are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // flow writes
  dof_axi_write #(
      .BUFFER_BEATS(WRITE_BEATS),
      .OUTSTANDING (WRITE_OUTSTANDING),
      .row_write_t (row_write_t),
      .beat_t      (beat_t),
      .row_done_t  (row_done_t)
  ) u_flow (
      .clk            (clk),
      .rst_n          (rst_n),
      .halt           (halt),
      .halted_response(b_halted),
      .req_valid      (flow_req_valid),
      .req_ready      (flow_req_ready),
      .req            (flow_req),
      .beat_valid     (flow_beat_valid),
      .beat_ready     (flow_beat_ready),
      .beat           (flow_beat),
      .accepted_valid (),
      .accepted       (),
      .done_valid     (flow_done_valid),
      .done           (flow_done),
      .burst_valid    (write_offer[FLOW]),
      .burst_addr     (write_burst[FLOW].addr),
      .burst_len      (write_burst[FLOW].len),
      .burst_strb     (write_burst[FLOW].strb),
      .burst_grant    (write_grant[FLOW]),
      .data_pop       (data_pop[FLOW]),
      .data_valid     (data_valid[FLOW]),
      .data           (data[FLOW]),
      .response_valid (response_valid[FLOW]),
      .response_error (b_resp[1]),
      .response_addr  (response_addr[FLOW]),
      .idle           (write_idle[FLOW])
  );

  // Requests stop in the cycle of an abort or of an error response at the
  // port, so no address is presented after it.
  assign port_error = (m_axi_bvalid && m_axi_bready && m_axi_bresp[1])
      || (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  assign stop_issue = halt || abort_frame || port_error;

  // write arbitration, one burst per grant
  assign write_slot = !aw_valid && w_pending < W_PENDING_W'(W_ORDER_DEPTH)
      && writes_outstanding < WRITES_W'(WRITE_OUTSTANDING) && !stop_issue;

  dof_arbiter #(
      .N        (2),
      .payload_t(write_burst_t)
  ) u_write_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_slot ? write_offer : 2'b00),
      .in_ready (write_grant),
      .in_data  (write_burst),
      .in_last  (2'b11),
      .out_valid(write_pick_valid),
      .out_ready(1'b1),
      .out_data (write_pick),
      .out_index(write_index)
  );

  // write address register
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid     <= 1'b0;
      aw_client    <= 1'b0;
      aw_strb      <= '0;
      m_axi_awid   <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else if (write_pick_valid) begin
      aw_valid     <= 1'b1;
      aw_client    <= write_index;
      aw_strb      <= write_pick.strb;
      m_axi_awid   <= write_index ? AXI_ID_FLOW : AXI_ID_PYRAMID;
      m_axi_awaddr <= write_pick.addr;
      m_axi_awlen  <= write_pick.len;
    end else if (aw_fire) begin
      aw_valid <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid && port_open;
  assign m_axi_awsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;

  // write data follows the address order
  assign w_order_in.client = aw_client;
  assign w_order_in.len = m_axi_awlen;
  assign w_order_in.strb = aw_strb;

  dof_fifo #(
      .DEPTH    (W_ORDER_DEPTH),
      .payload_t(w_order_t)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (),
      .in_data  (w_order_in),
      .out_valid(w_order_valid),
      .out_ready(w_order_pop),
      .out_data (w_head),
      .count    ()
  );

  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_load = w_order_valid && (!w_valid || w_fire);
  assign w_head_last = w_beat == w_head.len;
  assign w_order_pop = w_load && w_head_last;
  assign data_pop[PYRAMID] = w_load && w_head.client == 1'(PYRAMID);
  assign data_pop[FLOW] = w_load && w_head.client == 1'(FLOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid     <= 1'b0;
      w_beat      <= '0;
      m_axi_wdata <= '0;
      m_axi_wstrb <= '0;
      m_axi_wlast <= 1'b0;
    end else if (w_load) begin
      w_valid     <= 1'b1;
      w_beat      <= w_head_last ? '0 : w_beat + 1'b1;
      m_axi_wdata <= data[w_head.client];
      m_axi_wstrb <= w_head_last ? w_head.strb : '1;
      m_axi_wlast <= w_head_last;
    end else if (w_fire) begin
      w_valid <= 1'b0;
    end
  end

  assign m_axi_wvalid = w_valid && port_open;

  // bursts granted whose data is not yet all loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pending <= '0;
    end else begin
      w_pending <= w_pending + W_PENDING_W'(write_pick_valid) - W_PENDING_W'(w_order_pop);
    end
  end

  // write responses never stall
  assign m_axi_bready = port_open;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // The abort input arrives one cycle after the ABORT write took effect, a
  // cycle ahead of halt, so a response accepted with it is discarded too.
  // Read beats reach their clients through the slice, after halt is set.
  assign halting = halt || abort_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= 1'b0;
      b_halted <= 1'b0;
      b_id     <= '0;
      b_resp   <= '0;
    end else begin
      b_valid <= b_fire;
      if (b_fire) begin
        b_halted <= halting;
        b_id     <= m_axi_bid;
        b_resp   <= m_axi_bresp;
      end
    end
  end

  // write bursts from grant to response, both write ids together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_outstanding <= '0;
    end else begin
      writes_outstanding <= writes_outstanding + WRITES_W'(write_pick_valid) - WRITES_W'(b_fire);
    end
  end

  assign response_valid[PYRAMID] = b_valid && b_id == AXI_ID_PYRAMID;
  assign response_valid[FLOW] = b_valid && b_id == AXI_ID_FLOW;

  // band reads
  dof_axi_read #(
      .MAX_BEATS  (BAND_BEATS),
      .OUTSTANDING(BAND_OUTSTANDING),
      .read_req_t (read_req_t),
      .read_rsp_t (read_rsp_t),
      .tag_t      (row_done_t)
  ) u_band (
      .clk        (clk),
      .rst_n      (rst_n),
      .halt       (halt),
      .req_valid  (band_req_valid),
      .req_ready  (band_req_ready),
      .req        (band_req),
      .rsp_valid  (band_rsp_valid),
      .rsp_ready  (band_rsp_ready),
      .rsp        (band_rsp),
      .rsp_tag    (band_rsp_tag),
      .burst_valid(read_offer[BAND]),
      .burst_addr (read_burst[BAND].addr),
      .burst_len  (read_burst[BAND].len),
      .burst_grant(read_grant[BAND]),
      .beat_valid (beat_valid[BAND]),
      .beat_data  (r_head.data),
      .beat_error (r_head.resp[1]),
      .beat_last  (r_head.last),
      .beat_addr  (beat_addr[BAND]),
      .error_first(read_error_first[BAND]),
      .idle       (read_idle[BAND])
  );

  // source reads
  dof_axi_read #(
      .MAX_BEATS  (SOURCE_BEATS),
      .OUTSTANDING(SOURCE_OUTSTANDING),
      .read_req_t (read_req_t),
      .read_rsp_t (read_rsp_t),
      .tag_t      (row_done_t)
  ) u_source (
      .clk        (clk),
      .rst_n      (rst_n),
      .halt       (halt),
      .req_valid  (source_req_valid),
      .req_ready  (source_req_ready),
      .req        (source_req),
      .rsp_valid  (source_rsp_valid),
      .rsp_ready  (source_rsp_ready),
      .rsp        (source_rsp),
      .rsp_tag    (source_rsp_tag),
      .burst_valid(read_offer[SOURCE]),
      .burst_addr (read_burst[SOURCE].addr),
      .burst_len  (read_burst[SOURCE].len),
      .burst_grant(read_grant[SOURCE]),
      .beat_valid (beat_valid[SOURCE]),
      .beat_data  (r_head.data),
      .beat_error (r_head.resp[1]),
      .beat_last  (r_head.last),
      .beat_addr  (beat_addr[SOURCE]),
      .error_first(read_error_first[SOURCE]),
      .idle       (read_idle[SOURCE])
  );

  // read arbitration
  assign read_slot = !ar_valid && !stop_issue;

  dof_arbiter #(
      .N        (2),
      .payload_t(read_burst_t)
  ) u_read_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_slot ? read_offer : 2'b00),
      .in_ready (read_grant),
      .in_data  (read_burst),
      .in_last  (2'b11),
      .out_valid(read_pick_valid),
      .out_ready(1'b1),
      .out_data (read_pick),
      .out_index(read_index)
  );

  // read address register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid     <= 1'b0;
      m_axi_arid   <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen  <= '0;
    end else if (read_pick_valid) begin
      ar_valid     <= 1'b1;
      m_axi_arid   <= read_index ? AXI_ID_SOURCE : AXI_ID_BAND;
      m_axi_araddr <= read_pick.addr;
      m_axi_arlen  <= read_pick.len;
    end else if (m_axi_arvalid && m_axi_arready) begin
      ar_valid <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid && port_open;
  assign m_axi_arsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;

  // read data enters a register slice, so rready does not depend on rid
  assign r_in.id = m_axi_rid;
  assign r_in.data = m_axi_rdata;
  assign r_in.resp = m_axi_rresp;
  assign r_in.last = m_axi_rlast;
  assign m_axi_rready = r_in_ready && port_open;

  dof_fifo #(
      .DEPTH    (2),
      .payload_t(dof_axi_r_t)
  ) u_read_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid && m_axi_rready),
      .in_ready (r_in_ready),
      .in_data  (r_in),
      .out_valid(r_head_valid),
      .out_ready(1'b1),
      .out_data (r_head),
      .count    ()
  );

  // the read clients hold room for every beat they requested
  assign beat_valid[BAND] = r_head_valid && r_head.id == AXI_ID_BAND;
  assign beat_valid[SOURCE] = r_head_valid && r_head.id == AXI_ID_SOURCE;

  /* verilator lint_on PINCONNECTEMPTY */

  // every failed burst is reported, the write response first when both fail
  // in one cycle; the first one halts issue until drained and resumed
  assign b_error = b_valid && b_resp[1];
  assign r_error = read_error_first != 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt        <= 1'b0;
      error_valid <= 1'b0;
      error_count <= '0;
      error       <= '0;
    end else begin
      error_valid <= b_error || r_error;
      error_count <= 2'(b_error) + 2'(r_error);
      if (b_error) begin
        error.addr   <= response_addr[b_id==AXI_ID_FLOW];
        error.client <= b_id;
        error.resp   <= b_resp;
      end else if (r_error) begin
        error.addr   <= beat_addr[r_head.id==AXI_ID_SOURCE];
        error.client <= r_head.id;
        error.resp   <= r_head.resp;
      end
      if (abort_frame || port_error) begin
        halt <= 1'b1;
      end else if (resume && drained) begin
        halt <= 1'b0;
      end
    end
  end

  assign halted = halt;
  assign drained = halt && write_idle == 2'b11 && read_idle == 2'b11 && !aw_valid && !ar_valid
      && w_pending == '0 && !w_valid && !b_valid;

`ifndef SYNTHESIS
  localparam int unsigned PAGE_BYTES = 4096;

  int unsigned write_outstanding[4];
  int unsigned read_outstanding[4];
  int unsigned aw_beats_total;
  int unsigned w_beats_total;
  int unsigned w_burst_beats;
  int unsigned w_expected[$];
  logic ar_fire;
  logic r_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // burst bookkeeping, independent of the issue logic; blocking updates keep
  // the counts current for the checks in the same cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_outstanding = '{default: 0};
      read_outstanding = '{default: 0};
      aw_beats_total = 0;
      w_beats_total = 0;
      w_burst_beats = 0;
      w_expected.delete();
    end else begin
      if (aw_fire) begin
        write_outstanding[m_axi_awid]++;
        aw_beats_total += 32'(m_axi_awlen) + 1;
        w_expected.push_back(32'(m_axi_awlen) + 1);
      end
      if (b_fire) begin
        a_b_issued :
        assert (write_outstanding[m_axi_bid] != 0)
        else $error("write response for id %0d with no burst outstanding", m_axi_bid);
        if (write_outstanding[m_axi_bid] != 0) write_outstanding[m_axi_bid]--;
      end
      if (w_fire) begin
        w_beats_total++;
        w_burst_beats++;
        a_w_after_aw :
        assert (w_expected.size() != 0)
        else $error("write data ahead of its address");
        if (w_expected.size() != 0) begin
          a_wlast_placed :
          assert (m_axi_wlast == (w_burst_beats == w_expected[0]))
          else $error("wlast on beat %0d of a %0d-beat burst", w_burst_beats, w_expected[0]);
          if (m_axi_wlast) begin
            void'(w_expected.pop_front());
            w_burst_beats = 0;
          end
        end
      end
      if (ar_fire) begin
        read_outstanding[m_axi_arid]++;
      end
      if (r_fire && m_axi_rlast) begin
        a_r_issued :
        assert (read_outstanding[m_axi_rid] != 0)
        else $error("read data for id %0d with no burst outstanding", m_axi_rid);
        if (read_outstanding[m_axi_rid] != 0) read_outstanding[m_axi_rid]--;
      end
      a_write_limit :
      assert (write_outstanding[AXI_ID_PYRAMID] + write_outstanding[AXI_ID_FLOW]
              <= WRITE_OUTSTANDING
              && write_outstanding[AXI_ID_BAND] == 0 && write_outstanding[AXI_ID_SOURCE] == 0)
      else $error("write outstanding count out of range");
      a_read_limit :
      assert (read_outstanding[AXI_ID_BAND] <= BAND_OUTSTANDING
              && read_outstanding[AXI_ID_SOURCE] <= SOURCE_OUTSTANDING
              && read_outstanding[AXI_ID_PYRAMID] == 0 && read_outstanding[AXI_ID_FLOW] == 0)
      else $error("read outstanding count out of range");
    end
  end
  /* verilator lint_on BLKSEQ */

  // channel rules
  a_no_valid_in_reset :
  assert property (@(posedge clk) !port_enable || !rst_n
      |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!port_open)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!port_open)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!port_open)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_aw_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BEAT_BYTES
      <= PAGE_BYTES);

  a_ar_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BEAT_BYTES
      <= PAGE_BYTES);

  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awlen) < WRITE_BEATS && m_axi_awaddr[3:0] == '0);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_arlen) < (m_axi_arid == AXI_ID_BAND ? BAND_BEATS : SOURCE_BEATS)
      && m_axi_araddr[3:0] == '0);

  // each grant is presented until taken, then never again
  a_aw_issued_once :
  assert property (@(posedge clk) disable iff (!port_open) aw_fire |=> !m_axi_awvalid);

  a_ar_issued_once :
  assert property (@(posedge clk) disable iff (!port_open)
      m_axi_arvalid && m_axi_arready |=> !m_axi_arvalid);

  // halting
  a_no_issue_when_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_issue |-> !write_pick_valid && !read_pick_valid);

  a_shared_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(writes_outstanding) <= WRITE_OUTSTANDING);

  a_one_read_error_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_error_first));

  a_drained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  a_flow_beat_has_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_beat_valid && !halt |-> u_flow.row_valid)
  else $error("flow beat offered for a row that the master does not hold");

  // internal consistency
  a_w_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(w_pending) <= W_ORDER_DEPTH);

  a_w_data_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) w_load |-> data_valid[w_head.client]);

  a_b_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> b_id == AXI_ID_PYRAMID || b_id == AXI_ID_FLOW);

  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_head_valid |-> r_head.id == AXI_ID_BAND || r_head.id == AXI_ID_SOURCE);
`endif

  // bursts retired before a drain ends
`ifndef SYNTHESIS
  logic [7:0] bursts_open;
  logic [7:0] data_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open <= '0;
      data_open   <= '0;
    end else begin
      bursts_open <= bursts_open + 8'(aw_fire) + 8'(ar_fire) - 8'(b_fire)
          - 8'(r_fire && m_axi_rlast);
      data_open <= data_open + 8'(aw_fire) - 8'(w_fire && m_axi_wlast);
    end
  end

  a_drain_complete :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> bursts_open == '0 && data_open == '0)
  else $error("drain reported with %0d bursts or %0d data bursts open", bursts_open, data_open);

  // Rows and read beats are counted through aborts and errors, which may drop
  // some but never repeat one.
  int pyramid_rows_kept;
  int flow_rows_kept;
  int band_rows_kept;
  int source_rows_kept;
  int band_beats_kept;
  int source_beats_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pyramid_rows_kept <= 0;
      flow_rows_kept    <= 0;
      band_rows_kept    <= 0;
      source_rows_kept  <= 0;
      band_beats_kept   <= 0;
      source_beats_kept <= 0;
    end else begin
      pyramid_rows_kept <= pyramid_rows_kept + int'(pyr_req_valid && pyr_req_ready && !halted)
          - int'(pyr_done_valid);
      flow_rows_kept <= flow_rows_kept + int'(flow_req_valid && flow_req_ready && !halted)
          - int'(flow_done_valid);
      band_rows_kept <= band_rows_kept + int'(band_req_valid && band_req_ready && !halted)
          - int'(band_rsp_valid && band_rsp_ready && band_rsp.last);
      source_rows_kept <= source_rows_kept + int'(source_req_valid && source_req_ready && !halted)
          - int'(source_rsp_valid && source_rsp_ready && source_rsp.last);
      band_beats_kept <= band_beats_kept + int'(r_fire && m_axi_rid == AXI_ID_BAND)
          - int'(band_rsp_valid && band_rsp_ready);
      source_beats_kept <= source_beats_kept + int'(r_fire && m_axi_rid == AXI_ID_SOURCE)
          - int'(source_rsp_valid && source_rsp_ready);
    end
  end

  a_rows_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pyramid_rows_kept >= 0 && flow_rows_kept >= 0 && band_rows_kept >= 0 && source_rows_kept >= 0)
  else
    $error(
        "more rows completed than requested: pyramid %0d flow %0d band %0d source %0d",
        pyramid_rows_kept,
        flow_rows_kept,
        band_rows_kept,
        source_rows_kept
    );

  a_read_beats_once :
  assert property (@(posedge clk) disable iff (!rst_n) band_beats_kept >= 0 && source_beats_kept >= 0)
  else $error("more read beats delivered than arrived");

  // A response accepted from the cycle of the abort input on completes no row
  // and delivers no beat. Each read beat carries its flag through the slice
  // and its client's response queue.
  logic slice_halted[$];
  logic band_halted[$];
  logic source_halted[$];
  logic band_head_halted;
  logic source_head_halted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_halted.delete();
      band_halted.delete();
      source_halted.delete();
    end else begin
      logic head;
      if (u_band.response_pop && band_halted.size() != 0) void'(band_halted.pop_front());
      if (u_source.response_pop && source_halted.size() != 0) void'(source_halted.pop_front());
      if (r_head_valid && slice_halted.size() != 0) begin
        head = slice_halted.pop_front();
        if (beat_valid[BAND] && !u_band.discard) band_halted.push_back(head);
        if (beat_valid[SOURCE] && !u_source.discard) source_halted.push_back(head);
      end
      if (r_fire) slice_halted.push_back(halting);
    end
  end

  always_comb begin
    band_head_halted   = band_halted.size() != 0 && band_halted[0];
    source_head_halted = source_halted.size() != 0 && source_halted[0];
  end

  a_no_row_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire && halting |-> ##2 !pyr_done_valid && !flow_done_valid)
  else $error("row completed by a write response accepted after the abort");

  a_no_beat_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(band_rsp_valid && band_rsp_ready && band_head_halted)
      && !(source_rsp_valid && source_rsp_ready && source_head_halted))
  else $error("read beat delivered from a response accepted after the abort");

  // Every granted burst is issued once, as granted, and retired from its
  // tracker once, after its own response has arrived at the port.
  logic [AXI_ADDR_W-1:0] check_granted_addr;
  logic [ AXI_LEN_W-1:0] check_granted_len;
  logic [  AXI_ID_W-1:0] check_granted_id;
  logic [AXI_ADDR_W-1:0] check_read_addr;
  logic [ AXI_LEN_W-1:0] check_read_len;
  logic [  AXI_ID_W-1:0] check_read_id;
  int                    check_answered     [4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_granted_addr <= '0;
      check_granted_len  <= '0;
      check_granted_id   <= '0;
      check_read_addr    <= '0;
      check_read_len     <= '0;
      check_read_id      <= '0;
      check_answered     <= '{default: 0};
    end else begin
      if (write_pick_valid) begin
        check_granted_addr <= write_pick.addr;
        check_granted_len  <= write_pick.len;
        check_granted_id   <= write_index ? AXI_ID_FLOW : AXI_ID_PYRAMID;
      end
      if (read_pick_valid) begin
        check_read_addr <= read_pick.addr;
        check_read_len  <= read_pick.len;
        check_read_id   <= read_index ? AXI_ID_SOURCE : AXI_ID_BAND;
      end
      for (int unsigned id = 0; id < 4; id++) begin
        logic answered;
        logic retired;
        answered = (b_fire && 32'(m_axi_bid) == id) || (r_fire && m_axi_rlast && 32'(m_axi_rid) == id);
        retired = (id == 32'(AXI_ID_PYRAMID)) ? response_valid[PYRAMID] :
            (id == 32'(AXI_ID_FLOW)) ? response_valid[FLOW] :
            (id == 32'(AXI_ID_BAND)) ? beat_valid[BAND] && r_head.last :
            beat_valid[SOURCE] && r_head.last;
        check_answered[id] <= check_answered[id] + int'(answered) - int'(retired);
      end
    end
  end

  a_aw_as_granted :
  assert property (@(posedge clk) disable iff (!port_open)
      aw_fire |-> m_axi_awaddr == check_granted_addr && m_axi_awlen == check_granted_len
      && m_axi_awid == check_granted_id);

  a_ar_as_granted :
  assert property (@(posedge clk) disable iff (!port_open)
      ar_fire |-> m_axi_araddr == check_read_addr && m_axi_arlen == check_read_len
      && m_axi_arid == check_read_id);

  a_grant_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) write_pick_valid |-> !aw_valid || aw_fire);

  a_retired_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_answered[AXI_ID_PYRAMID] >= 0 && check_answered[AXI_ID_FLOW] >= 0
      && check_answered[AXI_ID_BAND] >= 0 && check_answered[AXI_ID_SOURCE] >= 0)
  else $error("burst retired before its response");
`endif

endmodule
