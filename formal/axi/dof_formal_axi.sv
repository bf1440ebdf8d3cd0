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
    input logic                            m_axi_rvalid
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

endmodule
