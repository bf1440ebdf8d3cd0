// cover points of the test plan, counted at the ports, on checked words and in sched

typedef enum int {
  CP_PENDING_FRAME,
  CP_START_HELD,
  CP_STREAM_STALL,
  CP_ABORT_IDLE,
  CP_ABORT_FRONT,
  CP_ABORT_BACK,
  CP_ABORT_FRONT_BACK,
  CP_ABORT_PENDING,
  CP_ABORT_DRAINING,
  CP_ABORT_UNCLASSIFIED,
  CP_CLEAR_FRAME,
  CP_CLEAR_ROW,
  CP_COPY_CONFIG,
  CP_COPY_CTRL,
  CP_ERROR_PYRAMID_SLVERR,
  CP_ERROR_PYRAMID_DECERR,
  CP_ERROR_FLOW_SLVERR,
  CP_ERROR_FLOW_DECERR,
  CP_ERROR_BAND_SLVERR,
  CP_ERROR_BAND_DECERR,
  CP_ERROR_SOURCE_SLVERR,
  CP_ERROR_SOURCE_DECERR,
  CP_PARTIAL_GROUP_K1,
  CP_PARTIAL_GROUP_K2_3,
  CP_CLAMP_X,
  CP_CLAMP_Y,
  CP_INVALID_NO_THRESHOLD,
  CP_INVALID_THRESHOLD,
  CP_ENGINE_RESET_IDLE,
  CP_ENGINE_RESET_TRAFFIC,
  CP_ENGINE_RESET_DRAIN,
  CP_REGISTER_RESET_IDLE,
  CP_REGISTER_RESET_TRAFFIC,
  CP_REGISTER_RESET_DRAIN,
  CP_INTERLOCK_I_ROWS,
  CP_INTERLOCK_J_ROWS,
  CP_INTERLOCK_COARSE_ROWS,
  CP_INTERLOCK_ROW_BUFFER,
  CP_SHORT_SLOT_WAIT,
  CP_COARSE_STORE_FULL,
  CP_RING_WRAP,
  CP_BINS
} cover_bin_e;

longint unsigned cover_count[CP_BINS];

function automatic string cover_name(cover_bin_e point);
  case (point)
    CP_PENDING_FRAME: return "cp_pending_frame";
    CP_START_HELD: return "cp_pending_frame.start_held";
    CP_STREAM_STALL: return "cp_i_store_full.stream_stall";
    CP_ABORT_IDLE: return "cp_abort_in_state.idle";
    CP_ABORT_FRONT: return "cp_abort_in_state.front";
    CP_ABORT_BACK: return "cp_abort_in_state.back";
    CP_ABORT_FRONT_BACK: return "cp_abort_in_state.front_back";
    CP_ABORT_PENDING: return "cp_abort_in_state.pending";
    CP_ABORT_DRAINING: return "cp_abort_in_state.draining";
    CP_ABORT_UNCLASSIFIED: return "cp_abort_in_state.unclassified";
    CP_CLEAR_FRAME: return "cp_event_clear_same_cycle.frame";
    CP_CLEAR_ROW: return "cp_event_clear_same_cycle.row";
    CP_COPY_CONFIG: return "cp_copy_same_cycle.config";
    CP_COPY_CTRL: return "cp_copy_same_cycle.ctrl";
    CP_ERROR_PYRAMID_SLVERR: return "cp_error_each_client.pyramid_slverr";
    CP_ERROR_PYRAMID_DECERR: return "cp_error_each_client.pyramid_decerr";
    CP_ERROR_FLOW_SLVERR: return "cp_error_each_client.flow_slverr";
    CP_ERROR_FLOW_DECERR: return "cp_error_each_client.flow_decerr";
    CP_ERROR_BAND_SLVERR: return "cp_error_each_client.band_slverr";
    CP_ERROR_BAND_DECERR: return "cp_error_each_client.band_decerr";
    CP_ERROR_SOURCE_SLVERR: return "cp_error_each_client.source_slverr";
    CP_ERROR_SOURCE_DECERR: return "cp_error_each_client.source_decerr";
    CP_PARTIAL_GROUP_K1: return "cp_partial_group.k1";
    CP_PARTIAL_GROUP_K2_3: return "cp_partial_group.k2_3";
    CP_CLAMP_X: return "cp_flow_clamp.x_level0";
    CP_CLAMP_Y: return "cp_flow_clamp.y_level0";
    CP_INVALID_NO_THRESHOLD: return "cp_singular.threshold_0";
    CP_INVALID_THRESHOLD: return "cp_singular.threshold_set";
    CP_ENGINE_RESET_IDLE: return "cp_reset_in_state.rst_n_idle";
    CP_ENGINE_RESET_TRAFFIC: return "cp_reset_in_state.rst_n_frame";
    CP_ENGINE_RESET_DRAIN: return "cp_reset_in_state.rst_n_drain";
    CP_REGISTER_RESET_IDLE: return "cp_reset_in_state.presetn_idle";
    CP_REGISTER_RESET_TRAFFIC: return "cp_reset_in_state.presetn_frame";
    CP_REGISTER_RESET_DRAIN: return "cp_reset_in_state.presetn_drain";
    CP_INTERLOCK_I_ROWS: return "cp_interlock_wait.i_rows";
    CP_INTERLOCK_J_ROWS: return "cp_interlock_wait.j_rows";
    CP_INTERLOCK_COARSE_ROWS: return "cp_interlock_wait.coarse_rows";
    CP_INTERLOCK_ROW_BUFFER: return "cp_interlock_wait.row_buffer";
    CP_SHORT_SLOT_WAIT: return "cp_short_slot_wait";
    CP_COARSE_STORE_FULL: return "cp_coarse_store_full";
    CP_RING_WRAP: return "cp_ring_wrap";
    default: return "cp_unknown";
  endcase
