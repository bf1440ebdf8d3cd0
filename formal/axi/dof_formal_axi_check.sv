module dof_formal_axi_check
  import dof_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pyr_req_valid,
    input logic                           pyr_req_ready,
    input logic                           pyr_beat_valid,
    input logic                           pyr_beat_ready,
    input logic                           pyr_done_valid,
    input logic                           flow_req_valid,
    input logic                           flow_req_ready,
    input logic                           flow_beat_valid,
    input logic                           flow_beat_ready,
    input logic                           flow_done_valid,
    input logic                           band_req_valid,
    input logic                           band_req_ready,
    input logic                           band_rsp_valid,
    input logic                           band_rsp_ready,
    // only the last flag of a response is counted
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_read_rsp_t                  band_rsp,
    input logic                           source_req_valid,
    input logic                           source_req_ready,
    input logic                           source_rsp_valid,
    input logic                           source_rsp_ready,
    input dof_read_rsp_t                  source_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           abort_frame,
    input logic                           halted,
    input logic                           drained,
    input logic          [  AXI_ID_W-1:0] m_axi_awid,
    input logic          [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic          [AXI_DATA_W-1:0] m_axi_wdata,
    input logic          [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic          [  AXI_ID_W-1:0] m_axi_bid,
    input logic          [           1:0] m_axi_bresp,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic          [  AXI_ID_W-1:0] m_axi_arid,
    input logic          [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic          [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic          [  AXI_ID_W-1:0] m_axi_rid,
    input logic          [           1:0] m_axi_rresp,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready
);

  localparam int unsigned WRITE_BEATS = WRITE_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned BAND_BEATS = BAND_BURST_BYTES / BEAT_BYTES;
  localparam int unsigned SOURCE_BEATS = WRITE_BEATS;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_SUM_W = 14;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned BALANCE_W = 9;
  localparam int unsigned W_QUEUE = 8;
  localparam int unsigned W_QUEUE_W = $clog2(W_QUEUE);
  localparam int unsigned PYRAMID = 0;
  localparam int unsigned FLOW = 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [BALANCE_W-1:0] balance_t;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [1:0] row_fire;
  logic [1:0] beat_fire;
  logic [1:0] done_fire;
  logic band_req_fire;
  logic band_rsp_fire;
  logic source_req_fire;
  logic source_rsp_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign row_fire[PYRAMID] = pyr_req_valid && pyr_req_ready && !halted;
  assign row_fire[FLOW] = flow_req_valid && flow_req_ready && !halted;
  assign beat_fire[PYRAMID] = pyr_beat_valid && pyr_beat_ready && !halted;
  assign beat_fire[FLOW] = flow_beat_valid && flow_beat_ready && !halted;
  assign done_fire[PYRAMID] = pyr_done_valid;
  assign done_fire[FLOW] = flow_done_valid;
  assign band_req_fire = band_req_valid && band_req_ready && !halted;
  assign band_rsp_fire = band_rsp_valid && band_rsp_ready;
  assign source_req_fire = source_req_valid && source_req_ready && !halted;
  assign source_rsp_fire = source_rsp_valid && source_rsp_ready;

  // bursts outstanding per id, address handshake to response
  count_t [3:0] write_outstanding;
  count_t [3:0] read_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_outstanding <= '0;
      read_outstanding  <= '0;
    end else begin
      for (int unsigned id = 0; id < 4; id++) begin
        write_outstanding[id] <= write_outstanding[id]
            + COUNT_W'(aw_fire && m_axi_awid == AXI_ID_W'(id))
            - COUNT_W'(b_fire && m_axi_bid == AXI_ID_W'(id));
        read_outstanding[id] <= read_outstanding[id]
            + COUNT_W'(ar_fire && m_axi_arid == AXI_ID_W'(id))
            - COUNT_W'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_W'(id));
      end
    end
  end

  // write bursts whose data has not all been sent, in address order
  logic [  W_QUEUE-1:0][AXI_LEN_W-1:0] w_len;
  logic [  W_QUEUE-1:0]                w_client;
  logic [W_QUEUE_W-1:0]                w_head;
  logic [W_QUEUE_W-1:0]                w_tail;
  logic [  W_QUEUE_W:0]                w_count;
  logic [AXI_LEN_W-1:0]                w_beat;
  logic                                w_head_client;
  logic                                w_burst_end;

  assign w_head_client = w_client[w_head];
  assign w_burst_end   = w_fire && w_count != '0 && w_beat == w_len[w_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_len    <= '0;
      w_client <= '0;
      w_head   <= '0;
      w_tail   <= '0;
      w_count  <= '0;
      w_beat   <= '0;
    end else begin
      if (aw_fire) begin
        w_len[w_tail]    <= m_axi_awlen;
        w_client[w_tail] <= m_axi_awid == AXI_ID_FLOW;
        w_tail           <= w_tail + 1'b1;
      end
      if (w_fire) begin
        w_beat <= w_burst_end ? '0 : w_beat + 1'b1;
      end
      if (w_burst_end) begin
        w_head <= w_head + 1'b1;
      end
      w_count <= w_count + (W_QUEUE_W + 1)'(aw_fire) - (W_QUEUE_W + 1)'(w_burst_end);
    end
  end

  // Conservation is counted only until the first abort or error response,
  // because both drop buffered data and rows by design.
  logic disturbed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disturbed <= 1'b0;
    end else if (abort_frame || halted || (b_fire && m_axi_bresp != AXI_RESP_OKAY && m_axi_bresp != AXI_RESP_EXOKAY)
                 || (r_fire && m_axi_rresp != AXI_RESP_OKAY && m_axi_rresp != AXI_RESP_EXOKAY)) begin
      disturbed <= 1'b1;
    end
  end

  // beats and rows per write client
  balance_t [1:0] beats_unissued;
  balance_t [1:0] beats_unsent;
  balance_t [1:0] rows_open;
  balance_t       band_beats_held;
  balance_t       source_beats_held;
  balance_t       band_rows_open;
  balance_t       source_rows_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_unissued    <= '0;
      beats_unsent      <= '0;
      rows_open         <= '0;
      band_beats_held   <= '0;
      source_beats_held <= '0;
      band_rows_open    <= '0;
      source_rows_open  <= '0;
    end else if (!disturbed) begin
      for (int unsigned client = 0; client < 2; client++) begin
        beats_unissued[client] <= beats_unissued[client] + BALANCE_W'(beat_fire[client])
            - ((aw_fire && m_axi_awid == AXI_ID_W'(client)) ?
               BALANCE_W'(m_axi_awlen) + 1'b1 : '0);
        beats_unsent[client] <= beats_unsent[client]
            + ((aw_fire && m_axi_awid == AXI_ID_W'(client)) ?
               BALANCE_W'(m_axi_awlen) + 1'b1 : '0)
            - BALANCE_W'(w_fire && w_count != '0 && w_head_client == 1'(client));
        rows_open[client] <= rows_open[client] + BALANCE_W'(row_fire[client])
            - BALANCE_W'(done_fire[client]);
      end
      band_beats_held <= band_beats_held + BALANCE_W'(r_fire && m_axi_rid == AXI_ID_BAND)
          - BALANCE_W'(band_rsp_fire);
      source_beats_held <= source_beats_held + BALANCE_W'(r_fire && m_axi_rid == AXI_ID_SOURCE)
          - BALANCE_W'(source_rsp_fire);
      band_rows_open <= band_rows_open + BALANCE_W'(band_req_fire)
          - BALANCE_W'(band_rsp_fire && band_rsp.last);
      source_rows_open <= source_rows_open + BALANCE_W'(source_req_fire)
          - BALANCE_W'(source_rsp_fire && source_rsp.last);
    end
  end

  // the same balances counted through aborts and errors, which may drop rows
  // and beats but never add one
  balance_t [1:0] rows_kept;
  balance_t       band_beats_kept;
  balance_t       source_beats_kept;
  balance_t       band_rows_kept;
  balance_t       source_rows_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_kept         <= '0;
      band_beats_kept   <= '0;
      source_beats_kept <= '0;
      band_rows_kept    <= '0;
      source_rows_kept  <= '0;
    end else begin
      for (int unsigned client = 0; client < 2; client++) begin
        rows_kept[client] <= rows_kept[client] + BALANCE_W'(row_fire[client])
            - BALANCE_W'(done_fire[client]);
      end
      band_beats_kept <= band_beats_kept + BALANCE_W'(r_fire && m_axi_rid == AXI_ID_BAND)
          - BALANCE_W'(band_rsp_fire);
      source_beats_kept <= source_beats_kept + BALANCE_W'(r_fire && m_axi_rid == AXI_ID_SOURCE)
          - BALANCE_W'(source_rsp_fire);
      band_rows_kept <= band_rows_kept + BALANCE_W'(band_req_fire)
          - BALANCE_W'(band_rsp_fire && band_rsp.last);
      source_rows_kept <= source_rows_kept + BALANCE_W'(source_req_fire)
          - BALANCE_W'(source_rsp_fire && source_rsp.last);
    end
  end

  logic settled;

  assign settled = write_outstanding == '0 && read_outstanding == '0 && w_count == '0;

  // previous cycle, for the channel rules
  logic                  aw_waiting;
  logic                  w_waiting;
  logic                  ar_waiting;
  logic [  AXI_ID_W-1:0] awid_held;
  logic [AXI_ADDR_W-1:0] awaddr_held;
  logic [ AXI_LEN_W-1:0] awlen_held;
  logic [AXI_DATA_W-1:0] wdata_held;
  logic [AXI_STRB_W-1:0] wstrb_held;
  logic                  wlast_held;
  logic [  AXI_ID_W-1:0] arid_held;
  logic [AXI_ADDR_W-1:0] araddr_held;
  logic [ AXI_LEN_W-1:0] arlen_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting  <= 1'b0;
      w_waiting   <= 1'b0;
      ar_waiting  <= 1'b0;
      awid_held   <= '0;
      awaddr_held <= '0;
      awlen_held  <= '0;
      wdata_held  <= '0;
      wstrb_held  <= '0;
      wlast_held  <= 1'b0;
      arid_held   <= '0;
      araddr_held <= '0;
      arlen_held  <= '0;
    end else begin
      aw_waiting  <= m_axi_awvalid && !m_axi_awready;
      w_waiting   <= m_axi_wvalid && !m_axi_wready;
      ar_waiting  <= m_axi_arvalid && !m_axi_arready;
      awid_held   <= m_axi_awid;
      awaddr_held <= m_axi_awaddr;
      awlen_held  <= m_axi_awlen;
      wdata_held  <= m_axi_wdata;
      wstrb_held  <= m_axi_wstrb;
      wlast_held  <= m_axi_wlast;
      arid_held   <= m_axi_arid;
      araddr_held <= m_axi_araddr;
      arlen_held  <= m_axi_arlen;
    end
  end

  logic [PAGE_SUM_W-1:0] aw_end;
  logic [PAGE_SUM_W-1:0] ar_end;
  logic [AXI_LEN_W:0] ar_beat_limit;

  assign aw_end = PAGE_SUM_W'(m_axi_awaddr[11:0]) + ((PAGE_SUM_W'(m_axi_awlen) + 1'b1) << $clog2(
      BEAT_BYTES
  ));
  assign ar_end = PAGE_SUM_W'(m_axi_araddr[11:0]) + ((PAGE_SUM_W'(m_axi_arlen) + 1'b1) << $clog2(
      BEAT_BYTES
  ));
  assign ar_beat_limit = (m_axi_arid == AXI_ID_BAND) ?
      (AXI_LEN_W + 1)'(BAND_BEATS) : (AXI_LEN_W + 1)'(SOURCE_BEATS);

  // bursts outstanding within limits
  p_write_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid || m_axi_awid == AXI_ID_PYRAMID || m_axi_awid == AXI_ID_FLOW);
  p_read_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || m_axi_arid == AXI_ID_BAND || m_axi_arid == AXI_ID_SOURCE);
  p_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_outstanding[AXI_ID_PYRAMID]) + 32'(write_outstanding[AXI_ID_FLOW])
      <= WRITE_OUTSTANDING);
  p_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_outstanding[AXI_ID_BAND]) <= BAND_OUTSTANDING);
  p_source_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_outstanding[AXI_ID_SOURCE]) <= SOURCE_OUTSTANDING);

  // never more responses than bursts
  p_b_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      !b_fire || write_outstanding[m_axi_bid] != '0);
  p_r_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      !r_fire || read_outstanding[m_axi_rid] != '0);

  // write data follows its address, wlast on the final beat only
  p_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) !w_fire || w_count != '0);
  p_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_wvalid || w_count == '0 || m_axi_wlast == (w_beat == w_len[w_head]));
  p_w_queue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(w_count) < W_QUEUE);

  // no burst crosses a 4 KB page or exceeds its length
  p_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid || 32'(aw_end) <= PAGE_BYTES);
  p_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_arvalid || 32'(ar_end) <= PAGE_BYTES);
  p_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid || 32'(m_axi_awlen) < WRITE_BEATS);
  p_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || (AXI_LEN_W + 1)'(m_axi_arlen) < ar_beat_limit);

  // valid held, payload stable until ready
  p_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aw_waiting || (m_axi_awvalid && m_axi_awid == awid_held
      && m_axi_awaddr == awaddr_held && m_axi_awlen == awlen_held));
  p_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !w_waiting || (m_axi_wvalid && m_axi_wstrb == wstrb_held && m_axi_wlast == wlast_held));
  p_w_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !w_waiting || m_axi_wdata == wdata_held);
  p_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ar_waiting || (m_axi_arvalid && m_axi_arid == arid_held
      && m_axi_araddr == araddr_held && m_axi_arlen == arlen_held));

  // nothing invented or duplicated before the first abort or error
  p_write_beats_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      disturbed || (beats_unissued[PYRAMID] >= 0 && beats_unissued[FLOW] >= 0));
  p_write_beats_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      disturbed || (beats_unsent[PYRAMID] >= 0 && beats_unsent[FLOW] >= 0));
  p_rows_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      disturbed || (rows_open[PYRAMID] >= 0 && rows_open[FLOW] >= 0));
  p_read_beats_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      disturbed || (band_beats_held >= 0 && source_beats_held >= 0));
  p_read_rows_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      disturbed || (band_rows_open >= 0 && source_rows_open >= 0));

  // every burst retired before the drain ends, and nothing repeated across it
  p_drain_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !drained || settled);
  p_rows_done_across_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_kept[PYRAMID] >= 0 && rows_kept[FLOW] >= 0);
  p_read_beats_across_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_beats_kept >= 0 && source_beats_kept >= 0);
  p_read_rows_across_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_rows_kept >= 0 && source_rows_kept >= 0);

  // the limits are reached
  c_write_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(write_outstanding[AXI_ID_PYRAMID]) + 32'(write_outstanding[AXI_ID_FLOW])
      == WRITE_OUTSTANDING);
  c_band_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(read_outstanding[AXI_ID_BAND]) == BAND_OUTSTANDING);
  c_source_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(read_outstanding[AXI_ID_SOURCE]) == SOURCE_OUTSTANDING);

