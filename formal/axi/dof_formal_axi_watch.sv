module dof_formal_axi_watch
  import dof_pkg::*;
#(
    parameter  int unsigned COUNT_W   = 7,
    localparam int unsigned TRACKER_W = $clog2(WRITE_OUTSTANDING + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [                 3:0] watch_pick,
    input logic          [        AXI_ID_W-1:0] m_axi_awid,
    input logic          [      AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic          [       AXI_LEN_W-1:0] m_axi_awlen,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input logic          [        AXI_ID_W-1:0] m_axi_bid,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready,
    input logic          [        AXI_ID_W-1:0] m_axi_arid,
    input logic          [      AXI_ADDR_W-1:0] m_axi_araddr,
    input logic          [       AXI_LEN_W-1:0] m_axi_arlen,
    input logic                                 m_axi_arvalid,
    input logic                                 m_axi_arready,
    input logic          [        AXI_ID_W-1:0] m_axi_rid,
    input logic                                 m_axi_rlast,
    input logic                                 m_axi_rvalid,
    input logic                                 m_axi_rready,
    // bursts as the master grants and retires them
    input logic          [                 1:0] write_grant,
    input logic          [      AXI_ADDR_W-1:0] write_grant_addr,
    input logic          [       AXI_LEN_W-1:0] write_grant_len,
    input logic          [                 1:0] write_retire,
    input logic          [                 1:0] read_grant,
    input logic          [      AXI_ADDR_W-1:0] read_grant_addr,
    input logic          [       AXI_LEN_W-1:0] read_grant_len,
    input logic          [                 1:0] read_retire,
    input logic          [1:0][ TRACKER_W-1:0] write_tracked,
    input logic          [1:0][ TRACKER_W-1:0] read_tracked,
    // bursts outstanding at the port, per id
    input logic          [3:0][   COUNT_W-1:0] write_outstanding,
    input logic          [3:0][   COUNT_W-1:0] read_outstanding
);

  localparam int unsigned IDS = 4;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_GRANTED,
    WATCH_ISSUED
  } watch_e;

  // channel of every id, and the master's client of each
  function automatic logic is_write(int unsigned id);
    return id == AXI_ID_PYRAMID || id == AXI_ID_FLOW;
  endfunction

  function automatic int unsigned client_of(int unsigned id);
    return (id == AXI_ID_FLOW || id == AXI_ID_SOURCE) ? 1 : 0;
  endfunction

  logic aw_fire;
  logic b_fire;
  logic ar_fire;
  logic r_last_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // one watched burst per id, picked by the solver at its grant
  watch_e [IDS-1:0]                 state;
  logic   [IDS-1:0][AXI_ADDR_W-1:0] watch_addr;
  logic   [IDS-1:0][ AXI_LEN_W-1:0] watch_len;
  logic   [IDS-1:0][ TRACKER_W-1:0] retire_ahead;
  logic   [IDS-1:0][   COUNT_W-1:0] port_ahead;
  logic   [IDS-1:0]                 responded;

  logic   [IDS-1:0]                 grant;
  logic   [IDS-1:0]                 issue;
  logic   [IDS-1:0]                 response;
  logic   [IDS-1:0]                 retire;
  logic   [IDS-1:0]                 own_issue;
  logic   [IDS-1:0]                 own_response;
  logic   [IDS-1:0]                 own_retire;

  always_comb begin
    for (int unsigned id = 0; id < IDS; id++) begin
      int unsigned client;
      client = client_of(id);
      if (is_write(id)) begin
        grant[id]    = write_grant[client];
        issue[id]    = aw_fire && 32'(m_axi_awid) == id;
        response[id] = b_fire && 32'(m_axi_bid) == id;
        retire[id]   = write_retire[client];
      end else begin
        grant[id]    = read_grant[client];
        issue[id]    = ar_fire && 32'(m_axi_arid) == id;
        response[id] = r_last_fire && 32'(m_axi_rid) == id;
        retire[id]   = read_retire[client];
      end
      own_issue[id]    = state[id] == WATCH_GRANTED && issue[id];
      own_response[id] = state[id] == WATCH_ISSUED && response[id] && port_ahead[id] == '0;
      own_retire[id]   = state[id] != WATCH_IDLE && retire[id] && retire_ahead[id] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= {IDS{WATCH_IDLE}};
      watch_addr   <= '0;
      watch_len    <= '0;
      retire_ahead <= '0;
      port_ahead   <= '0;
      responded    <= '0;
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        case (state[id])
          WATCH_IDLE: begin
            if (grant[id] && watch_pick[id]) begin
              state[id]        <= WATCH_GRANTED;
              watch_addr[id]   <= is_write(id) ? write_grant_addr : read_grant_addr;
              watch_len[id]    <= is_write(id) ? write_grant_len : read_grant_len;
              retire_ahead[id] <= (is_write(id) ? write_tracked[client_of(id)] : read_tracked[client_of(id)])
                  - TRACKER_W'(retire[id]);
              responded[id]    <= 1'b0;
            end
          end
          WATCH_GRANTED: begin
            if (issue[id]) begin
              state[id] <= WATCH_ISSUED;
              port_ahead[id] <= (is_write(id) ? write_outstanding[id] : read_outstanding[id])
                  - COUNT_W'(response[id]);
            end
          end
          default: begin
            if (response[id]) begin
              port_ahead[id] <= port_ahead[id] - 1'b1;
            end
            if (own_response[id]) begin
              responded[id] <= 1'b1;
            end
          end
        endcase
        if (state[id] != WATCH_IDLE && retire[id]) begin
          retire_ahead[id] <= retire_ahead[id] - 1'b1;
          if (retire_ahead[id] == '0) begin
            state[id] <= WATCH_IDLE;
          end
        end
      end
    end
  end

  // the first address after the grant is the watched burst, within the limit
  p_watch_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_PYRAMID] || m_axi_awaddr == watch_addr[AXI_ID_PYRAMID]
      && m_axi_awlen == watch_len[AXI_ID_PYRAMID]);
  p_watch_issued_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_FLOW] || m_axi_awaddr == watch_addr[AXI_ID_FLOW]
      && m_axi_awlen == watch_len[AXI_ID_FLOW]);
  p_watch_issued_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_BAND] || m_axi_araddr == watch_addr[AXI_ID_BAND]
      && m_axi_arlen == watch_len[AXI_ID_BAND]);
  p_watch_issued_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_SOURCE] || m_axi_araddr == watch_addr[AXI_ID_SOURCE]
      && m_axi_arlen == watch_len[AXI_ID_SOURCE]);

  // no address of another client and no second address while it waits
  p_watch_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state[AXI_ID_PYRAMID] == WATCH_GRANTED && aw_fire) || m_axi_awid == AXI_ID_PYRAMID);
  p_watch_single_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state[AXI_ID_FLOW] == WATCH_GRANTED && aw_fire) || m_axi_awid == AXI_ID_FLOW);
  p_watch_single_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state[AXI_ID_BAND] == WATCH_GRANTED && ar_fire) || m_axi_arid == AXI_ID_BAND);
  p_watch_single_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state[AXI_ID_SOURCE] == WATCH_GRANTED && ar_fire) || m_axi_arid == AXI_ID_SOURCE);

  // outstanding bursts when the watched one is issued
  p_watch_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(own_issue[AXI_ID_PYRAMID] || own_issue[AXI_ID_FLOW])
      || 32'(write_outstanding[AXI_ID_PYRAMID]) + 32'(write_outstanding[AXI_ID_FLOW])
      < WRITE_OUTSTANDING + 32'(b_fire));
  p_watch_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_BAND] || 32'(read_outstanding[AXI_ID_BAND])
      < BAND_OUTSTANDING + 32'(response[AXI_ID_BAND]));
  p_watch_source_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_issue[AXI_ID_SOURCE] || 32'(read_outstanding[AXI_ID_SOURCE])
      < SOURCE_OUTSTANDING + 32'(response[AXI_ID_SOURCE]));

  // retired once, by the master, after its own response
  logic [IDS-1:0] retire_answered;

  always_comb begin
    for (int unsigned id = 0; id < IDS; id++) begin
      retire_answered[id] = !own_retire[id] || responded[id];
    end
  end

  p_watch_retired :
  assert property (@(posedge clk) disable iff (!rst_n) &retire_answered);

  // a watched burst of each channel is retired
  c_watch_write_retired :
  cover property (@(posedge clk) disable iff (!rst_n) own_retire[AXI_ID_PYRAMID]);
  c_watch_read_retired :
  cover property (@(posedge clk) disable iff (!rst_n) own_retire[AXI_ID_BAND]);

endmodule