endfunction

function automatic void cover_hit(cover_bin_e point, longint unsigned count = 1);
  cover_count[point] += count;
endfunction

// register state seen on the bus
logic [31:0] cover_frame_size = '0;
logic [31:0] cover_flow_cfg = '0;
logic [31:0] cover_status = '0;
longint unsigned cover_status_cycle = 0;
bit cover_status_seen = 1'b0;
bit cover_draining = 1'b0;
logic cover_rst_n_last = 1'b0;
logic cover_presetn_last = 1'b0;

function automatic bit cover_is_config(logic [11:0] address);
  return address >= 12'(DOF_FRAME_SIZE_OFFSET) && address < 12'h100;
endfunction

// a frame start in the configuration last written over APB
function automatic void cover_frame_start();
  int unsigned width;
  int unsigned levels;
  int unsigned iterations;
  bit partial;
  width = extract(cover_frame_size, DOF_FRAME_SIZE_WIDTH_MASK, DOF_FRAME_SIZE_WIDTH_SHIFT);
  levels = extract(cover_flow_cfg, DOF_FLOW_CFG_LEVELS_MASK, DOF_FLOW_CFG_LEVELS_SHIFT);
  iterations = extract(cover_flow_cfg, DOF_FLOW_CFG_ITERATIONS_MASK, DOF_FLOW_CFG_ITERATIONS_SHIFT);
  partial = 1'b0;
  for (int level = 0; level < int'(levels); level++) begin
    if (width % 16 != 0) partial = 1'b1;
    width = (width + 1) / 2;
  end
  if (partial && iterations == 1) cover_hit(CP_PARTIAL_GROUP_K1);
  if (partial && iterations > 1) cover_hit(CP_PARTIAL_GROUP_K2_3);
endfunction

// The state of an abort is taken from the last STATUS read, when that read completed within
// 256 cycles before it. Otherwise the abort is counted as unclassified.
function automatic void cover_abort();
  if (!cover_status_seen || cycle - cover_status_cycle > 256) begin
    cover_hit(CP_ABORT_UNCLASSIFIED);
  end else if ((cover_status & DOF_STATUS_DRAINING_MASK) != 0) begin
    cover_hit(CP_ABORT_DRAINING);
  end else if ((cover_status & DOF_STATUS_PENDING_MASK) != 0) begin
    cover_hit(CP_ABORT_PENDING);
  end else if ((cover_status & DOF_STATUS_FRONT_BUSY_MASK) != 0 &&
               (cover_status & DOF_STATUS_BACK_BUSY_MASK) != 0) begin
    cover_hit(CP_ABORT_FRONT_BACK);
  end else if ((cover_status & DOF_STATUS_FRONT_BUSY_MASK) != 0) begin
    cover_hit(CP_ABORT_FRONT);
  end else if ((cover_status & DOF_STATUS_BACK_BUSY_MASK) != 0) begin
    cover_hit(CP_ABORT_BACK);
  end else begin
    cover_hit(CP_ABORT_IDLE);
  end
endfunction

function automatic void cover_error(logic [1:0] id, logic [1:0] resp);
  int point;
  point = int'(CP_ERROR_PYRAMID_SLVERR) + 2 * int'(id) + (resp == 2'b11 ? 1 : 0);
  cover_hit(cover_bin_e'(point));
endfunction

function automatic void cover_reset(bit engine);
  int point;
  point = engine ? int'(CP_ENGINE_RESET_IDLE) : int'(CP_REGISTER_RESET_IDLE);
  if (cover_draining) point += 2;
  else if (writes_outstanding + band_outstanding + source_outstanding != 0 || u_stream.busy())
    point += 1;
  cover_hit(cover_bin_e'(point));
endfunction

// flow words of a frame with a usable reference, counted once they match the model
function automatic void cover_words(logic [31:0] words[$], int unsigned threshold);
  int x;
  int y;
  foreach (words[index]) begin
    x = int'($signed(words[index][12:0]));
    y = int'($signed(words[index][23:13]));
    if (x == 4064 || x == -4064) cover_hit(CP_CLAMP_X);
    if (y == 32 * int'(dof_pkg::V_RANGE) || y == -32 * int'(dof_pkg::V_RANGE))
      cover_hit(CP_CLAMP_Y);
    if (words[index][31:24] == 8'd0) begin
      cover_hit((threshold == 0) ? CP_INVALID_NO_THRESHOLD : CP_INVALID_THRESHOLD);
    end
  end
endfunction

// W1C of FRAME or ROW while the interrupt is high, with the interrupt still high three cycles
// later, means the event met the clear
bit [1:0] clear_watch = '0;
int unsigned clear_watch_cycles = 0;

always @(posedge clk) begin
  logic [31:0] data;
  if (clear_watch != 0) begin
    if (clear_watch[0] && irq_frame !== 1'b1) clear_watch[0] = 1'b0;
    if (clear_watch[1] && irq_row !== 1'b1) clear_watch[1] = 1'b0;
    clear_watch_cycles++;
    if (clear_watch_cycles == 3) begin
      if (clear_watch[0]) cover_hit(CP_CLEAR_FRAME);
      if (clear_watch[1]) cover_hit(CP_CLEAR_ROW);
      clear_watch = '0;
    end
  end

  if (psel && penable && pready === 1'b1 && presetn) begin
    data = pwdata & strobe_bits(pstrb);
    if (pwrite) begin
      if (paddr == 12'(DOF_FRAME_SIZE_OFFSET)) cover_frame_size = data;
      if (paddr == 12'(DOF_FLOW_CFG_OFFSET)) cover_flow_cfg = data;
      if (paddr == 12'(DOF_CMD_OFFSET) && (data & DOF_CMD_ABORT_MASK) != 0) cover_abort();
      if (paddr == 12'(DOF_CMD_OFFSET) && (data & DOF_CMD_START_MASK) != 0) cover_frame_start();
      if (paddr == 12'(DOF_INT_STATUS_OFFSET)) begin
        clear_watch = {data[1] && irq_row === 1'b1, data[0] && irq_frame === 1'b1};
        clear_watch_cycles = 0;
      end
      if (s_axis_tvalid && s_axis_tready === 1'b1 && s_axis_tuser) begin
        if (cover_is_config(paddr)) cover_hit(CP_COPY_CONFIG);
        if (paddr == 12'(DOF_CTRL_OFFSET)) cover_hit(CP_COPY_CTRL);
      end
    end else if (paddr == 12'(DOF_STATUS_OFFSET)) begin
      cover_status = prdata;
      cover_status_cycle = cycle;
      cover_status_seen = 1'b1;
      if ((prdata & DOF_STATUS_PENDING_MASK) != 0) cover_hit(CP_PENDING_FRAME);
      if ((prdata & DOF_STATUS_START_HELD_MASK) != 0) cover_hit(CP_START_HELD);
      // STATUS shows the drain a few cycles after the error response, so a
      // read in between must not end it
      cover_draining = (prdata & DOF_STATUS_DRAINING_MASK) != 0;
    end
  end

  if (rst_n && s_axis_tvalid && s_axis_tready === 1'b1 && s_axis_tuser) cover_frame_start();
  if (rst_n && presetn && s_axis_tvalid && s_axis_tready === 1'b0 && engine_sync[RESET_SYNC_STAGES-1]) begin
    cover_hit(CP_STREAM_STALL);
  end
  if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) begin
    cover_error(m_axi_bid, m_axi_bresp);
    if (!cover_draining) cover_abort();
    cover_draining = 1'b1;
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) begin
    cover_error(m_axi_rid, m_axi_rresp);
    if (!cover_draining) cover_abort();
    cover_draining = 1'b1;
  end
  if (irq_frame === 1'b1) cover_draining = 1'b0;

  // conditions inside sched, read through the hierarchy
`ifndef DOF_GATE_LEVEL
  if (rst_n) begin
    for (int lock = 0; lock < 4; lock++) begin
      if (u_dut.u_sched.cover_interlock[lock] === 1'b1) begin
        cover_hit(cover_bin_e'(int'(CP_INTERLOCK_I_ROWS) + lock));
      end
    end
    if (u_dut.u_sched.cover_short_slot === 1'b1) cover_hit(CP_SHORT_SLOT_WAIT);
    if (u_dut.u_sched.cover_coarse_full === 1'b1) cover_hit(CP_COARSE_STORE_FULL);
    if (u_dut.u_sched.cover_ring_wrap === 1'b1) cover_hit(CP_RING_WRAP);
  end
`endif

  if (cover_rst_n_last && !rst_n && presetn) cover_reset(1'b1);
  if (cover_presetn_last && !presetn && rst_n) cover_reset(1'b0);
  cover_rst_n_last   = rst_n;
  cover_presetn_last = presetn;
end

function automatic logic [31:0] strobe_bits(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

function automatic void report_cover();
  int hit;
  string missed;
  hit = 0;
  missed = "";
  for (int point = 0; point < int'(CP_BINS); point++) begin
    $display("cover %-40s %0d", cover_name(cover_bin_e'(point)), cover_count[point]);
    if (cover_count[point] != 0) hit++;
    else missed = {missed, " ", cover_name(cover_bin_e'(point))};
  end
  $display("cover summary: %0d of %0d bins hit; not hit:%s", hit, CP_BINS,
           (missed == "") ? " none" : missed);
endfunction