`ifndef SYNTHESIS
  a_write_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == AXI_ID_PYRAMID || m_axi_awid == AXI_ID_FLOW);
  a_read_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == AXI_ID_BAND || m_axi_arid == AXI_ID_SOURCE);
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> 32'(write_outstanding[AXI_ID_PYRAMID]) + 32'(write_outstanding[AXI_ID_FLOW])
      < WRITE_OUTSTANDING + 32'(b_fire));
  a_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && m_axi_arid == AXI_ID_BAND |-> 32'(read_outstanding[AXI_ID_BAND])
      < BAND_OUTSTANDING + 32'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_BAND));
  a_source_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && m_axi_arid == AXI_ID_SOURCE |-> 32'(read_outstanding[AXI_ID_SOURCE])
      < SOURCE_OUTSTANDING + 32'(r_fire && m_axi_rlast && m_axi_rid == AXI_ID_SOURCE));
  a_b_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> write_outstanding[m_axi_bid] != '0);
  a_r_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> read_outstanding[m_axi_rid] != '0);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_count != '0);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && w_count != '0 |-> m_axi_wlast == (w_beat == w_len[w_head]));
  a_w_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> 32'(w_count) < W_QUEUE - 1 + 32'(w_burst_end));
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> 32'(aw_end) <= PAGE_BYTES);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> 32'(ar_end) <= PAGE_BYTES);
  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 32'(m_axi_awlen) < WRITE_BEATS);
  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (AXI_LEN_W + 1)'(m_axi_arlen) < ar_beat_limit);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  a_write_beats_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disturbed |-> beats_unissued[PYRAMID] >= 0 && beats_unissued[FLOW] >= 0);
  a_write_beats_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disturbed |-> beats_unsent[PYRAMID] >= 0 && beats_unsent[FLOW] >= 0);
  a_rows_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disturbed |-> rows_open[PYRAMID] >= 0 && rows_open[FLOW] >= 0);
  a_read_beats_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disturbed |-> band_beats_held >= 0 && source_beats_held >= 0);
  a_read_rows_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disturbed |-> band_rows_open >= 0 && source_rows_open >= 0);
  a_drain_complete :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> settled);
  a_rows_done_across_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire[PYRAMID] || done_fire[FLOW] |-> rows_kept[PYRAMID] >= 0 && rows_kept[FLOW] >= 0);
  a_read_across_aborts :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_rsp_fire || source_rsp_fire |-> band_beats_kept >= 0 && source_beats_kept >= 0
      && band_rows_kept >= 0 && source_rows_kept >= 0);
`endif

endmodule
