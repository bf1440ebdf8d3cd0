`ifndef DOF_MAX_WIDTH
`define DOF_MAX_WIDTH 1920
`endif
`ifndef DOF_MAX_LEVELS
`define DOF_MAX_LEVELS 4
`endif
`ifndef DOF_V_RANGE
`define DOF_V_RANGE 31
`endif
`ifndef DOF_WARP_ROWS
`define DOF_WARP_ROWS 4
`endif

package dof_pkg;

  // build parameters
  localparam int unsigned MAX_WIDTH = `DOF_MAX_WIDTH;
  localparam int unsigned MAX_LEVELS = `DOF_MAX_LEVELS;
  localparam int unsigned V_RANGE = `DOF_V_RANGE;
  localparam int unsigned WARP_ROWS = `DOF_WARP_ROWS;

  // frame geometry
  localparam int unsigned MAX_HEIGHT = 4095;
  localparam int unsigned WIDTH_W = $clog2(MAX_WIDTH + 1);
  localparam int unsigned HEIGHT_W = 12;
  localparam int unsigned X_W = $clog2(MAX_WIDTH);
  localparam int unsigned Y_W = HEIGHT_W;
  localparam int unsigned SX_W = X_W + 2;
  localparam int unsigned SY_W = Y_W + 1;
  localparam int unsigned LEVEL_W = (MAX_LEVELS > 1) ? $clog2(MAX_LEVELS) : 1;
  localparam int unsigned LEVELS_W = $clog2(MAX_LEVELS + 1);
  localparam int unsigned FRAME_CNT_W = 16;

  // window
  localparam int unsigned WIN_MAX = 11;
  localparam int unsigned HALF_MAX = (WIN_MAX - 1) / 2;
  localparam int unsigned WIN_LANES = WIN_MAX;
  localparam int unsigned READ_LANES = WIN_LANES + 1;
  localparam int unsigned WIN_READ_ROWS = WARP_ROWS + 1;
  localparam int unsigned SLOT_MAX = (WIN_MAX + WARP_ROWS - 1) / WARP_ROWS > 2 ?
      (WIN_MAX + WARP_ROWS - 1) / WARP_ROWS : 2;

  // pixels and gradients
  localparam int unsigned PIX_W = 12;
  localparam int unsigned GRAD_W = 13;
  localparam int unsigned WORD_PIX = 16;
  localparam int unsigned WORD_IDX_W = $clog2((MAX_WIDTH + WORD_PIX - 1) / WORD_PIX);
  localparam int unsigned IN_W = 16;

  // structure tensor, confidence, temporal term
  localparam int unsigned G_W = 32;
  localparam int unsigned DET_W = 64;
  localparam int unsigned CONF_W = 8;
  localparam int unsigned IT_W = 13;
  localparam int unsigned B_W = 32;

  // flow, internal at 1/64 px, output at 1/32 px
  localparam int unsigned FLOW_FRAC = 6;
  localparam int unsigned H_CLAMP_PX = 127;
  localparam int unsigned FLOW_X_W = $clog2(H_CLAMP_PX * (1 << FLOW_FRAC) + 1) + 1;
  localparam int unsigned FLOW_Y_W = $clog2(V_RANGE * (1 << FLOW_FRAC) + 1) + 1;
  localparam int unsigned OUT_X_W = 13;
  localparam int unsigned OUT_Y_W = 11;

  // groups and pixel contexts
  localparam int unsigned GROUP_PIX = 16;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_PIX);
  localparam int unsigned CTX_W = GROUP_IDX_W + 1;
  localparam int unsigned MAX_ITER = 3;
  localparam int unsigned ITER_W = 2;

  // ring row counters continue across frames and wrap
  localparam int unsigned RING_W = 16;

  // statistics
  localparam int unsigned TILE_GRID = 8;
  localparam int unsigned TILES = TILE_GRID * TILE_GRID;

  // memory interface
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned ROW_ALIGN = 64;
  localparam int unsigned BAND_BURST_BYTES = 64;
  localparam int unsigned WRITE_BURST_BYTES = 256;
  localparam int unsigned BAND_OUTSTANDING = 16;
  localparam int unsigned WRITE_OUTSTANDING = 16;
  localparam int unsigned SOURCE_OUTSTANDING = 8;
  localparam int unsigned ROW_BYTES_W = $clog2(MAX_WIDTH * 4 + 1);
  localparam int unsigned PITCH_W = 16;
  localparam int unsigned OFFSET_W = 32;

  // AXI IDs, one per client
  typedef enum logic [AXI_ID_W-1:0] {
    AXI_ID_PYRAMID = 2'd0,
    AXI_ID_FLOW    = 2'd1,
    AXI_ID_BAND    = 2'd2,
    AXI_ID_SOURCE  = 2'd3
  } dof_axi_id_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } dof_axi_resp_e;

  // ring depths per level, derived for the largest window
  function automatic int unsigned round_up8(int unsigned value);
    return (value + 7) / 8 * 8;
  endfunction

  // level-l lookahead in its own rows when every level is in use
  function automatic int unsigned lookahead_rows(int unsigned level);
    int unsigned rows;
    rows = HALF_MAX + 1;
    for (int unsigned index = MAX_LEVELS - 1; index > level; index--) begin
      rows = 2 * rows + 3;
    end
    return rows;
  endfunction

  // size of a level, rounded up
  function automatic int unsigned level_size(int unsigned size, int unsigned level);
    return (size + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned level_width(int unsigned level);
    int unsigned width;
    width = MAX_WIDTH;
    for (int unsigned index = 0; index < level; index++) begin
      width = (width + 1) / 2;
    end
    return width;
  endfunction

  function automatic int unsigned level_words(int unsigned level);
    return (level_width(level) + WORD_PIX - 1) / WORD_PIX;
  endfunction

  function automatic int unsigned i_rows(int unsigned level);
    return round_up8(lookahead_rows(level) + HALF_MAX + 3);
  endfunction

  function automatic int unsigned v_rows(int unsigned level);
    return level_size(V_RANGE, level);
  endfunction

  function automatic int unsigned j_rows(int unsigned level);
    return round_up8(2 * v_rows(level) + 2 * HALF_MAX + 4);
  endfunction

  localparam int unsigned GRAD_ROWS = 16;

  // store kinds for dof_line_store
  localparam int unsigned STORE_I = 0;
  localparam int unsigned STORE_J = 1;
  localparam int unsigned STORE_GRAD = 2;

  function automatic int unsigned store_rows(int unsigned kind, int unsigned level);
    return (kind == STORE_I) ? i_rows(level) : (kind == STORE_J) ? j_rows(level) : GRAD_ROWS;
  endfunction
  localparam int unsigned COARSE_ROWS = 4;
  localparam int unsigned POST_ROW_BUFFERS = 2;
  // level-0 rows chosen and not yet freed by post, two more than its buffers
  localparam int unsigned FLOW_GRANT_ROWS = POST_ROW_BUFFERS + 2;

  // prior map: one word per coarsest-level pixel, rows held by band's reader
  // in the scheduler and by the writer in post
  localparam int unsigned PRIOR_MAX_WIDTH = level_width(MAX_LEVELS - 1);
  localparam int unsigned PRIOR_COMP_W = 16;
  localparam int unsigned PRIOR_WORD_W = 2 * PRIOR_COMP_W;
  localparam int unsigned PRIOR_BEAT_WORDS = AXI_DATA_W / PRIOR_WORD_W;
  localparam int unsigned PRIOR_BEATS = (PRIOR_MAX_WIDTH + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS;
  localparam int unsigned PRIOR_STORE_ROWS = 4;
  localparam int unsigned PRIOR_ROW_BUFFERS = 2;

  // clamps at level 0, in 1/64 px; level l uses these shifted right by l
  localparam int unsigned CLAMP_X0 = H_CLAMP_PX << FLOW_FRAC;
  localparam int unsigned CLAMP_Y0 = V_RANGE << FLOW_FRAC;

  // shadowed configuration
  typedef struct packed {
    logic [WIDTH_W-1:0]                  width;
    logic [HEIGHT_W-1:0]                 height;
    logic [LEVELS_W-1:0]                 levels;
    logic [1:0]                          window_sel;
    logic [ITER_W-1:0]                   iterations;
    logic                                input_12bit;
    logic                                median_en;
    logic                                prior_enable;
    logic [CONF_W-1:0]                   conf_threshold;
    logic [1:0][AXI_ADDR_W-1:0]          pyr_base;
    logic [MAX_LEVELS-1:0][OFFSET_W-1:0] pyr_level_offset;
    logic [MAX_LEVELS-1:0][PITCH_W-1:0]  pyr_pitch;
    logic [OFFSET_W-1:0]                 prior_offset;
    logic [PITCH_W-1:0]                  prior_pitch;
    logic [AXI_ADDR_W-1:0]               flow_base;
    logic [PITCH_W-1:0]                  flow_pitch;
    logic [AXI_ADDR_W-1:0]               src_base;
    logic [PITCH_W-1:0]                  src_pitch;
    logic [HEIGHT_W-1:0]                 row_irq_interval;
  } dof_cfg_t;

  // live commands
  typedef struct packed {
    logic enable;
    logic source_memory;
    logic start;
    logic abort_frame;
    logic abort_write;
  } dof_cmd_t;

  // per-frame tag carried by front and back halves
  typedef struct packed {
    logic [FRAME_CNT_W-1:0] frame;
    logic                   buffer;
    logic                   reference_ok;
  } dof_frame_t;

  typedef enum logic [2:0] {
    OUTCOME_NONE         = 3'd0,
    OUTCOME_COMPLETE     = 3'd1,
    OUTCOME_TRUNCATED    = 3'd2,
    OUTCOME_ABORTED      = 3'd3,
    OUTCOME_DROPPED      = 3'd4,
    OUTCOME_NO_REFERENCE = 3'd5
  } dof_outcome_e;

  // normalized input pixels, ingest to pyr
  typedef struct packed {
    logic [PIX_W-1:0] pixel;
    logic             first;
    logic             line_end;
    logic             frame_end;
    logic             truncated;
  } dof_pixel_t;

  // ring pointers, one per level: rows with a counter below the pointer are
  // written (or resident) or released
  typedef logic [MAX_LEVELS-1:0][RING_W-1:0] dof_ring_ptr_t;

  // front-frame descriptor, taken at the first pixel of a frame
  typedef struct packed {
    dof_frame_t          frame;
    dof_ring_ptr_t       base;
    logic [HEIGHT_W-1:0] rows;
  } dof_front_t;

  // banked line stores
  localparam int unsigned STORE_BANKS = 16;
  localparam int unsigned STORE_ROW_BANKS = 8;
  localparam int unsigned STORE_READ_LATENCY = 3;

  // The I and Ix/Iy stores register the warp's window request at the input of
  // their unit, because hold repair on that port leaves too little of the
  // cycle for the clamp and bank decode behind it.
  localparam int unsigned TEMPLATE_READ_LATENCY = STORE_READ_LATENCY + 1;

  // window read: one ring slot per window row, already clamped to the frame
  function automatic int unsigned max_rows(int unsigned which);
    int unsigned rows;
    rows = 0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      int unsigned depth;
      depth = store_rows(which, level);
      if (depth > rows) rows = depth;
    end
    return rows;
  endfunction

  localparam int unsigned SLOT_W = $clog2(max_rows(0) > max_rows(1) ? max_rows(0) : max_rows(1));

  typedef struct packed {
    logic [LEVEL_W-1:0]                   level;
    logic [WIN_READ_ROWS-1:0][SLOT_W-1:0] slot;
    logic signed [SX_W-1:0]               x;
    logic [WIDTH_W-1:0]                   width;
  } dof_window_req_t;

  // word port of a store: one 16-pixel word of one row
  typedef struct packed {
    logic                  write;
    logic [LEVEL_W-1:0]    level;
    logic [SLOT_W-1:0]     slot;
    logic [WORD_IDX_W-1:0] word;
  } dof_word_req_t;

  // group of up to 16 consecutive pixels of one row of one level, with the
  // level height and the ring slot of the row
  typedef struct packed {
    logic [LEVEL_W-1:0]   level;
    logic [Y_W-1:0]       row;
    logic [X_W-1:0]       x;
    logic [GROUP_IDX_W:0] count;
    logic                 row_first;
    logic                 row_last;
    logic                 level_last;
    logic [HEIGHT_W-1:0]  height;
    logic [SLOT_W-1:0]    i_slot;
    dof_frame_t           frame;
  } dof_group_t;

  // structure tensor of one pixel, grad to solve, in issue order
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [G_W-1:0]        gxx;
    logic signed [G_W-1:0] gxy;
    logic [G_W-1:0]        gyy;
    logic [CONF_W-1:0]     conf;
  } dof_tensor_t;

  // flow of one pixel at one level, 1/64 px
  typedef struct packed {
    logic signed [FLOW_X_W-1:0] x;
    logic signed [FLOW_Y_W-1:0] y;
  } dof_flow_t;

  // one pixel-iteration, sched to warp and solve
  typedef struct packed {
    logic [CTX_W-1:0]                     ctx;
    logic [ITER_W-1:0]                    iteration;
    logic                                 last_iteration;
    logic [LEVEL_W-1:0]                   level;
    logic [X_W-1:0]                       x;
    logic [Y_W-1:0]                       y;
    dof_flow_t flow;
    logic [WIN_READ_ROWS-1:0][SLOT_W-1:0] i_slot;
    logic [WIN_READ_ROWS-1:0][SLOT_W-1:0] grad_slot;
    logic                                 reference_ok;
  } dof_issue_t;

  // mismatch vector of one pixel-iteration, warp to solve
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic signed [B_W-1:0] bx;
    logic signed [B_W-1:0] by;
  } dof_mismatch_t;

  // updated flow, solve to sched
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    dof_flow_t flow;
    logic              valid;
    logic [CONF_W-1:0] conf;
  } dof_update_t;

  // level-0 result, sched to post, raster order
  typedef struct packed {
    dof_flow_t flow;
    logic              valid;
    logic [CONF_W-1:0] conf;
    logic              line_end;
    logic              frame_end;
  } dof_result_t;

  // prior word, 1/64 px of the coarsest level
  typedef struct packed {
    logic signed [PRIOR_COMP_W-1:0] y;
    logic signed [PRIOR_COMP_W-1:0] x;
  } dof_prior_word_t;

  // prior map read beat, band to sched, rows in order from row 0
  typedef struct packed {
    logic [PRIOR_BEAT_WORDS-1:0][PRIOR_WORD_W-1:0] words;
    logic                                          last;
  } dof_prior_beat_t;

  // packed output word
  typedef struct packed {
    logic [CONF_W-1:0]         conf;
    logic signed [OUT_Y_W-1:0] y;
    logic signed [OUT_X_W-1:0] x;
  } dof_word_t;

  // memory clients
  // prior marks a row of the prior map, whose level field is unused
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [ROW_BYTES_W-1:0] bytes;
    logic                   prior;
    logic [LEVEL_W-1:0]     level;
    logic [Y_W-1:0]         row;
  } dof_row_write_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } dof_beat_t;

  typedef struct packed {
    logic               prior;
    logic [LEVEL_W-1:0] level;
    logic [Y_W-1:0]     row;
  } dof_row_done_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [ROW_BYTES_W-1:0] bytes;
    logic                   prior;
    logic [LEVEL_W-1:0]     level;
    logic [Y_W-1:0]         row;
  } dof_read_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } dof_read_rsp_t;

  // AXI channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } dof_axi_addr_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } dof_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } dof_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } dof_axi_r_t;

  // first memory error
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0]   client;
    logic [1:0]            resp;
  } dof_axi_error_t;

  // stream error counters
  typedef struct packed {
    logic short_line;
    logic long_line;
    logic truncated;
    logic extra_rows;
    logic early_pixels;
  } dof_stream_events_t;

  // window size and slot length
  function automatic int unsigned window_size(logic [1:0] window_sel);
    return 5 + 2 * int'(window_sel);
  endfunction

  function automatic int unsigned slot_cycles(logic [1:0] window_sel);
    int unsigned cycles;
    cycles = (window_size(window_sel) + WARP_ROWS - 1) / WARP_ROWS;
    return (cycles > 2) ? cycles : 2;
  endfunction

endpackage
