module dof_formal_axi
  import dof_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            port_enable,
    input logic                            pyr_req_valid,
    input dof_row_write_t                  pyr_req,
    input logic                            pyr_beat_valid,
    input dof_beat_t                       pyr_beat,
    input logic                            flow_req_valid,
    input dof_row_write_t                  flow_req,
    input logic                            flow_beat_valid,
    input dof_beat_t                       flow_beat,
    input logic                            band_req_valid,
    input dof_read_req_t                   band_req,
    input logic                            band_rsp_ready,
    input logic                            source_req_valid,
    input dof_read_req_t                   source_req,
    input logic                            source_rsp_ready,
    input logic                            abort_frame,
    input logic                            resume,
    input logic                            m_axi_awready,
    input logic                            m_axi_wready,
    input logic           [  AXI_ID_W-1:0] m_axi_bid,
    input logic           [           1:0] m_axi_bresp,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_arready,
    input logic           [  AXI_ID_W-1:0] m_axi_rid,
    input logic           [AXI_DATA_W-1:0] m_axi_rdata,
    input logic           [           1:0] m_axi_rresp,
    input logic                            m_axi_rlast,
    input logic                            m_axi_rvalid,
    input logic           [           3:0] watch_pick
);

  // outputs that no property observes are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            pyr_req_ready;
  logic                            pyr_beat_ready;
  logic           [MAX_LEVELS-1:0] pyr_accepted;
  logic                            pyr_done_valid;
  dof_row_done_t                   pyr_done;
  logic                            flow_req_ready;
  logic                            flow_beat_ready;
  logic                            flow_done_valid;
  dof_row_done_t                   flow_done;
  logic                            band_req_ready;
  logic                            band_rsp_valid;
  dof_read_rsp_t                   band_rsp;
  dof_row_done_t                   band_rsp_tag;
  logic                            source_req_ready;
  logic                            source_rsp_valid;
  dof_read_rsp_t                   source_rsp;
  dof_row_done_t                   source_rsp_tag;
  logic                            error_valid;
  logic           [           1:0] error_count;
  dof_axi_error_t                  error;
  logic                            halted;
  logic                            drained;
  logic           [  AXI_ID_W-1:0] m_axi_awid;
  logic           [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic           [ AXI_LEN_W-1:0] m_axi_awlen;
  logic           [           2:0] m_axi_awsize;
  logic           [           1:0] m_axi_awburst;
  logic           [           3:0] m_axi_awcache;
  logic           [           2:0] m_axi_awprot;
  logic                            m_axi_awvalid;
  logic           [AXI_DATA_W-1:0] m_axi_wdata;
  logic           [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                            m_axi_wlast;
  logic                            m_axi_wvalid;
  logic                            m_axi_bready;
  logic           [  AXI_ID_W-1:0] m_axi_arid;
  logic           [AXI_ADDR_W-1:0] m_axi_araddr;
  logic           [ AXI_LEN_W-1:0] m_axi_arlen;
  logic           [           2:0] m_axi_arsize;
  logic           [           1:0] m_axi_arburst;
  logic           [           3:0] m_axi_arcache;
  logic           [           2:0] m_axi_arprot;
  logic                            m_axi_arvalid;
  logic                            m_axi_rready;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset in the first cycle, and the port enabled as the top level ties it;
  // the proof starts from the declared value, and this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                            started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (port_enable);
  end

  // The limit runs hold back every response and never stall the master, so
  // that bursts pile up to the outstanding limits within the bound.
`ifdef DOF_FORMAL_LIMITS
  always_comb begin
    assume (!m_axi_bvalid && !m_axi_rvalid && !abort_frame);
    assume (m_axi_awready && m_axi_wready && m_axi_arready);
  end
`endif

  dof_axi u_axi (.*);

  dof_formal_axi_env u_env (.*);

  dof_formal_axi_check u_check (.*);

`ifdef DOF_FORMAL_WATCH
  localparam int unsigned TRACKER_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam int unsigned QUEUE = 8;

  logic [1:0]                 write_retire;
  logic [1:0]                 read_retire;
  logic [1:0][TRACKER_W-1:0] write_tracked;
  logic [1:0][TRACKER_W-1:0] read_tracked;

  assign write_retire     = u_axi.response_valid;
  assign read_retire[0]   = u_axi.beat_valid[0] && u_axi.r_head.last;
  assign read_retire[1]   = u_axi.beat_valid[1] && u_axi.r_head.last;
  assign write_tracked[0] = TRACKER_W'(u_axi.u_pyramid.u_tracker.count);
  assign write_tracked[1] = TRACKER_W'(u_axi.u_flow.u_tracker.count);
  assign read_tracked[0]  = TRACKER_W'(u_axi.u_band.u_tracker.count);
  assign read_tracked[1]  = TRACKER_W'(u_axi.u_source.u_tracker.count);

  dof_formal_axi_watch u_watch (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch_pick       (watch_pick),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .write_grant      (u_axi.write_grant),
      .write_grant_addr (u_axi.write_pick.addr),
      .write_grant_len  (u_axi.write_pick.len),
      .write_retire     (write_retire),
      .read_grant       (u_axi.read_grant),
      .read_grant_addr  (u_axi.read_pick.addr),
      .read_grant_len   (u_axi.read_pick.len),
      .read_retire      (read_retire),
      .write_tracked    (write_tracked),
      .read_tracked     (read_tracked),
      .write_outstanding(u_check.write_outstanding),
      .read_outstanding (u_check.read_outstanding)
  );

  // strengthening of the induction
  logic [1:0][1:0] slice_last;

  always_comb begin
    for (int unsigned client = 0; client < 2; client++) begin
      for (int unsigned index = 0; index < 2; index++) begin
        logic [0:0] position;
        position = 1'(index) - u_axi.u_read_slice.g_flops.u_fifo.read_ptr;
        slice_last[client][index] = 32'(position) < 32'(u_axi.u_read_slice.count)
            && u_axi.u_read_slice.g_flops.u_fifo.entries[index].last
            && u_axi.u_read_slice.g_flops.u_fifo.entries[index].id
            == ((client == 0) ? AXI_ID_BAND : AXI_ID_SOURCE);
      end
    end
  end

  function automatic int unsigned queued(int unsigned client);
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < QUEUE; index++) begin
      logic [2:0] position;
      position = 3'(index) - u_env.w_head;
      if (position < 3'(u_env.w_tail - u_env.w_head) && 32'(u_env.w_client[index]) == client) begin
        total++;
      end
    end
    return total;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert (u_check.write_outstanding[AXI_ID_BAND] == '0
              && u_check.write_outstanding[AXI_ID_SOURCE] == '0
              && u_check.read_outstanding[AXI_ID_PYRAMID] == '0
              && u_check.read_outstanding[AXI_ID_FLOW] == '0);
      assert (32'(u_axi.writes_outstanding) <= WRITE_OUTSTANDING);
      assert (32'(write_tracked[0]) <= WRITE_OUTSTANDING && 32'(write_tracked[1]) <= WRITE_OUTSTANDING
              && 32'(read_tracked[0]) <= BAND_OUTSTANDING
              && 32'(read_tracked[1]) <= SOURCE_OUTSTANDING && u_axi.u_read_slice.count <= 2'd2);
      assert (32'(3'(u_env.w_tail - u_env.w_head)) == 32'(u_axi.u_w_order.count)
              + 32'(u_axi.w_valid && u_axi.m_axi_wlast));
      assert (32'(u_axi.w_pending) == 32'(u_axi.aw_valid) + 32'(u_axi.u_w_order.count));
      assert (32'(u_axi.w_pending) <= 4);
      assert ((u_axi.u_read_slice.g_flops.u_fifo.write_ptr
              != u_axi.u_read_slice.g_flops.u_fifo.read_ptr) == (u_axi.u_read_slice.count == 2'd1));
      assert (!u_axi.ar_valid || u_axi.m_axi_arid == AXI_ID_BAND
              || u_axi.m_axi_arid == AXI_ID_SOURCE);
      assert (!u_axi.aw_valid || u_axi.m_axi_awid == (u_axi.aw_client ? AXI_ID_FLOW
              : AXI_ID_PYRAMID));
      assert (32'(u_check.write_outstanding[AXI_ID_PYRAMID])
              + 32'(u_check.write_outstanding[AXI_ID_FLOW]) + 32'(u_axi.aw_valid)
              == 32'(u_axi.writes_outstanding));
      for (int unsigned client = 0; client < 2; client++) begin
        int unsigned write_id;
        int unsigned read_id;
        write_id = (client == 0) ? AXI_ID_PYRAMID : AXI_ID_FLOW;
        read_id  = (client == 0) ? AXI_ID_BAND : AXI_ID_SOURCE;
        assert (32'(write_tracked[client]) == 32'(u_check.write_outstanding[write_id])
                + 32'(u_axi.aw_valid && 32'(u_axi.aw_client) == client)
                + 32'(u_axi.b_valid && 32'(u_axi.b_id) == write_id));
        assert (32'(u_check.write_outstanding[write_id])
                == 32'(u_env.b_due[client]) + queued(client));
        assert (32'(u_check.read_outstanding[read_id]) == 32'(u_env.r_count[client]));
        assert (32'(read_tracked[client]) == 32'(u_check.read_outstanding[read_id])
                + 32'(u_axi.ar_valid && 32'(u_axi.m_axi_arid) == read_id)
                + 32'(slice_last[client][0]) + 32'(slice_last[client][1]));
      end
      // the watched bursts
      for (int unsigned id = 0; id < 4; id++) begin
        assert (u_watch.state[id] != 2'd3);
        if (u_watch.state[id] == 2'd1) begin
          if (id < 2) begin
            assert (u_axi.aw_valid && 32'(u_axi.m_axi_awid) == id
                    && u_axi.m_axi_awaddr == u_watch.watch_addr[id]
                    && u_axi.m_axi_awlen == u_watch.watch_len[id]);
          end else begin
            assert (u_axi.ar_valid && 32'(u_axi.m_axi_arid) == id
                    && u_axi.m_axi_araddr == u_watch.watch_addr[id]
                    && u_axi.m_axi_arlen == u_watch.watch_len[id]);
          end
        end
        if (u_watch.state[id] == 2'd1) begin
          assert (!u_watch.responded[id]);
          assert (32'(u_watch.retire_ahead[id]) + 1 == 32'((id < 2) ? write_tracked[id % 2]
                  : read_tracked[id % 2]));
        end
        if (u_watch.state[id] != 2'd0) begin
          assert (32'(u_watch.retire_ahead[id]) < 32'((id < 2) ? write_tracked[id % 2]
                  : read_tracked[id % 2]));
        end
        if (u_watch.state[id] == 2'd2 && !u_watch.responded[id]) begin
          assert (32'(u_watch.port_ahead[id]) < 32'((id < 2) ? u_check.write_outstanding[id]
                  : u_check.read_outstanding[id]));
          if (id < 2) begin
            assert (32'(u_watch.retire_ahead[id]) == 32'(u_watch.port_ahead[id])
                    + 32'(u_axi.b_valid && 32'(u_axi.b_id) == id));
          end else begin
            assert (32'(u_watch.retire_ahead[id]) == 32'(u_watch.port_ahead[id])
                    + 32'(slice_last[id % 2][0]) + 32'(slice_last[id % 2][1]));
          end
        end
        if (u_watch.state[id] == 2'd2 && u_watch.responded[id] && id < 2) begin
          assert (u_watch.retire_ahead[id] == '0 && u_axi.b_valid && 32'(u_axi.b_id) == id);
        end
      end
    end
  end
`endif
`ifdef DOF_FORMAL_RULES
  // split units and address registers
`define DOF_FORMAL_SPLIT(name, client, beats) \
  dof_formal_axi_split_rules #( \
      .BEATS(beats) \
  ) name ( \
      .clk       (clk), \
      .rst_n     (rst_n), \
      .rest_valid(client.u_split.rest_valid), \
      .rest_empty(client.u_split.rest_beats == '0), \
      .count     (client.u_split.u_offer.count), \
      .write_ptr (client.u_split.u_offer.write_ptr), \
      .read_ptr  (client.u_split.u_offer.read_ptr), \
      .addr      ({client.u_split.u_offer.entries[1].addr, client.u_split.u_offer.entries[0].addr}), \
      .len       ({client.u_split.u_offer.entries[1].len, client.u_split.u_offer.entries[0].len}), \
      .queue_count(client.u_request_queue.count), \
      .queue_write_ptr(client.u_request_queue.g_flops.u_fifo.write_ptr), \
      .queue_read_ptr(client.u_request_queue.g_flops.u_fifo.read_ptr), \
      .queue_empty({client.u_request_queue.g_flops.u_fifo.entries[1].bytes == '0, \
                    client.u_request_queue.g_flops.u_fifo.entries[0].bytes == '0}) \
  );

  `DOF_FORMAL_SPLIT(u_pyramid_rules, u_axi.u_pyramid, WRITE_BURST_BYTES / BEAT_BYTES)
  `DOF_FORMAL_SPLIT(u_flow_rules, u_axi.u_flow, WRITE_BURST_BYTES / BEAT_BYTES)
  `DOF_FORMAL_SPLIT(u_band_rules, u_axi.u_band, BAND_BURST_BYTES / BEAT_BYTES)
  `DOF_FORMAL_SPLIT(u_source_rules, u_axi.u_source, WRITE_BURST_BYTES / BEAT_BYTES)

  localparam int unsigned WRITE_BEATS = WRITE_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned BAND_BEATS = BAND_BURST_BYTES / BEAT_BYTES;

  i_aw_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_axi.aw_valid || 32'(u_axi.m_axi_awlen) < WRITE_BEATS
      && 32'(u_axi.m_axi_awaddr[11:4]) % WRITE_BEATS + 32'(u_axi.m_axi_awlen) < WRITE_BEATS);
  i_ar_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_axi.ar_valid || (u_axi.m_axi_arid == AXI_ID_BAND ?
      32'(u_axi.m_axi_arlen) < BAND_BEATS
      && 32'(u_axi.m_axi_araddr[11:4]) % BAND_BEATS + 32'(u_axi.m_axi_arlen) < BAND_BEATS :
      32'(u_axi.m_axi_arlen) < WRITE_BEATS
      && 32'(u_axi.m_axi_araddr[11:4]) % WRITE_BEATS + 32'(u_axi.m_axi_arlen) < WRITE_BEATS));
`endif

endmodule
