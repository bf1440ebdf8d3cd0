module dof_csr
  import dof_pkg::*;
#(
    parameter type cfg_t = dof_cfg_t,
    parameter type cmd_t = dof_cmd_t,
    parameter type axi_error_t = dof_axi_error_t,
    parameter type stream_events_t = dof_stream_events_t
) (
    input  logic                                   clk,
    // both resets are also sampled by the assertions' disable clauses
    /* verilator lint_off SYNCASYNCNET */
    // synchronized engine reset and its port enable
    input  logic                                   rst_n,
    input  logic                                   engine_enable,
    // synchronized register-file reset and its port enable
    input  logic                                   presetn,
    /* verilator lint_on SYNCASYNCNET */
    // register-file reset pin and the synchronizer stage before the port enable
    input  logic                                   presetn_pin,
    input  logic                                   apb_enable_next,
    // APB
    input  logic           [           11:0]       paddr,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic           [           31:0]       pwdata,
    input  logic           [            3:0]       pstrb,
    // protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [            2:0]       pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   pready,
    output logic           [           31:0]       prdata,
    output logic                                   pslverr,
    // frame starts and configuration copies
    input  logic                                   start_request,
    output logic                                   start_accept,
    output logic                                   start_reject,
    input  logic                                   start_taken,
    input  logic                                   back_take,
    input  logic           [FRAME_CNT_W-1:0]       back_frame,
    output cfg_t                                   cfg_front,
    output cfg_t                                   cfg_back,
    output cmd_t                                   cmd,
    // engine status
    input  logic                                   front_busy,
    input  logic                                   back_busy,
    input  logic                                   pending,
    input  logic                                   ref_valid,
    input  logic                                   prior_valid,
    input  logic                                   draining,
    input  logic                                   dropping,
    input  logic           [FRAME_CNT_W-1:0]       next_frame,
    input  logic           [           23:0]       line_cycles,
    input  logic                                   front_end,
    input  logic           [           31:0]       bp_count,
    // events
    input  logic                                   flow_row_done,
    input  logic                                   frame_end_valid,
    input  dof_outcome_e                           frame_end_outcome,
    input  logic           [FRAME_CNT_W-1:0]       frame_end_number,
    input  logic                                   frame_end_prior,
    input  stream_events_t                         stream_events,
    input  logic                                   axi_error_valid,
    input  logic           [            1:0]       axi_error_count,
    input  axi_error_t                             axi_error,
    input  logic                                   back_end,
    input  logic                                   back_aborted,
    input  logic           [           31:0]       stats_count,
    input  logic           [FRAME_CNT_W-1:0]       stats_frame,
    input  logic           [      TILES-1:0][31:0] stats_tiles,
    // interrupts
    output logic                                   irq_frame,
    output logic                                   irq_row,
    output logic                                   irq_error
);

  localparam int unsigned WORD_W = 10;
  localparam logic [31:0] ID_VALUE = 32'h444F_0100;
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 4'(WARP_ROWS), 2'd0, 6'(V_RANGE), 4'(MAX_LEVELS), 12'(MAX_WIDTH)
  };

  // word offsets
  localparam logic [WORD_W-1:0] ID = 10'h000;
  localparam logic [WORD_W-1:0] BUILD = 10'h001;
  localparam logic [WORD_W-1:0] CTRL = 10'h002;
  localparam logic [WORD_W-1:0] CMD = 10'h003;
  localparam logic [WORD_W-1:0] STATUS = 10'h004;
  localparam logic [WORD_W-1:0] ROW_PROGRESS = 10'h005;
  localparam logic [WORD_W-1:0] LINE_CYCLES = 10'h006;
  localparam logic [WORD_W-1:0] BP_CYCLES = 10'h007;
  localparam logic [WORD_W-1:0] LAST_FRAME = 10'h008;
  localparam logic [WORD_W-1:0] VALID_COUNT = 10'h009;
  localparam logic [WORD_W-1:0] STATS_FRAME = 10'h00A;
  localparam logic [WORD_W-1:0] FRAMES_STARTED = 10'h00C;
  localparam logic [WORD_W-1:0] FRAMES_COMPLETE = 10'h00D;
  localparam logic [WORD_W-1:0] FRAMES_TRUNCATED = 10'h00E;
  localparam logic [WORD_W-1:0] FRAMES_ABORTED = 10'h00F;
  localparam logic [WORD_W-1:0] FRAMES_DROPPED = 10'h010;
  localparam logic [WORD_W-1:0] FRAMES_NO_REF = 10'h011;
  localparam logic [WORD_W-1:0] FRAMES_REJECTED = 10'h012;
  localparam logic [WORD_W-1:0] FRAMES_PRIOR = 10'h013;
  localparam logic [WORD_W-1:0] SHORT_LINES = 10'h014;
  localparam logic [WORD_W-1:0] LONG_LINES = 10'h015;
  localparam logic [WORD_W-1:0] EXTRA_ROWS = 10'h016;
  localparam logic [WORD_W-1:0] STRAY_PIXELS = 10'h017;
  localparam logic [WORD_W-1:0] AXI_ERR_INFO = 10'h018;
  localparam logic [WORD_W-1:0] AXI_ERR_ADDR_LO = 10'h019;
  localparam logic [WORD_W-1:0] AXI_ERR_ADDR_HI = 10'h01A;
  localparam logic [WORD_W-1:0] INT_STATUS = 10'h01C;
  localparam logic [WORD_W-1:0] INT_ENABLE = 10'h01D;
  localparam logic [WORD_W-1:0] FRAME_SIZE = 10'h020;
  localparam logic [WORD_W-1:0] FLOW_CFG = 10'h021;
  localparam logic [WORD_W-1:0] ROW_IRQ = 10'h022;
  localparam logic [WORD_W-1:0] PYR_BASE0_LO = 10'h024;
  localparam logic [WORD_W-1:0] PYR_BASE0_HI = 10'h025;
  localparam logic [WORD_W-1:0] PYR_BASE1_LO = 10'h026;
  localparam logic [WORD_W-1:0] PYR_BASE1_HI = 10'h027;
  localparam logic [WORD_W-1:0] FLOW_BASE_LO = 10'h028;
  localparam logic [WORD_W-1:0] FLOW_BASE_HI = 10'h029;
  localparam logic [WORD_W-1:0] FLOW_PITCH = 10'h02A;
  localparam logic [WORD_W-1:0] SRC_BASE_LO = 10'h02C;
  localparam logic [WORD_W-1:0] SRC_BASE_HI = 10'h02D;
  localparam logic [WORD_W-1:0] SRC_PITCH = 10'h02E;
  localparam logic [WORD_W-1:0] PYR_OFFSET = 10'h030;
  localparam logic [WORD_W-1:0] PYR_PITCH = 10'h038;
  localparam logic [WORD_W-1:0] TILE_MEAN = 10'h040;
  localparam logic [WORD_W-1:0] PRIOR_OFFSET = 10'h080;
  localparam logic [WORD_W-1:0] PRIOR_PITCH = 10'h081;

  // writable bits
  localparam logic [31:0] CTRL_MASK = 32'h0000_0007;
  localparam logic [31:0] INT_MASK = 32'h0000_7F03;
  localparam logic [31:0] FRAME_SIZE_MASK = 32'h0FFF_0FFF;
  localparam logic [31:0] FLOW_CFG_MASK = 32'h00FF_7337;
  localparam logic [31:0] ROW_IRQ_MASK = 32'h0000_0FFF;
  localparam logic [31:0] BASE_LO_MASK = 32'hFFFF_FFC0;
  localparam logic [31:0] BASE_HI_MASK = 32'h0000_00FF;
  localparam logic [31:0] PITCH_MASK = 32'h0000_FFC0;

  // interrupt bits
  localparam int unsigned INT_FRAME = 0;
  localparam int unsigned INT_ROW = 1;
  localparam int unsigned INT_LINE = 8;
  localparam int unsigned INT_TRUNCATED = 9;
  localparam int unsigned INT_EXTRA_ROWS = 10;
  localparam int unsigned INT_STRAY = 11;
  localparam int unsigned INT_DROPPED = 12;
  localparam int unsigned INT_INVALID_CONFIG = 13;
  localparam int unsigned INT_AXI_ERROR = 14;
  localparam logic [31:0] INT_ERROR_MASK = 32'h0000_7F00;

  typedef logic [31:0] word_t;

  // APB access
  logic                    access;
  logic                    write;
  logic                    command_write;
  logic  [     WORD_W-1:0] word;
  logic                    mapped;
  word_t                   read_data;
  word_t                   byte_mask;
  logic                    ports_open;
  logic                    apb_enable;
  logic                    abort_access;
  logic                    link_rst_n;
  logic                    stats_valid;

  // register file
  word_t                   ctrl;
  word_t                   int_status;
  word_t                   int_enable;
  word_t                   frame_size;
  word_t                   flow_cfg;
  word_t                   row_irq;
  word_t [            1:0] pyr_base_lo;
  word_t [            1:0] pyr_base_hi;
  word_t                   flow_base_lo;
  word_t                   flow_base_hi;
  word_t                   flow_pitch;
  word_t                   src_base_lo;
  word_t                   src_base_hi;
  word_t                   src_pitch;
  word_t [ MAX_LEVELS-1:0] pyr_offset;
  word_t [ MAX_LEVELS-1:0] pyr_pitch;
  word_t                   prior_offset;
  word_t                   prior_pitch;
  word_t                   int_events;
  logic                    irq_frame_flop;
  logic                    irq_row_flop;
  logic                    irq_error_flop;
  word_t                   int_clear;

  // frame records
  logic  [            2:0] last_outcome;
  logic  [FRAME_CNT_W-1:0] last_number;
  logic                    last_prior;
  logic  [           15:0] frames_started;
  logic  [           15:0] frames_complete;
  logic  [           15:0] frames_truncated;
  logic  [           15:0] frames_aborted;
  logic  [           15:0] frames_dropped;
  logic  [           15:0] frames_no_ref;
  logic  [           15:0] frames_rejected;
  logic  [           15:0] frames_prior;
  logic  [           15:0] short_lines;
  logic  [           15:0] long_lines;
  logic  [           15:0] extra_rows;
  logic  [           31:0] stray_pixels;
  logic                    error_held;
  logic  [   AXI_ID_W-1:0] error_client;
  logic  [            1:0] error_resp;
  logic  [ AXI_ADDR_W-1:0] error_addr;
  logic  [           15:0] error_total;
  logic                    stats_held;
  logic  [FRAME_CNT_W-1:0] stats_number;
  logic  [           31:0] valid_count;
  word_t [      TILES-1:0] tile_mean;

  // engine side
  cfg_t                    candidate;
  cfg_t                    candidate_taken;
  logic                    candidate_taken_ok;
  logic                    start_decided;
  cfg_t                    front_copy;
  cfg_t                    registers;
  logic                    candidate_ok;
  logic                    start_held;
  logic  [   HEIGHT_W-1:0] rows_done;
  logic  [FRAME_CNT_W-1:0] rows_frame;
  logic  [   HEIGHT_W-1:0] rows_to_irq;
  logic                    row_event;
  logic                    start_write;
  logic                    abort_write;
  logic                    abort_command;
  logic                    frame_event;
  logic                    outcome_valid;
  cfg_t  [            1:0] frame_copy;
  logic  [FRAME_CNT_W-1:0] frame_copy_number  [2];
  cfg_t                    taken_copy;
  logic  [           31:0] bp_cycles;

  // aborted frames whose records wait for the end of the drain
  localparam int unsigned ABORT_QUEUE = 3;
  localparam int unsigned ABORT_COUNT_W = $clog2(ABORT_QUEUE + 1);

  logic         [  FRAME_CNT_W-1:0] abort_number   [ABORT_QUEUE];
  logic         [  ABORT_QUEUE-1:0] abort_prior;
  logic         [ABORT_COUNT_W-1:0] abort_count;
  logic                             abort_defer;
  logic                             abort_replay;
  logic                             record_valid;
  dof_outcome_e                     record_outcome;
  logic         [  FRAME_CNT_W-1:0] record_number;
  logic                             record_prior;

  // engine events as the register file takes them
  typedef struct packed {
    logic                   record;
    dof_outcome_e           outcome;
    logic [FRAME_CNT_W-1:0] number;
    logic                   prior;
    logic                   row;
    stream_events_t         stream;
    logic                   accepted;
    logic                   rejected;
    logic                   error;
    logic [1:0]             error_count;
    axi_error_t             error_info;
    logic                   stats;
    logic [31:0]            stats_count;
    logic [FRAME_CNT_W-1:0] stats_frame;
  } event_t;

  event_t event_live;
  event_t event_stage;
  word_t [TILES-1:0] tile_stage;

  // Flops of one domain that capture a command of the other are cleared by
  // either reset, because the other reset changes their inputs between edges.
  assign link_rst_n = rst_n && presetn;

  // The APB port enable is a copy of the last flop of the register-file
  // reset synchronizer, cleared by the same pin, so it equals that flop in
  // every cycle. The ABORT write reaches the stream port in its access cycle,
  // and the copy keeps the enable of a neighbour's flop off that path.
  always_ff @(posedge clk or negedge presetn_pin) begin
    if (!presetn_pin) begin
      apb_enable <= 1'b0;
    end else begin
      apb_enable <= apb_enable_next;
    end
  end

  assign ports_open = engine_enable && apb_enable;

  // Register writes do not wait for the engine reset, which can fall at any
  // point of a cycle. They repeat while pready is low, which a plain register
  // write tolerates. Commands and clears act in the completing cycle only.
  assign access = psel && penable;
  assign write = access && pwrite;
  assign word = paddr[11:2];
  assign pready = access && ports_open;
  assign pslverr = pready && !mapped;
  assign command_write = pready && pwrite;

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

  function automatic word_t merge(word_t current, word_t mask);
    return ((current & ~byte_mask) | (pwdata & byte_mask)) & mask;
  endfunction

  // configuration and control registers
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      ctrl         <= '0;
      int_enable   <= '0;
      frame_size   <= '0;
      flow_cfg     <= '0;
      row_irq      <= '0;
      pyr_base_lo  <= '0;
      pyr_base_hi  <= '0;
      flow_base_lo <= '0;
      flow_base_hi <= '0;
      flow_pitch   <= '0;
      src_base_lo  <= '0;
      src_base_hi  <= '0;
      src_pitch    <= '0;
      pyr_offset   <= '0;
      pyr_pitch    <= '0;
      prior_offset <= '0;
      prior_pitch  <= '0;
    end else if (write) begin
      case (word)
        CTRL: ctrl <= merge(ctrl, CTRL_MASK);
        INT_ENABLE: int_enable <= merge(int_enable, INT_MASK);
        FRAME_SIZE: frame_size <= merge(frame_size, FRAME_SIZE_MASK);
        FLOW_CFG: flow_cfg <= merge(flow_cfg, FLOW_CFG_MASK);
        ROW_IRQ: row_irq <= merge(row_irq, ROW_IRQ_MASK);
        PYR_BASE0_LO: pyr_base_lo[0] <= merge(pyr_base_lo[0], BASE_LO_MASK);
        PYR_BASE0_HI: pyr_base_hi[0] <= merge(pyr_base_hi[0], BASE_HI_MASK);
        PYR_BASE1_LO: pyr_base_lo[1] <= merge(pyr_base_lo[1], BASE_LO_MASK);
        PYR_BASE1_HI: pyr_base_hi[1] <= merge(pyr_base_hi[1], BASE_HI_MASK);
        FLOW_BASE_LO: flow_base_lo <= merge(flow_base_lo, BASE_LO_MASK);
        FLOW_BASE_HI: flow_base_hi <= merge(flow_base_hi, BASE_HI_MASK);
        FLOW_PITCH: flow_pitch <= merge(flow_pitch, PITCH_MASK);
        SRC_BASE_LO: src_base_lo <= merge(src_base_lo, BASE_LO_MASK);
        SRC_BASE_HI: src_base_hi <= merge(src_base_hi, BASE_HI_MASK);
        SRC_PITCH: src_pitch <= merge(src_pitch, PITCH_MASK);
        PRIOR_OFFSET: prior_offset <= merge(prior_offset, BASE_LO_MASK);
        PRIOR_PITCH: prior_pitch <= merge(prior_pitch, PITCH_MASK);
        default: begin
          for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
            if (word == PYR_OFFSET + WORD_W'(level)) begin
              pyr_offset[level] <= merge(pyr_offset[level], BASE_LO_MASK);
            end
            if (word == PYR_PITCH + WORD_W'(level)) begin
              pyr_pitch[level] <= merge(pyr_pitch[level], PITCH_MASK);
            end
          end
        end
      endcase
    end
  end

  // registers as a configuration
  always_comb begin
    registers = '0;
    registers.width = frame_size[WIDTH_W-1:0];
    registers.height = frame_size[16+:HEIGHT_W];
    registers.levels = flow_cfg[LEVELS_W-1:0];
    registers.window_sel = flow_cfg[5:4];
    registers.iterations = flow_cfg[8+:ITER_W];
    registers.input_12bit = flow_cfg[12];
    registers.median_en = flow_cfg[13];
    registers.prior_enable = flow_cfg[14];
    registers.conf_threshold = flow_cfg[16+:CONF_W];
    for (int unsigned buffer = 0; buffer < 2; buffer++) begin
      registers.pyr_base[buffer] = {pyr_base_hi[buffer][7:0], pyr_base_lo[buffer]};
    end
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      registers.pyr_level_offset[level] = pyr_offset[level];
      registers.pyr_pitch[level] = pyr_pitch[level][PITCH_W-1:0];
    end
    registers.prior_offset = prior_offset;
    registers.prior_pitch = prior_pitch[PITCH_W-1:0];
    registers.flow_base = {flow_base_hi[7:0], flow_base_lo};
    registers.flow_pitch = flow_pitch[PITCH_W-1:0];
    registers.src_base = {src_base_hi[7:0], src_base_lo};
    registers.src_pitch = src_pitch[PITCH_W-1:0];
    registers.row_irq_interval = row_irq[HEIGHT_W-1:0];
  end

  // frame-start check
  assign candidate = ctrl[2] ? front_copy : registers;

  // only geometry and pyramid layout, the prior map's included, are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_layout(cfg_t left, cfg_t right);
    logic same;
    same = left.width == right.width && left.height == right.height
        && left.levels == right.levels && left.pyr_base == right.pyr_base
        && left.prior_offset == right.prior_offset && left.prior_pitch == right.prior_pitch;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (32'(level) < 32'(left.levels)) begin
        same = same && left.pyr_level_offset[level] == right.pyr_level_offset[level]
            && left.pyr_pitch[level] == right.pyr_pitch[level];
      end
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [11:0] width_field;
    logic [2:0] levels_field;
    logic [17:0] pitch_floor;
    logic [WIDTH_W-1:0] coarse_width;
    width_field = ctrl[2] ? 12'(front_copy.width) : frame_size[11:0];
    levels_field = ctrl[2] ? 3'(front_copy.levels) : flow_cfg[2:0];
    candidate_ok = width_field >= 12'd16 && 32'(width_field) <= MAX_WIDTH
        && candidate.height >= HEIGHT_W'(8) && levels_field != '0
        && 32'(levels_field) <= MAX_LEVELS && candidate.iterations != '0
        && 18'(candidate.flow_pitch) >= 18'(candidate.width) << 2
        && (!ctrl[1] || 18'(candidate.src_pitch) >= 18'(candidate.width) << 1);
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      pitch_floor = 18'(level_size(32'(candidate.width), level)) << 1;
      if (32'(level) < 32'(levels_field) && 18'(candidate.pyr_pitch[level]) < pitch_floor) begin
        candidate_ok = 1'b0;
      end
    end

    // prior map width and pitch at the coarsest level
    coarse_width = '0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (32'(levels_field) == level + 1) begin
        coarse_width = WIDTH_W'(level_size(32'(candidate.width), level));
      end
    end
    if (candidate.prior_enable && (32'(coarse_width) > PRIOR_MAX_WIDTH
        || 18'(candidate.prior_pitch) < 18'(coarse_width) << 2)) begin
      candidate_ok = 1'b0;
    end

    if ((front_busy || pending) && !same_layout(candidate, front_copy)) candidate_ok = 1'b0;
    if (back_busy && !same_layout(candidate, cfg_back)) candidate_ok = 1'b0;
  end

  // The candidate and its check are registered in every cycle, and a start
  // request, which dof_ingest sends one cycle after the start, is answered one
  // cycle later again from these registers. The frame thus takes the registers
  // as they stood in the cycle of its start, and no path runs from the request
  // or the busy flags to the answer. The reset values fail the check, so a
  // start in a register-file reset is rejected. A start in the cycle before
  // presetn falls is accepted, one cycle into that reset, with the registers
  // it found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_taken    <= '0;
      candidate_taken_ok <= 1'b0;
      start_accept       <= 1'b0;
      start_reject       <= 1'b0;
    end else begin
      candidate_taken    <= candidate;
      candidate_taken_ok <= candidate_ok;
      start_accept       <= start_decided;
      start_reject       <= start_request && !candidate_taken_ok;
    end
  end

  assign start_decided = start_request && candidate_taken_ok;

  // The scheduler moves its flags and the frame number at the answer, but
  // updates the prior flag and reports a drop one cycle later. The answer
  // is therefore counted one cycle late, and the status copy holds the flags
  // that the answer moves for that cycle, so that a read shows every effect
  // of a start or none.
  logic accept_late;
  logic reject_late;
  logic answer_late;
  logic status_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_late <= 1'b0;
      reject_late <= 1'b0;
    end else begin
      accept_late <= start_accept;
      reject_late <= start_reject;
    end
  end

  assign answer_late = accept_late || reject_late;

  // Configuration copies. Each accepted frame also keeps its own copy, by
  // the parity of its number, because a newer start can replace the front
  // copy before the back end takes the frame.
  assign taken_copy  = frame_copy[back_frame[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_copy        <= '0;
      cfg_back          <= '0;
      frame_copy        <= '0;
      frame_copy_number <= '{default: '0};
    end else begin
      if (back_take) begin
        cfg_back <= taken_copy;
      end
      if (start_decided) begin
        front_copy                       <= candidate_taken;
        frame_copy[next_frame[0]]        <= candidate_taken;
        frame_copy_number[next_frame[0]] <= next_frame;
      end
    end
  end

  // the copy is written at the edge before the accept, where the front end
  // takes its geometry
  assign cfg_front   = front_copy;

  // commands
  assign start_write = command_write && word == CMD && pstrb[0] && pwdata[0];
  assign abort_write = command_write && word == CMD && pstrb[0] && pwdata[1];

  // start_taken comes one cycle after the take, so a START written in the
  // cycle of the take is kept as the next held start
  logic start_rewritten;

  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      start_held      <= 1'b0;
      start_rewritten <= 1'b0;
    end else begin
      start_rewritten <= start_write && ctrl[0] && ctrl[1];
      if (start_write && ctrl[0] && ctrl[1]) begin
        start_held <= 1'b1;
      end else if (abort_write || start_taken && !start_rewritten
          || (!front_busy && !(ctrl[0] && ctrl[1]))) begin
        start_held <= 1'b0;
      end
    end
  end

  // A taken START reads as held until its answer is counted, three cycles
  // after start_taken.
  logic [1:0] take_trail;
  logic       take_shown;

  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      take_trail <= '0;
      take_shown <= 1'b0;
    end else begin
      take_trail <= {take_trail[0], start_taken};
      take_shown <= start_taken || take_trail != '0;
    end
  end

  assign cmd.enable = ctrl[0];
  assign cmd.source_memory = ctrl[1];
  assign cmd.start = start_held;

  // The abort leaves through a register. The stream port also sees the write
  // in its own cycle, so that a start beat accepted then is dropped as stray
  // input.
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      abort_command <= 1'b0;
    end else begin
      abort_command <= abort_write;
    end
  end

  assign cmd.abort_frame = abort_command;
  // The engine enable is left out of the stream port's copy, because it falls
  // with the engine reset, which holds dof_ingest cleared meanwhile.
  assign abort_access = access && pwrite && word == CMD && pstrb[0] && pwdata[1];
  assign cmd.abort_write = abort_access && apb_enable;

  // Row progress of the back end's frame. The count takes each row one cycle
  // late, so that it is read in the cycle in which its ROW interrupt is
  // recorded. The back end's take clears it at once, as BACK_BUSY shows it.
  logic row_done_late;
  logic take_aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_frame    <= '0;
      rows_to_irq   <= '0;
      row_done_late <= 1'b0;
    end else begin
      row_done_late <= flow_row_done && !back_take;
      if (back_take) begin
        if (!take_aborted) rows_frame <= back_frame;
        rows_to_irq <= taken_copy.row_irq_interval;
      end else if (flow_row_done) begin
        if (rows_to_irq == HEIGHT_W'(1)) begin
          rows_to_irq <= cfg_back.row_irq_interval;
        end else if (rows_to_irq != '0) begin
          rows_to_irq <= rows_to_irq - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_done <= '0;
    end else if (back_take && !take_aborted) begin
      rows_done <= '0;
    end else if (row_done_late) begin
      rows_done <= rows_done + 1'b1;
    end
  end

  assign row_event = flow_row_done && rows_to_irq == HEIGHT_W'(1);

  // stream backpressure of the last frame whose front end ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_cycles <= '0;
    end else if (front_end) begin
      bp_cycles <= bp_count;
    end
  end

  // An aborted frame is recorded once the drain has ended. Frames that end
  // during the drain wait here in the order of their numbers and are then
  // recorded one per cycle. The queue is engine state and fills even while
  // the register file is in reset, because the record is only made when the
  // drain ends, so a presetn inside the drain keeps it. A replay while the
  // register file is in reset is lost like any other event there.
  assign abort_defer = frame_end_valid && frame_end_outcome == OUTCOME_ABORTED
      && (draining || abort_count != '0);
  assign abort_replay = abort_count != '0 && !draining && !frame_end_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_count  <= '0;
      abort_number <= '{default: '0};
      abort_prior  <= '0;
    end else begin
      logic [ABORT_COUNT_W-1:0] count;
      count = abort_count;
      if (abort_replay) begin
        for (int unsigned index = 0; index + 1 < ABORT_QUEUE; index++) begin
          abort_number[index] <= abort_number[index+1];
          abort_prior[index]  <= abort_prior[index+1];
        end
        count = count - 1'b1;
      end
      if (abort_defer) begin
        abort_number[count] <= frame_end_number;
        abort_prior[count]  <= frame_end_prior;
        count = count + 1'b1;
      end
      abort_count <= count;
    end
  end

  assign record_valid   = frame_end_valid && !abort_defer || abort_replay;
  assign record_outcome = abort_replay ? OUTCOME_ABORTED : frame_end_outcome;
  assign record_number  = abort_replay ? abort_number[0] : frame_end_number;
  assign record_prior   = abort_replay ? abort_prior[0] : frame_end_prior;

  // statistics close with a frame end that is not aborted
  assign stats_valid    = back_end && !back_aborted;

  // Engine events enter the register file through one stage of its own
  // domain. An engine reset changes them between edges, so only this stage
  // samples them, and an event at the edge of the reset is taken whole or not
  // at all by every record behind it.
  always_comb begin
    event_live = '0;
    if (rst_n) begin
      event_live.record = record_valid;
      event_live.outcome = record_outcome;
      event_live.number = record_number;
      event_live.prior = record_prior;
      event_live.row = row_event;
      event_live.stream = stream_events;
      event_live.accepted = accept_late;
      event_live.rejected = reject_late;
      event_live.error = axi_error_valid;
      event_live.error_count = axi_error_count;
      event_live.error_info = axi_error;
      event_live.stats = stats_valid;
      event_live.stats_count = stats_count;
      event_live.stats_frame = stats_frame;
    end
  end

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      event_stage <= '0;
    end else begin
      event_stage <= event_live;
    end
  end

  // The tiles load in every cycle like the rest of the stage, so that an
  // engine reset at the edge leaves each bit new or zero, never old. They hold
  // zero between events, so the flops still toggle only around an event.
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      tile_stage <= '0;
    end else begin
      tile_stage <= event_live.stats ? stats_tiles : '0;
    end
  end

  // interrupt status; an event in the cycle of its clear wins
  assign outcome_valid = event_stage.record;
  assign frame_event = outcome_valid && event_stage.outcome != OUTCOME_DROPPED
      && event_stage.outcome != OUTCOME_NONE;

  always_comb begin
    int_events = '0;
    int_events[INT_FRAME] = frame_event;
    int_events[INT_ROW] = event_stage.row;
    int_events[INT_LINE] = event_stage.stream.short_line || event_stage.stream.long_line;
    int_events[INT_TRUNCATED] = event_stage.stream.truncated;
    int_events[INT_EXTRA_ROWS] = event_stage.stream.extra_rows;
    int_events[INT_STRAY] = event_stage.stream.early_pixels;
    int_events[INT_DROPPED] = outcome_valid && event_stage.outcome == OUTCOME_DROPPED;
    int_events[INT_INVALID_CONFIG] = event_stage.rejected;
    int_events[INT_AXI_ERROR] = event_stage.error;
  end

  assign int_clear = (command_write && word == INT_STATUS) ? (pwdata & byte_mask & INT_MASK) : '0;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      int_status     <= '0;
      irq_frame_flop <= 1'b0;
      irq_row_flop   <= 1'b0;
      irq_error_flop <= 1'b0;
    end else begin
      int_status     <= (int_status & ~int_clear) | int_events;
      irq_frame_flop <= int_status[INT_FRAME] && int_enable[INT_FRAME];
      irq_row_flop   <= int_status[INT_ROW] && int_enable[INT_ROW];
      irq_error_flop <= (int_status & int_enable & INT_ERROR_MASK) != '0;
    end
  end

  // the flops fall with presetn
  assign irq_frame = irq_frame_flop;
  assign irq_row   = irq_row_flop;
  assign irq_error = irq_error_flop;

  // frame records and counters
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      last_outcome     <= '0;
      last_number      <= '0;
      last_prior       <= 1'b0;
      frames_started   <= '0;
      frames_complete  <= '0;
      frames_truncated <= '0;
      frames_aborted   <= '0;
      frames_dropped   <= '0;
      frames_no_ref    <= '0;
      frames_rejected  <= '0;
      frames_prior     <= '0;
      short_lines      <= '0;
      long_lines       <= '0;
      extra_rows       <= '0;
      stray_pixels     <= '0;
    end else begin
      if (event_stage.accepted) frames_started <= frames_started + 1'b1;
      if (event_stage.rejected) frames_rejected <= frames_rejected + 1'b1;
      if (outcome_valid) begin
        last_outcome <= event_stage.outcome;
        last_number  <= event_stage.number;
        last_prior   <= event_stage.prior;
        if (event_stage.prior && (event_stage.outcome == OUTCOME_COMPLETE
            || event_stage.outcome == OUTCOME_TRUNCATED)) begin
          frames_prior <= frames_prior + 1'b1;
        end
        case (event_stage.outcome)
          OUTCOME_COMPLETE: frames_complete <= frames_complete + 1'b1;
          OUTCOME_TRUNCATED: frames_truncated <= frames_truncated + 1'b1;
          OUTCOME_ABORTED: frames_aborted <= frames_aborted + 1'b1;
          OUTCOME_DROPPED: frames_dropped <= frames_dropped + 1'b1;
          OUTCOME_NO_REFERENCE: frames_no_ref <= frames_no_ref + 1'b1;
          default: ;
        endcase
      end
      if (event_stage.stream.short_line) short_lines <= short_lines + 1'b1;
      if (event_stage.stream.long_line) long_lines <= long_lines + 1'b1;
      if (event_stage.stream.extra_rows) extra_rows <= extra_rows + 1'b1;
      if (event_stage.stream.early_pixels) stray_pixels <= stray_pixels + 1'b1;
    end
  end

  // first memory error; a clear in the cycle of a new error re-arms at once
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      error_held   <= 1'b0;
      error_client <= '0;
      error_resp   <= '0;
      error_addr   <= '0;
      error_total  <= '0;
    end else begin
      if (event_stage.error) begin
        error_total <= error_total + 16'(event_stage.error_count);
      end
      if (event_stage.error && (!error_held || int_clear_error())) begin
        error_held   <= 1'b1;
        error_client <= event_stage.error_info.client;
        error_resp   <= event_stage.error_info.resp;
        error_addr   <= event_stage.error_info.addr;
      end else if (int_clear_error()) begin
        error_held <= 1'b0;
      end
    end
  end

  function automatic logic int_clear_error();
    return command_write && word == AXI_ERR_INFO && pstrb[0] && pwdata[0];
  endfunction

  // statistics, replaced together
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      stats_held   <= 1'b0;
      stats_number <= '0;
      valid_count  <= '0;
      tile_mean    <= '0;
    end else if (event_stage.stats) begin
      stats_held   <= 1'b1;
      stats_number <= event_stage.stats_frame;
      valid_count  <= event_stage.stats_count;
      tile_mean    <= tile_stage;
    end
  end

  // Engine state as the status registers show it, one cycle late, so that no
  // path runs from another unit to prdata. DRAINING stays set until the frames
  // that ended aborted during the drain are recorded. A frame that the back end
  // still holds when the drain ends is recorded after DRAINING falls, while BUSY
  // still reads 1. BP_CYCLES goes through the copy as well, so that it changes
  // with FRONT_BUSY.
  typedef struct packed {
    logic                   front_busy;
    logic                   truncating;
    logic                   back_busy;
    logic                   pending;
    logic                   draining;
    logic                   ref_valid;
    logic                   dropping;
    logic                   prior_valid;
    logic                   enable_before;
    logic                   leaving;
    logic                   taking;
    logic [FRAME_CNT_W-1:0] head_frame;
    logic [FRAME_CNT_W-1:0] next_frame;
    logic [23:0]            line_cycles;
    logic [31:0]            bp_cycles;
  } engine_status_t;

  engine_status_t status;

  // The scheduler clears the reference and prior flags a cycle or more after
  // an ABORT write, a drain or the cut of a frame, because it sees the abort
  // only through the drain and the cut only at the end of the padding. Both
  // flags read 0 from the cycle in which the registers show the cause.
  logic abort_seen;
  logic truncating;
  logic flags_clearing;

  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      abort_seen <= 1'b0;
    end else begin
      abort_seen <= abort_command;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      truncating <= 1'b0;
    end else if (front_end) begin
      truncating <= 1'b0;
    end else if (stream_events.truncated) begin
      truncating <= 1'b1;
    end
  end

  assign flags_clearing = abort_command || abort_seen || status.draining || status.truncating;

  // The AXI master halts at the edge after an error response and reports the
  // error one cycle later, so a drain that no ABORT started is hidden for up
  // to two cycles, until the error arrives. The scheduler clears its flags
  // then, so the copy holds them, and both show with the error's records. A
  // drain that ends within those cycles still shows DRAINING once, with the
  // error.
  logic draining_seen;
  logic drain_rise;
  logic drain_waiting;
  logic drain_cover;
  logic drain_covered;
  logic drain_hidden;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_seen <= 1'b0;
      drain_waiting <= 1'b0;
      drain_covered <= 1'b0;
    end else begin
      draining_seen <= draining;
      drain_waiting <= drain_rise && !axi_error_valid;
      drain_covered <= drain_cover;
    end
  end

  assign drain_rise   = draining && !draining_seen && !abort_command && !abort_seen;
  assign drain_cover  = drain_rise || drain_waiting;
  assign drain_hidden = draining && drain_cover;
  assign status_hold  = answer_late || drain_waiting;

  // The scheduler clears both flags one cycle after ENABLE falls. ENABLE of
  // the cycle before goes into the copy with the flags, and while ENABLE is 0
  // a copied flag from before that clear is not shown.
  logic enable_before;
  logic flags_stale;

  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      enable_before <= 1'b0;
    end else begin
      enable_before <= ctrl[0];
    end
  end

  assign flags_stale = !ctrl[0] && status.enable_before;

  // The scheduler's own rule for leaving BACK_IDLE: a drain moves the head
  // frame to BACK_ABORT, otherwise it is taken unless a start request or its
  // accept holds it. A drain that is still hidden does not yet show the frame
  // leaving, so it stays pending until the drain shows.
  logic back_taking;
  logic back_leaving;

  assign back_taking  = pending && !back_busy && !draining && !start_request && !start_accept;
  assign back_leaving = back_taking || pending && !back_busy && draining && !drain_hidden;

  // The scheduler can still take the pending frame in the cycle after an ABORT
  // write, because the AXI master halts one cycle after the command. That frame
  // was pending when the abort took effect and ends aborted, so its take is
  // shown neither in STATUS nor in ROW_PROGRESS.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_aborted <= 1'b0;
    end else begin
      take_aborted <= back_taking && abort_command;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status.truncating <= truncating;
      status.back_busy <= back_busy;
      status.taking <= back_taking && !abort_command;
      status.head_frame <= back_frame;
      status.draining <= draining && !drain_hidden || abort_count != '0
          || drain_covered && !drain_cover;
      status.line_cycles <= line_cycles;
      status.bp_cycles <= bp_cycles;
      status.dropping <= dropping;
      if (!status_hold) begin
        status.front_busy    <= front_busy;
        status.pending       <= pending;
        status.ref_valid     <= ref_valid;
        status.prior_valid   <= prior_valid;
        status.enable_before <= enable_before;
        status.leaving       <= back_leaving;
        status.next_frame    <= next_frame;
      end
    end
  end

  // STATUS as read. The scheduler spends an idle cycle between the end of a
  // frame and the take of the pending one, so that cycle is shown as the
  // take. A start request or its accept holds the take, and the accept then
  // drops the frame, so in those cycles the frame is shown still pending
  // behind a busy back end. A drain in the idle cycle sends the frame to the
  // back end's abort instead, so it shows as held but not taken. The leave is
  // copied with the start fields and the take is not, so that a held copy
  // shows a take of either cycle. The drain of an ABORT is shown from the
  // first read after the write, with the cleared flags. The scheduler removes
  // the pending frame only once the halt reaches it, and an answer can hold
  // the copy a cycle longer, so PENDING is masked from the first read that
  // shows a drain until the copy has lost the frame.
  logic pending_shown;
  logic pending_masked;
  logic back_busy_shown;
  logic draining_shown;
  logic ref_valid_shown;
  logic prior_valid_shown;

  // the scheduler queues a frame at its first pixel, so a queued frame reads
  // as pending only once its front end has ended
  assign pending_shown = status.pending && !status.front_busy && !status.leaving && !status.taking
      && !draining_shown && !pending_masked;
  assign back_busy_shown = status.back_busy || status.pending && !status.front_busy;
  assign draining_shown = status.draining || abort_command || abort_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_masked <= 1'b0;
    end else if (draining_shown) begin
      pending_masked <= 1'b1;
    end else if (!status.pending) begin
      pending_masked <= 1'b0;
    end
  end

  // ROW_PROGRESS shows the take in the same read, from the head of the queue
  logic  take_shown_early;
  word_t row_progress;

  assign take_shown_early = status.taking && status.pending && !status.front_busy;
  assign row_progress = take_shown_early ? {16'(status.head_frame), 16'd0}
      : {16'(rows_frame), 4'd0, 12'(rows_done)};
  assign ref_valid_shown = status.ref_valid && !flags_clearing && !flags_stale;
  assign prior_valid_shown = status.prior_valid && !flags_clearing && !flags_stale;

  // read data
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    case (word)
      ID: read_data = ID_VALUE;
      BUILD: read_data = BUILD_VALUE;
      CTRL: read_data = ctrl;
      CMD: read_data = '0;
      STATUS: begin
        read_data[0] = status.front_busy || back_busy_shown || draining_shown;
        read_data[1] = status.front_busy;
        read_data[2] = back_busy_shown;
        read_data[3] = pending_shown;
        read_data[4] = start_held || take_shown;
        read_data[5] = ref_valid_shown;
        read_data[6] = draining_shown;
        read_data[7] = status.dropping;
        read_data[8] = prior_valid_shown;
        read_data[31:16] = 16'(status.next_frame);
      end
      ROW_PROGRESS: read_data = row_progress;
      LINE_CYCLES: read_data = {8'd0, status.line_cycles};
      BP_CYCLES: read_data = status.bp_cycles;
      LAST_FRAME: read_data = {16'(last_number), 11'd0, last_prior, 1'b0, last_outcome};
      VALID_COUNT: read_data = valid_count;
      STATS_FRAME: read_data = {15'd0, stats_held, 16'(stats_number)};
      FRAMES_STARTED: read_data = 32'(frames_started);
      FRAMES_COMPLETE: read_data = 32'(frames_complete);
      FRAMES_TRUNCATED: read_data = 32'(frames_truncated);
      FRAMES_ABORTED: read_data = 32'(frames_aborted);
      FRAMES_DROPPED: read_data = 32'(frames_dropped);
      FRAMES_NO_REF: read_data = 32'(frames_no_ref);
      FRAMES_REJECTED: read_data = 32'(frames_rejected);
      FRAMES_PRIOR: read_data = 32'(frames_prior);
      SHORT_LINES: read_data = 32'(short_lines);
      LONG_LINES: read_data = 32'(long_lines);
      EXTRA_ROWS: read_data = 32'(extra_rows);
      STRAY_PIXELS: read_data = stray_pixels;
      AXI_ERR_INFO:
      read_data = {error_total, 6'd0, error_resp, 2'd0, 2'(error_client), 3'd0, error_held};
      AXI_ERR_ADDR_LO: read_data = error_addr[31:0];
      AXI_ERR_ADDR_HI: read_data = 32'(error_addr[AXI_ADDR_W-1:32]);
      INT_STATUS: read_data = int_status;
      INT_ENABLE: read_data = int_enable;
      FRAME_SIZE: read_data = frame_size;
      FLOW_CFG: read_data = flow_cfg;
      ROW_IRQ: read_data = row_irq;
      PYR_BASE0_LO: read_data = pyr_base_lo[0];
      PYR_BASE0_HI: read_data = pyr_base_hi[0];
      PYR_BASE1_LO: read_data = pyr_base_lo[1];
      PYR_BASE1_HI: read_data = pyr_base_hi[1];
      FLOW_BASE_LO: read_data = flow_base_lo;
      FLOW_BASE_HI: read_data = flow_base_hi;
      FLOW_PITCH: read_data = flow_pitch;
      SRC_BASE_LO: read_data = src_base_lo;
      SRC_BASE_HI: read_data = src_base_hi;
      SRC_PITCH: read_data = src_pitch;
      PRIOR_OFFSET: read_data = prior_offset;
      PRIOR_PITCH: read_data = prior_pitch;
      default: begin
        mapped = 1'b0;
        for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
          if (word == PYR_OFFSET + WORD_W'(level)) begin
            mapped = 1'b1;
            read_data = pyr_offset[level];
          end
          if (word == PYR_PITCH + WORD_W'(level)) begin
            mapped = 1'b1;
            read_data = pyr_pitch[level];
          end
        end
        // the tile block is 64 words on a 64-word boundary
        if (word[WORD_W-1:6] == TILE_MEAN[WORD_W-1:6]) begin
          mapped = 1'b1;
          read_data = tile_mean[word[5:0]];
        end
      end
    endcase
  end

  assign prdata = (pready && !pwrite && mapped) ? read_data : '0;

`ifndef SYNTHESIS
  a_setup_before_access :
  assume property (@(posedge clk) disable iff (!presetn) psel && penable |-> $past(psel));

  a_access_held :
  assume property (@(posedge clk) disable iff (!presetn) psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_ready_in_access_only :
  assert property (@(posedge clk) pready |-> psel && penable && apb_enable && engine_enable);

  a_ready_outside_reset :
  assert property (@(posedge clk) pready |-> rst_n && presetn);

  a_abort_port_with_write :
  assert property (@(posedge clk) engine_enable |-> cmd.abort_write == abort_write);

  a_port_copy_with_reset :
  assert property (@(posedge clk) apb_enable == presetn);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_start_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_request |=> start_accept != start_reject);

  a_start_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept || start_reject |-> $past(
      start_request
  ));

  a_start_copy_taken :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> cfg_front == $past(
      candidate, 2
  ));

  initial begin
    a_tile_block : assert (TILES == 64);
  end

  a_irq_low_in_reset :
  assert property (@(posedge clk) !presetn || !apb_enable |-> !irq_frame && !irq_row && !irq_error);

  // crossings in either reset
  a_no_accept_in_register_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !presetn ##1 start_request |=> start_reject);

  a_no_control_in_register_reset :
  assert property (@(posedge clk) !presetn |-> !cmd.enable && !cmd.source_memory);

  a_commands_cleared_in_reset :
  assert property (@(posedge clk) !link_rst_n |-> !cmd.start && !cmd.abort_frame);

  a_no_clear_in_reset :
  assert property (@(posedge clk) !link_rst_n |-> !command_write && int_clear == '0);

  a_stage_empty_in_engine_reset :
  assert property (@(posedge clk) disable iff (!presetn) !rst_n |=> event_stage == '0);

  a_records_kept_in_engine_reset :
  assert property (@(posedge clk) disable iff (!presetn) !rst_n ##1 !rst_n |=> $stable(
      {int_status, last_outcome, last_number, frames_started, frames_complete, frames_truncated}
  ) && $stable(
      {frames_aborted, frames_dropped, frames_no_ref, frames_rejected, short_lines, long_lines}
  ) && $stable(
      {last_prior, frames_prior}
  ) && $stable(
      {extra_rows, stray_pixels, error_held, error_addr, error_total, stats_held, stats_number}
  ) && $stable(
      {valid_count, tile_mean}
  ));

  // the tiles recorded are those of the statistics event, whatever rst_n does after it
  a_tiles_of_event :
  assert property (@(posedge clk) disable iff (!presetn)
      rst_n && stats_valid ##1 event_stage.stats |=> tile_mean == $past(
      stats_tiles, 2
  ));

  // disable iff reads current values, so the release edge is excluded through the antecedent
  a_record_one_cycle_late :
  assert property (@(posedge clk) disable iff (!presetn || !rst_n)
      record_valid && rst_n |=> event_stage.record && event_stage.number == $past(
      record_number
  ));

  // the back end takes an accepted frame whose copy no newer start replaced
  a_back_takes_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_take |-> frame_copy_number[back_frame[0]] == back_frame);

  a_back_copy_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) back_take |=> cfg_back == $past(taken_copy));

  a_bp_cycles_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !front_end |=> $stable(bp_cycles));

  // aborted frames are recorded in order, after the drain and one per cycle
  a_abort_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_defer |-> 32'(abort_count) < ABORT_QUEUE);

  a_abort_recorded_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_outcome == OUTCOME_ABORTED |-> !draining);

  // FRAMES_PRIOR counts in the cycle of the outcome counter
  a_prior_counted :
  assert property (@(posedge clk) disable iff (!presetn)
      outcome_valid && event_stage.prior && (event_stage.outcome == OUTCOME_COMPLETE
      || event_stage.outcome == OUTCOME_TRUNCATED) |=> frames_prior == $past(
      frames_prior
  ) + 1'b1);

  a_prior_counted_with_outcome :
  assert property (@(posedge clk) disable iff (!presetn) frames_prior != $past(
      frames_prior
  ) |-> $past(
      outcome_valid && event_stage.prior
  ) && (frames_complete != $past(
      frames_complete
  ) || frames_truncated != $past(
      frames_truncated
  )));

  a_abort_queue_only_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_replay |-> !frame_end_valid && !abort_defer);

  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n || !presetn)
      rst_n && record_valid && record_outcome == OUTCOME_DROPPED |=> int_events[INT_DROPPED] && !frame_event);

  // a taken START reads as held until a read shows it counted
  a_take_shown_until_counted :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      start_taken |-> ##1 (start_held || take_shown) [*3]);

  a_take_counted_when_cleared :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      take_shown && take_trail == '0 && !start_held && $past(
      start_request, 3
  ) |=> frames_started != $past(
      frames_started
  ) || frames_rejected != $past(
      frames_rejected
  ));

  // the flags that an answer moves are held for its late cycle
  a_flags_held_at_answer :
  assert property (@(posedge clk) disable iff (!rst_n) status_hold |=> $stable(
      {status.front_busy, status.pending, status.next_frame}
  ) && $stable(
      {status.ref_valid, status.prior_valid}
  ));

  // DRAINING as read falls only once every aborted frame has been recorded
  a_drain_shown_until_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      status.draining
  ) |-> abort_count == '0 && !$past(
      abort_replay
  ));

  // STATUS shows each engine event whole
  a_pending_in_back :
  assert property (@(posedge clk) pending_shown |-> back_busy_shown);

  a_abort_shown_whole :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      abort_seen |-> draining_shown && !ref_valid_shown && !prior_valid_shown);

  a_abort_discards_held :
  assert property (@(posedge clk) disable iff (!link_rst_n) abort_seen && !$past(
      start_write, 2
  ) |-> !start_held);

  a_flags_hidden_after_enable :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      !ctrl[0] && status.enable_before |-> !ref_valid_shown && !prior_valid_shown);

  a_enable_copied_with_flags :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      !status_hold |=> status.enable_before == $past(
      enable_before
  ));

  a_drain_hidden_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) drain_hidden ##1 drain_hidden |=> !drain_hidden);

  // an error drain that the copy hid shows in the read that first shows the error
  a_hidden_drain_shown :
  assert property (@(posedge clk) disable iff (!rst_n) event_stage.error && $past(
      drain_cover
  ) |=> status.draining);

  a_drain_shown_without_gap :
  assert property (@(posedge clk) disable iff (!link_rst_n)
      draining_shown && draining |=> draining_shown);

  a_drain_ends_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      status.draining
  ) |-> abort_count == '0);

  a_copy_reset :
  assert property (@(posedge clk) !rst_n |-> status == '0);

  // ROW_PROGRESS shows only the back end's own takes, and never an older frame
  a_take_shown_taken :
  assert property (@(posedge clk) disable iff (!rst_n) take_shown_early |-> back_take);

  a_take_shown_kept :
  assert property (@(posedge clk) disable iff (!rst_n) take_shown_early |=> row_progress == $past(
      row_progress
  ));

  a_frame_shown_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) row_progress[31:16] != $past(
      row_progress[31:16]
  ) |-> back_take || $past(
      back_take
  ));

  // a frame that read as pending is shown taken in the read of its take
  a_pending_take_shown :
  assert property (@(posedge clk) disable iff (!rst_n) back_take && $past(
      pending_shown
  ) |-> take_shown_early);

  // a frame shown in the back end is not shown waiting again
  a_pending_rises_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pending_shown
  ) |-> $rose(
      status.pending
  ) || $fell(
      status.front_busy
  ));

  // a waiting frame leaves only through a take, the start that drops it or a drain,
  // each shown in the same read
  a_pending_falls_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !presetn) $fell(
      pending_shown
  ) |-> take_shown_early || draining_shown || frames_started != $past(
      frames_started
  ));

  // a drain ends every waiting frame, so no read shows both
  a_no_pending_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !presetn) draining_shown |-> !pending_shown);

  // the mask outlasts the shown drain only by a held copy
  a_pending_mask_ends :
  assert property (@(posedge clk) disable iff (!link_rst_n) $fell(
      draining_shown
  ) ##1 !draining_shown ##1 !draining_shown |-> !pending_masked);

  // a take after an ABORT write, before the halt, leaves ROW_PROGRESS on the frame before it
  a_aborted_take_follows :
  assert property (@(posedge clk) disable iff (!rst_n) take_aborted |-> back_take && !take_shown_early);

  a_aborted_take_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) take_aborted |=> $stable(row_progress));

  // ROW_PROGRESS counts a row in the cycle in which its ROW event is recorded
  a_row_with_event :
  assert property (@(posedge clk) disable iff (!link_rst_n) event_stage.row && !back_take && !$past(
      back_take
  ) |=> rows_done == $past(
      rows_done
  ) + 1'b1);
`endif

endmodule
