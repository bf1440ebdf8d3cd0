module dof_formal_axi_env
  import dof_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pyr_req_valid,
    input logic                           pyr_req_ready,
    input dof_row_write_t                 pyr_req,
    input logic                           pyr_beat_valid,
    input logic                           pyr_beat_ready,
    input dof_beat_t                      pyr_beat,
    input logic                           flow_req_valid,
    input logic                           flow_req_ready,
    input dof_row_write_t                 flow_req,
    input logic                           flow_beat_valid,
    input logic                           flow_beat_ready,
    input dof_beat_t                      flow_beat,
    input logic                           band_req_valid,
    input logic                           band_req_ready,
    input dof_read_req_t                  band_req,
    input logic                           source_req_valid,
    input logic                           source_req_ready,
    input dof_read_req_t                  source_req,
    input logic                           halted,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic           [ AXI_ID_W-1:0] m_axi_awid,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic           [ AXI_ID_W-1:0] m_axi_bid,
    input logic           [          1:0] m_axi_bresp,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic           [ AXI_ID_W-1:0] m_axi_arid,
    input logic           [AXI_LEN_W-1:0] m_axi_arlen,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic           [ AXI_ID_W-1:0] m_axi_rid,
    input logic           [          1:0] m_axi_rresp,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready
);

  localparam int unsigned ROW_BYTES_MAX = MAX_WIDTH * 4;
  localparam int unsigned ROW_QUEUE = 4;
  localparam int unsigned ROW_QUEUE_W = $clog2(ROW_QUEUE);
  localparam int unsigned W_QUEUE = 8;
  localparam int unsigned W_QUEUE_W = $clog2(W_QUEUE);
  localparam int unsigned R_QUEUE = 16;
  localparam int unsigned R_QUEUE_W = $clog2(R_QUEUE);
  localparam int unsigned DUE_W = 6;
  localparam int unsigned ALIGN_W = $clog2(ROW_ALIGN);

  typedef logic [ROW_BYTES_W-1:0] bytes_t;

  // write clients
  logic           [1:0] req_valid;
  logic           [1:0] req_ready;
  dof_row_write_t [1:0] req;
  logic           [1:0] beat_valid;
  logic           [1:0] beat_ready;
  dof_beat_t      [1:0] beat;

  assign req_valid = {flow_req_valid, pyr_req_valid};
  assign req_ready = {flow_req_ready, pyr_req_ready};
  assign req = {flow_req, pyr_req};
  assign beat_valid = {flow_beat_valid, pyr_beat_valid};
  assign beat_ready = {flow_beat_ready, pyr_beat_ready};
  assign beat = {flow_beat, pyr_beat};

  // read clients
  logic          [1:0] read_valid;
  logic          [1:0] read_ready;
  dof_read_req_t [1:0] read_req;

  assign read_valid = {source_req_valid, band_req_valid};
  assign read_ready = {source_req_ready, band_req_ready};
  assign read_req   = {source_req, band_req};

  // requests and beats held until taken
  logic           [         1:0] req_waiting;
  dof_row_write_t [         1:0] req_held;
  logic           [         1:0] beat_waiting;
  dof_beat_t      [         1:0] beat_held;
  logic           [         1:0] read_waiting;
  dof_read_req_t  [         1:0] read_held;
  logic                          b_waiting;
  logic           [AXI_ID_W-1:0] bid_held;
  logic           [         1:0] bresp_held;
  logic                          r_waiting;
  logic           [AXI_ID_W-1:0] rid_held;
  logic           [         1:0] rresp_held;
  logic                          rlast_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_waiting  <= '0;
      req_held     <= '0;
      beat_waiting <= '0;
      beat_held    <= '0;
      read_waiting <= '0;
      read_held    <= '0;
      b_waiting    <= 1'b0;
      bid_held     <= '0;
      bresp_held   <= '0;
      r_waiting    <= 1'b0;
      rid_held     <= '0;
      rresp_held   <= '0;
      rlast_held   <= 1'b0;
    end else begin
      req_waiting  <= req_valid & ~req_ready;
      req_held     <= req;
      beat_waiting <= beat_valid & ~beat_ready;
      beat_held    <= beat;
      read_waiting <= read_valid & ~read_ready;
      read_held    <= read_req;
      b_waiting    <= m_axi_bvalid && !m_axi_bready;
      bid_held     <= m_axi_bid;
      bresp_held   <= m_axi_bresp;
      r_waiting    <= m_axi_rvalid && !m_axi_rready;
      rid_held     <= m_axi_rid;
      rresp_held   <= m_axi_rresp;
      rlast_held   <= m_axi_rlast;
    end
  end

  // Row sizes of the write clients, so that each client marks the final beat
  // of a row. An abort flushes the rows, as it does in the clients.
  bytes_t [1:0][  ROW_QUEUE-1:0] row_bytes;
  logic   [1:0][ROW_QUEUE_W-1:0] row_head;
  logic   [1:0][ROW_QUEUE_W-1:0] row_tail;
  logic   [1:0][  ROW_QUEUE_W:0] row_count;
  logic   [1:0][  ROW_BYTES_W:0] row_sent;
  logic   [1:0]                  row_fire;
  logic   [1:0]                  beat_fire;
  logic   [1:0]                  beat_final;

  for (genvar client = 0; client < 2; client++) begin : g_client
    assign row_fire[client] = req_valid[client] && req_ready[client] && !halted;
    assign beat_fire[client] = beat_valid[client] && beat_ready[client] && !halted;
    assign beat_final[client] = row_sent[client] + (ROW_BYTES_W + 1)'(BEAT_BYTES)
        >= (ROW_BYTES_W + 1)'(row_bytes[client][row_head[client]]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_bytes[client] <= '0;
        row_head[client]  <= '0;
        row_tail[client]  <= '0;
        row_count[client] <= '0;
        row_sent[client]  <= '0;
      end else if (halted) begin
        row_head[client]  <= '0;
        row_tail[client]  <= '0;
        row_count[client] <= '0;
        row_sent[client]  <= '0;
      end else begin
        if (row_fire[client]) begin
          row_bytes[client][row_tail[client]] <= req[client].bytes;
          row_tail[client] <= row_tail[client] + 1'b1;
        end
        if (beat_fire[client]) begin
          row_sent[client] <= beat[client].last ? '0
              : row_sent[client] + (ROW_BYTES_W + 1)'(BEAT_BYTES);
        end
        if (beat_fire[client] && beat[client].last) begin
          row_head[client] <= row_head[client] + 1'b1;
        end
        row_count[client] <= row_count[client] + (ROW_QUEUE_W + 1)'(row_fire[client])
            - (ROW_QUEUE_W + 1)'(beat_fire[client] && beat[client].last);
      end
    end

    e_req_held :
    assume property (@(posedge clk) disable iff (!rst_n)
        !req_waiting[client] || (req_valid[client] && req[client] == req_held[client]));
    e_req_shape :
    assume property (@(posedge clk) disable iff (!rst_n)
        !req_valid[client] || (req[client].addr[ALIGN_W-1:0] == '0
        && req[client].bytes != '0 && 32'(req[client].bytes) <= ROW_BYTES_MAX));
    // data is left free, so that the proof carries no payload
    e_beat_held :
    assume property (@(posedge clk) disable iff (!rst_n)
        !beat_waiting[client] || (beat_valid[client] && beat[client].last == beat_held[client].last));
    e_beat_of_row :
    assume property (@(posedge clk) disable iff (!rst_n)
        !beat_valid[client] || halted
        || (row_count[client] != '0 && beat[client].last == beat_final[client]));

    e_read_held :
    assume property (@(posedge clk) disable iff (!rst_n)
        !read_waiting[client] || (read_valid[client] && read_req[client] == read_held[client]));
    e_read_shape :
    assume property (@(posedge clk) disable iff (!rst_n)
        !read_valid[client] || (read_req[client].addr[ALIGN_W-1:0] == '0
        && read_req[client].bytes != '0 && 32'(read_req[client].bytes) <= ROW_BYTES_MAX));
  end

  // memory: a write response only once its burst's data has all arrived
  logic                            aw_fire;
  logic                            w_last_fire;
  logic [  W_QUEUE-1:0]            w_client;
  logic [W_QUEUE_W-1:0]            w_head;
  logic [W_QUEUE_W-1:0]            w_tail;
  logic [          1:0][DUE_W-1:0] b_due;
  logic                            b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_client <= '0;
      w_head   <= '0;
      w_tail   <= '0;
      b_due    <= '0;
    end else begin
      if (aw_fire) begin
        w_client[w_tail] <= m_axi_awid == AXI_ID_FLOW;
        w_tail           <= w_tail + 1'b1;
      end
      if (w_last_fire) begin
        w_head <= w_head + 1'b1;
      end
      for (int unsigned client = 0; client < 2; client++) begin
        b_due[client] <= b_due[client]
            + DUE_W'(w_last_fire && w_client[w_head] == 1'(client))
            - DUE_W'(b_fire && m_axi_bid[0] == 1'(client));
      end
    end
  end

  e_b_due :
  assume property (@(posedge clk) disable iff (!rst_n)
      !m_axi_bvalid || (m_axi_bid[1] == 1'b0 && b_due[m_axi_bid[0]] != '0));
  e_b_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      !b_waiting || (m_axi_bvalid && m_axi_bid == bid_held && m_axi_bresp == bresp_held));

  // memory: read data in order per id, rlast on the final beat
  logic [1:0][  R_QUEUE-1:0][AXI_LEN_W-1:0] r_len;
  logic [1:0][R_QUEUE_W-1:0]                r_head;
  logic [1:0][R_QUEUE_W-1:0]                r_tail;
  logic [1:0][  R_QUEUE_W:0]                r_count;
  logic [1:0][AXI_LEN_W-1:0]                r_beat;
  logic                                     ar_fire;
  logic                                     r_fire;
  logic                                     r_client;

  assign ar_fire  = m_axi_arvalid && m_axi_arready;
  assign r_fire   = m_axi_rvalid && m_axi_rready;
  assign r_client = m_axi_rid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_len   <= '0;
      r_head  <= '0;
      r_tail  <= '0;
      r_count <= '0;
      r_beat  <= '0;
    end else begin
      for (int unsigned client = 0; client < 2; client++) begin
        if (ar_fire && (m_axi_arid == AXI_ID_SOURCE) == 1'(client)) begin
          r_len[client][r_tail[client]] <= m_axi_arlen;
          r_tail[client] <= r_tail[client] + 1'b1;
        end
        if (r_fire && r_client == 1'(client)) begin
          r_beat[client] <= m_axi_rlast ? '0 : r_beat[client] + 1'b1;
          if (m_axi_rlast) begin
            r_head[client] <= r_head[client] + 1'b1;
          end
        end
        r_count[client] <= r_count[client]
            + (R_QUEUE_W + 1)'(ar_fire && (m_axi_arid == AXI_ID_SOURCE) == 1'(client))
            - (R_QUEUE_W + 1)'(r_fire && r_client == 1'(client) && m_axi_rlast);
      end
    end
  end

  e_r_due :
  assume property (@(posedge clk) disable iff (!rst_n)
      !m_axi_rvalid || (m_axi_rid[1] == 1'b1 && r_count[r_client] != '0
      && m_axi_rlast == (r_beat[r_client] == r_len[r_client][r_head[r_client]])));
  e_r_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      !r_waiting || (m_axi_rvalid && m_axi_rid == rid_held && m_axi_rresp == rresp_held
      && m_axi_rlast == rlast_held));

`ifndef SYNTHESIS
  e_b_due_sva :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> m_axi_bid[1] == 1'b0 && b_due[m_axi_bid[0]] != '0);
  e_b_held_sva :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ) && $stable(
      m_axi_bresp
  ));
  e_r_due_sva :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rid[1] && r_count[r_client] != '0
      && m_axi_rlast == (r_beat[r_client] == r_len[r_client][r_head[r_client]]));
  e_r_held_sva :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ));
`endif

endmodule
