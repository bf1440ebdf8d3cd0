module dof_top
  import dof_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  presetn,
    // APB4 slave
    input  logic [          11:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [          31:0] prdata,
    output logic                  pslverr,
    // luma stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [          15:0] s_axis_tdata,
    input  logic                  s_axis_tuser,
    input  logic                  s_axis_tlast,
    // AXI4 master, write address
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    // write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    // write response
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    // read address
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    // read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    // interrupts
    output logic                  irq_frame,
    output logic                  irq_row,
    output logic                  irq_error
);

  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned GRAD_PIX_W = 2 * GRAD_W;

  typedef logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] pixel_window_t;
  typedef logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][GRAD_PIX_W-1:0] grad_window_t;

  // configuration and commands
  dof_cfg_t                                                 cfg_front;
  dof_cfg_t                                                 cfg_back;
  dof_cmd_t                                                 cmd;

  // front end
  logic                                                     ingest_frame_start;
  logic                                                     ingest_dropping;
  logic                                                     frame_accept;
  logic                                                     frame_reject;
  logic                                                     pixel_valid;
  logic                                                     pixel_ready;
  dof_pixel_t                                               pixel;
  logic                                                     front_end;
  logic               [      HEIGHT_W-1:0]                  front_rows;
  dof_stream_events_t                                       stream_events;
  logic                                                     source_req_valid;
  logic                                                     source_req_ready;
  dof_read_req_t                                            source_req;
  logic                                                     source_rsp_valid;
  logic                                                     source_rsp_ready;
  dof_read_rsp_t                                            source_rsp;

  dof_outcome_e                                             front_outcome;
  logic                                                     source_start_taken;
  logic               [              31:0]                  bp_cycles;

  // pyramid and I store
  dof_ring_ptr_t                                            i_write_ptr;
  dof_ring_ptr_t                                            i_done_ptr;
  dof_ring_ptr_t                                            i_release_ptr;
  logic                                                     pyr_front_valid;
  dof_front_t                                               pyr_front;
  logic                                                     pyr_req_valid;
  logic                                                     pyr_req_ready;
  dof_row_write_t                                           pyr_req;
  logic                                                     pyr_beat_valid;
  logic                                                     pyr_beat_ready;
  dof_beat_t                                                pyr_beat;
  logic                                                     pyr_done_valid;
  dof_row_done_t                                            pyr_done;
  logic               [   FRAME_CNT_W-1:0]                  pyr_done_frame;
  logic                                                     i_window_valid;
  dof_window_req_t                                          i_window_req;
  logic                                                     i_window_rsp_valid;
  pixel_window_t                                            i_window_rsp;
  logic                                                     i_word_valid;
  logic                                                     i_word_ready;
  dof_word_req_t                                            i_word_req;
  logic                                                     i_word_rsp_valid;
  logic               [WORD_PIX*PIX_W-1:0]                  i_word_rdata;

  // gradients and tensors
  logic                                                     group_valid;
  logic                                                     group_ready;
  dof_group_t                                               group;
  logic                                                     grad_window_valid;
  dof_window_req_t                                          grad_window_req;
  logic                                                     grad_window_rsp_valid;
  grad_window_t                                             grad_window_rsp;
  dof_ring_ptr_t                                            grad_release_ptr;
  logic                                                     tensor_valid;
  logic                                                     tensor_ready;
  dof_tensor_t                                              tensor;

  // band
  logic               [    MAX_LEVELS-1:0][FRAME_CNT_W-1:0] received_frame;
  dof_ring_ptr_t                                            received_rows;
  logic                                                     band_frame_valid;
  logic                                                     band_frame_ready;
  dof_front_t                                               band_frame;
  dof_ring_ptr_t                                            j_resident_ptr;
  dof_ring_ptr_t                                            j_release_ptr;
  logic               [    MAX_LEVELS-1:0][     SLOT_W-1:0] j_base_slot;
  logic                                                     band_req_valid;
  logic                                                     band_req_ready;
  dof_read_req_t                                            band_req;
  logic                                                     band_rsp_valid;
  logic                                                     band_rsp_ready;
  dof_read_rsp_t                                            band_rsp;
  dof_row_done_t                                            band_rsp_tag;
  logic                                                     j_window_valid;
  dof_window_req_t                                          j_window_req;
  logic                                                     j_window_rsp_valid;
  pixel_window_t                                            j_window_rsp;

  // scheduler, warp and solve
  logic                                                     back_start;
  logic                                                     back_end;
  logic                                                     back_busy;
  logic                                                     back_pending;
  logic                                                     back_aborted;
  logic                                                     back_flushed;
  logic                                                     back_written;
  logic                                                     frame_drop;
  logic                                                     report_valid;
  dof_outcome_e                                             report_outcome;
  logic               [   FRAME_CNT_W-1:0]                  report_frame;
  logic               [      HEIGHT_W-1:0]                  back_rows;
  logic                                                     issue_valid;
  logic                                                     issue_first;
  dof_issue_t                                               issue;
  logic                                                     mismatch_valid;
  dof_mismatch_t                                            mismatch;
  logic                                                     update_valid;
  dof_update_t                                              update;
  logic               [      CONTEXTS-1:0]                  context_ready;
  logic                                                     result_valid;
  dof_result_t                                              result;
  logic               [              23:0]                  line_cycles;

  // flow rows and statistics
  logic                                                     stats_done;
  logic               [              31:0]                  stats_count;
  logic               [         TILES-1:0][           31:0] stats_tiles;
  logic                                                     flow_credit;
  logic                                                     flow_req_valid;
  logic                                                     flow_req_ready;
  dof_row_write_t                                           flow_req;
  logic                                                     flow_beat_valid;
  logic                                                     flow_beat_ready;
  dof_beat_t                                                flow_beat;
  logic                                                     flow_done_valid;
  // only the prior flag of a flow-write response is read here
  /* verilator lint_off UNUSEDSIGNAL */
  dof_row_done_t                                            flow_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     flow_row_done;
  // prior map
  logic                                                     prior_valid;
  logic                                                     report_prior;
  logic                                                     prior_start;
  logic                                                     prior_buffer;
  logic                                                     prior_release;
  logic                                                     prior_beat_valid;
  dof_prior_beat_t                                          prior_beat;
  logic                                                     prior_result_valid;
  dof_result_t                                              prior_result;
  logic                                                     prior_credit;
  logic                                                     prior_row_done;

  // memory errors
  logic                                                     axi_error_valid;
  logic               [               1:0]                  axi_error_count;
  dof_axi_error_t                                           axi_error;
  logic                                                     axi_halted;
  logic                                                     axi_drained;

  dof_frame_t                                               front_tag;
  logic               [   FRAME_CNT_W-1:0]                  next_frame;
  logic                                                     ref_valid;
  logic                                                     front_busy;

  // Outputs that no unit consumes yet. They stay wired so that the missing
  // consumers can be connected without touching the producers.
  /* verilator lint_off UNUSEDSIGNAL */
  dof_row_done_t                                            source_rsp_tag;
  dof_ring_ptr_t                                            i_written_ptr;
  logic               [    MAX_LEVELS-1:0]                  pyr_accepted;
  dof_ring_ptr_t                                            grad_write_ptr;
  logic                                                     front_ready;
  logic                                                     fill_allowed;
  // the reference flag of the back frame is not read here
  dof_frame_t                                               back_frame;
  /* verilator lint_on UNUSEDSIGNAL */

  // flow-write responses of flow rows and of prior map rows
  assign flow_row_done  = flow_done_valid && !flow_done.prior;
  assign prior_row_done = flow_done_valid && flow_done.prior;

  // reset synchronizers
  logic engine_rst_n;
  logic engine_enable;
  logic apb_rst_n;
  logic apb_enable_next;

  // each domain takes only the synchronizer outputs that it uses
  /* verilator lint_off PINCONNECTEMPTY */
  dof_reset_sync #(
      .STAGES(3)
  ) u_engine_reset (
      .clk             (clk),
      .rst_n_in        (rst_n),
      .rst_n_out       (engine_rst_n),
      .port_enable     (engine_enable),
      .port_enable_next()
  );

  dof_reset_sync #(
      .STAGES(3)
  ) u_apb_reset (
      .clk             (clk),
      .rst_n_in        (presetn),
      .rst_n_out       (apb_rst_n),
      .port_enable     (),
      .port_enable_next(apb_enable_next)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  dof_csr u_csr (
      .clk              (clk),
      .rst_n            (engine_rst_n),
      .engine_enable    (engine_enable),
      .presetn          (apb_rst_n),
      .presetn_pin      (presetn),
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
      .start_request    (ingest_frame_start),
      .start_accept     (frame_accept),
      .start_reject     (frame_reject),
      .start_taken      (source_start_taken),
      .back_take        (back_start),
      .back_frame       (back_frame.frame),
      .cfg_front        (cfg_front),
      .cfg_back         (cfg_back),
      .cmd              (cmd),
      .front_busy       (front_busy),
      .back_busy        (back_busy),
      .pending          (back_pending),
      .ref_valid        (ref_valid),
      .prior_valid      (prior_valid),
      .draining         (axi_halted),
      .dropping         (ingest_dropping),
      .next_frame       (next_frame),
      .line_cycles      (line_cycles),
      .front_end        (front_end),
      .bp_count         (bp_cycles),
      .flow_row_done    (flow_row_done),
      .frame_end_valid  (report_valid),
      .frame_end_outcome(report_outcome),
      .frame_end_number (report_frame),
      .frame_end_prior  (report_prior),
      .stream_events    (stream_events),
      .axi_error_valid  (axi_error_valid),
      .axi_error_count  (axi_error_count),
      .axi_error        (axi_error),
      .back_end         (back_end),
      .back_aborted     (back_aborted),
      .stats_count      (stats_count),
      .stats_frame      (back_frame.frame),
      .stats_tiles      (stats_tiles),
      .irq_frame        (irq_frame),
      .irq_row          (irq_row),
      .irq_error        (irq_error)
  );

  dof_ingest u_ingest (
      .clk             (clk),
      .rst_n           (engine_rst_n),
      .port_enable     (engine_enable),
      .cmd             (cmd),
      .drain           (axi_halted),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .frame_start     (ingest_frame_start),
      .frame_accept    (frame_accept),
      .frame_reject    (frame_reject),
      .cfg_front       (cfg_front),
      .pending         (back_pending),
      .start_taken     (source_start_taken),
      .source_req_valid(source_req_valid),
      .source_req_ready(source_req_ready),
      .source_req      (source_req),
      .source_rsp_valid(source_rsp_valid),
      .source_rsp_ready(source_rsp_ready),
      .source_rsp      (source_rsp),
      .pixel_valid     (pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel           (pixel),
      .frame_end       (front_end),
      .frame_outcome   (front_outcome),
      .frame_rows      (front_rows),
      .events          (stream_events),
      .bp_cycles       (bp_cycles),
      .dropping        (ingest_dropping)
  );

  dof_pyr u_pyr (
      .clk                (clk),
      .rst_n              (engine_rst_n),
      .abort              (axi_halted),
      .cfg                (cfg_front),
      .frame_info         (front_tag),
      .pixel_valid        (pixel_valid),
      .pixel_ready        (pixel_ready),
      .pixel              (pixel),
      .release_ptr        (i_release_ptr),
      .write_ptr          (i_write_ptr),
      .done_ptr           (i_done_ptr),
      .written_ptr        (i_written_ptr),
      .front_valid        (pyr_front_valid),
      .front              (pyr_front),
      .interlock_frame    (received_frame),
      .interlock_rows     (received_rows),
      .row_write_valid    (pyr_req_valid),
      .row_write_ready    (pyr_req_ready),
      .row_write          (pyr_req),
      .beat_valid         (pyr_beat_valid),
      .beat_ready         (pyr_beat_ready),
      .beat               (pyr_beat),
      .row_done_valid     (pyr_done_valid),
      .row_done           (pyr_done),
      .row_done_frame     (pyr_done_frame),
      .window_valid       (i_window_valid),
      .window_req         (i_window_req),
      .window_rsp_valid   (i_window_rsp_valid),
      .window_rsp         (i_window_rsp),
      .grad_word_valid    (i_word_valid),
      .grad_word_ready    (i_word_ready),
      .grad_word_req      (i_word_req),
      .grad_word_rsp_valid(i_word_rsp_valid),
      .grad_word_rdata    (i_word_rdata)
  );

  dof_grad u_grad (
      .clk              (clk),
      .rst_n            (engine_rst_n),
      .abort            (axi_halted),
      .cfg              (cfg_back),
      .frame_base_valid (pyr_front_valid),
      .frame_base       (pyr_front.base),
      .frame_base_number(pyr_front.frame.frame),
      .back_start       (back_start),
      .back_frame       (back_frame.frame),
      .group_valid      (group_valid),
      .group_ready      (group_ready),
      .group            (group),
      .i_word_valid     (i_word_valid),
      .i_word_ready     (i_word_ready),
      .i_word_req       (i_word_req),
      .i_word_rsp_valid (i_word_rsp_valid),
      .i_word_rdata     (i_word_rdata),
      .window_valid     (grad_window_valid),
      .window_req       (grad_window_req),
      .window_rsp_valid (grad_window_rsp_valid),
      .window_rsp       (grad_window_rsp),
      .write_ptr        (grad_write_ptr),
      .release_ptr      (grad_release_ptr),
      .tensor_valid     (tensor_valid),
      .tensor_ready     (tensor_ready),
      .tensor           (tensor)
  );

  dof_band u_band (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .cfg               (cfg_back),
      .frame_valid       (band_frame_valid),
      .frame_ready       (band_frame_ready),
      .frame             (band_frame),
      .frame_done        (back_end),
      .frame_aborted     (back_flushed),
      .frame_abort       (axi_halted),
      .frame_drop        (frame_drop),
      .axi_drained       (axi_drained),
      .front_rows_valid  (front_end),
      .front_rows        (front_rows),
      .j_release_ptr     (j_release_ptr),
      .j_resident_ptr    (j_resident_ptr),
      .j_base_slot       (j_base_slot),
      .received_frame    (received_frame),
      .received_rows     (received_rows),
      .pyr_start         (pyr_front_valid),
      .pyr_frame         (pyr_front.frame.frame),
      .pyr_done_valid    (pyr_done_valid),
      .pyr_done          (pyr_done),
      .pyr_done_frame    (pyr_done_frame),
      .band_req_valid    (band_req_valid),
      .band_req_ready    (band_req_ready),
      .band_req          (band_req),
      .band_rsp_valid    (band_rsp_valid),
      .band_rsp_ready    (band_rsp_ready),
      .band_rsp          (band_rsp),
      .band_rsp_tag      (band_rsp_tag),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .j_window_valid    (j_window_valid),
      .j_window_req      (j_window_req),
      .j_window_rsp_valid(j_window_rsp_valid),
      .j_window_rsp      (j_window_rsp)
  );

  dof_sched u_sched (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .cfg               (cfg_back),
      .cmd               (cmd),
      .cfg_front         (cfg_front),
      .start_request     (ingest_frame_start),
      .start_accept      (frame_accept),
      .start_reject      (frame_reject),
      .front_busy        (front_busy),
      .front_tag         (front_tag),
      .next_frame        (next_frame),
      .ref_valid         (ref_valid),
      .front_valid       (pyr_front_valid),
      .front_ready       (front_ready),
      .front             (pyr_front),
      .front_rows_valid  (front_end),
      .front_rows        (front_rows),
      .front_outcome     (front_outcome),
      .frame_abort       (axi_halted),
      .frame_drop        (frame_drop),
      .report_valid      (report_valid),
      .report_outcome    (report_outcome),
      .report_frame      (report_frame),
      .report_prior      (report_prior),
      .prior_valid       (prior_valid),
      .back_start        (back_start),
      .back_end          (back_end),
      .back_aborted      (back_aborted),
      .back_flushed      (back_flushed),
      .back_written      (back_written),
      .back_busy         (back_busy),
      .back_pending      (back_pending),
      .back_frame        (back_frame),
      .back_rows         (back_rows),
      .i_write_ptr       (i_write_ptr),
      .i_saved_ptr       (i_done_ptr),
      .j_resident_ptr    (j_resident_ptr),
      .i_release_ptr     (i_release_ptr),
      .grad_release_ptr  (grad_release_ptr),
      .j_release_ptr     (j_release_ptr),
      .fill_allowed      (fill_allowed),
      .band_frame_valid  (band_frame_valid),
      .band_frame_ready  (band_frame_ready),
      .band_frame        (band_frame),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .group_valid       (group_valid),
      .group_ready       (group_ready),
      .group             (group),
      .context_ready     (context_ready),
      .issue_valid       (issue_valid),
      .issue_first       (issue_first),
      .issue             (issue),
      .update_valid      (update_valid),
      .update            (update),
      .result_valid      (result_valid),
      .result            (result),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .flow_credit       (flow_credit),
      .prior_credit      (prior_credit),
      .flow_row_done     (flow_row_done),
      .prior_row_done    (prior_row_done),
      .stats_done        (stats_done),
      .line_cycles       (line_cycles)
  );

  dof_warp u_warp (
      .clk                  (clk),
      .rst_n                (engine_rst_n),
      .cfg                  (cfg_back),
      .frame_rows           (back_rows),
      .j_base_slot          (j_base_slot),
      .issue_valid          (issue_valid),
      .issue_first          (issue_first),
      .issue                (issue),
      .i_window_valid       (i_window_valid),
      .i_window_req         (i_window_req),
      .i_window_rsp_valid   (i_window_rsp_valid),
      .i_window_rsp         (i_window_rsp),
      .grad_window_valid    (grad_window_valid),
      .grad_window_req      (grad_window_req),
      .grad_window_rsp_valid(grad_window_rsp_valid),
      .grad_window_rsp      (grad_window_rsp),
      .j_window_valid       (j_window_valid),
      .j_window_req         (j_window_req),
      .j_window_rsp_valid   (j_window_rsp_valid),
      .j_window_rsp         (j_window_rsp),
      .mismatch_valid       (mismatch_valid),
      .mismatch             (mismatch)
  );

  // solve takes one issue per pixel-iteration, in the first cycle of its slot
  dof_solve u_solve (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .abort         (axi_halted),
      .cfg           (cfg_back),
      .tensor_valid  (tensor_valid),
      .tensor_ready  (tensor_ready),
      .tensor        (tensor),
      .issue_valid   (issue_first),
      .issue         (issue),
      .mismatch_valid(mismatch_valid),
      .mismatch      (mismatch),
      .update_valid  (update_valid),
      .update        (update),
      .context_ready (context_ready)
  );

  dof_post u_post (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .cfg               (cfg_back),
      .frame_abort       (axi_halted),
      .frame_written     (back_written),
      .frame_buffer      (back_frame.buffer),
      .result_valid      (result_valid),
      .result            (result),
      .flow_credit       (flow_credit),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .prior_credit      (prior_credit),
      .flow_req_valid    (flow_req_valid),
      .flow_req_ready    (flow_req_ready),
      .flow_req          (flow_req),
      .flow_beat_valid   (flow_beat_valid),
      .flow_beat_ready   (flow_beat_ready),
      .flow_beat         (flow_beat),
      .stats_done        (stats_done),
      .stats_count       (stats_count),
      .stats_tiles       (stats_tiles)
  );

  dof_axi u_axi (
      .clk             (clk),
      .rst_n           (engine_rst_n),
      .port_enable     (engine_enable),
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
      .abort_frame     (cmd.abort_frame),
      .resume          (1'b1),
      .error_valid     (axi_error_valid),
      .error_count     (axi_error_count),
      .error           (axi_error),
      .halted          (axi_halted),
      .drained         (axi_drained),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

`ifndef SYNTHESIS
  // The release pointer follows the saved pointer of the pyramid, so an I row
  // is released only after it was sent to the memory. This rests on the
  // pyramid, which only advances the saved pointer, and is checked here.
  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_ring_checks
    logic [RING_W-1:0] check_saved_lead;

    assign check_saved_lead = i_done_ptr[level] - i_release_ptr[level];

    a_i_saved :
    assert property (@(posedge clk) disable iff (!engine_rst_n) !check_saved_lead[RING_W-1])
    else $error("level %0d I rows released before the pyramid saved them", level);
  end

  // Ring slot of the newest frame base offered to the scheduler, stepped from
  // slot 0 at counter 0. The counters wrap at 2^16, which is no multiple of
  // the ring depth, so the slot is followed from base to base. This rests on
  // the base steps of the pyramid and is checked here.
  dof_ring_ptr_t                              check_base;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] check_slot;

  always_ff @(posedge clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      check_base <= '0;
      check_slot <= '0;
    end else if (pyr_front_valid && front_ready) begin
      check_base <= pyr_front.base;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        check_slot[level] <= SLOT_W'((int'(check_slot[level]) +
            int'(RING_W'(pyr_front.base[level] - check_base[level]))) % i_rows(level));
      end
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_slot_checks
    int unsigned check_back;
    int unsigned check_expected;

    assign check_back = int'(RING_W'(check_base[level] - u_sched.i_base[level])) % i_rows(level);
    assign check_expected = (int'(check_slot[level]) + i_rows(level) - check_back) % i_rows(level);

    a_base_slot :
    assert property (@(posedge clk) disable iff (!engine_rst_n)
        u_sched.frame_start |-> int'(u_sched.i_base_slot[level]) == check_expected)
    else
      $error(
          "level %0d frame base slot %0d, expected %0d",
          level,
          u_sched.i_base_slot[level],
          check_expected
      );
  end

  // handshakes closed while a reset pin is low
  a_engine_ports_closed :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_arvalid && !m_axi_bready && !m_axi_rready && !pready);

  a_register_ports_closed :
  assert property (@(posedge clk) !presetn |-> !pready && !irq_frame && !irq_row && !irq_error);
`endif

endmodule
