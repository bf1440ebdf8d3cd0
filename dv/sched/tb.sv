`timescale 1ns / 1ps

module tb;
  import dof_pkg::*;

  // The stand-in warp answers 20 cycles after the last cycle of a slot and the
  // stand-in solve 12 cycles later. The design needs two more cycles to reissue.
  localparam int unsigned DATAPATH_LATENCY = 21 + 12;
  localparam int unsigned LOOP_CYCLES = DATAPATH_LATENCY + 2 - 1;
  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned ROWS_MAX = 128;
  localparam int unsigned COLUMNS_MAX = 160;
  localparam int unsigned FRAMES_MAX = 8;
  localparam int unsigned SHADOW_ROWS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // test settings
  int unsigned seed = 1;
  int unsigned width = 64;
  int unsigned height = 16;
  int unsigned levels = 4;
  int unsigned window = 11;
  int unsigned iterations = 1;
  int unsigned frames = 3;
  int unsigned slow_j = 0;
  int unsigned pace = 2;
  int unsigned grad_delay = 48;
  int unsigned grad_latency = 0;
  int unsigned buffer_delay = 300;
  int unsigned grad_row_latency = 0;
  int unsigned tensor_cycles = 0;
  int unsigned g_latency = 0;
  int unsigned rate_check = 0;
  int unsigned line_rate = 0;
  longint unsigned back_started;
  int unsigned watchdog = 2000000;
  int unsigned ring_skip = 0;
  int drop_frame = -1;
  int unsigned drop_at_end = 0;
  // frames from drop_frame on dropped back to back, each with drop_rows rows when set
  int unsigned drop_count = 1;
  int unsigned drop_rows = 0;
  // with drop_request the start of drop_frame is requested in the cycle after
  // the back end ends and accepted one cycle later, as the register file answers
  int unsigned drop_request = 0;
  int unsigned drops_seen = 0;
  logic start_request;
  logic start_accept;
  logic start_taken;
  logic dropping_next;

  // prior map settings
  int unsigned prior_enable = 0;
  string prior_case = "";
  string prior_used_list = "";
  logic prior_used[FRAMES_MAX];
  int unsigned prior_credit_delay = 100;
  int unsigned prior_done_delay = 60;
  int unsigned prior_latency = 80;
  int unsigned prior_hold = 0;
  int unsigned prior_overread = 0;

  // LEVELS of the frames from levels_from on, taken once the engine is idle
  int levels_from = -1;
  int unsigned levels_next = 0;

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // design under test
  dof_cfg_t                        cfg;
  dof_cfg_t                        cfg_front;
  logic                            front_valid;
  logic                            front_ready;
  dof_front_t                      front;
  logic                            front_rows_valid;
  logic          [   HEIGHT_W-1:0] front_rows;
  logic                            back_start;
  logic                            back_end;
  logic                            back_aborted;
  dof_frame_t                      back_frame;
  logic          [   HEIGHT_W-1:0] back_rows;
  dof_ring_ptr_t                   i_write_ptr;
  dof_ring_ptr_t                   i_saved_ptr;
  dof_ring_ptr_t                   j_resident_ptr;
  dof_ring_ptr_t                   i_release_ptr;
  dof_ring_ptr_t                   grad_release_ptr;
  dof_ring_ptr_t                   j_release_ptr;
  logic                            fill_allowed;
  logic                            band_frame_valid;
  dof_front_t                      band_frame;
  logic          [   CONTEXTS-1:0] context_ready;
  logic                            group_valid;
  logic                            group_ready;
  dof_group_t                      group;
  logic                            issue_valid;
  logic                            issue_first;
  dof_issue_t                      issue;
  logic                            update_valid;
  dof_update_t                     update;
  logic                            result_valid;
  dof_result_t                     result;
  logic                            flow_credit;
  logic          [           23:0] line_cycles;
  dof_outcome_e                    back_outcome;
  logic                            back_busy;
  logic                            back_pending;
  logic                            frame_drop;
  logic                            drop_expected = 1'b0;
  logic                            report_valid;
  dof_outcome_e                    report_outcome;
  logic          [FRAME_CNT_W-1:0] report_frame;
  logic                            report_prior;
  logic                            prior_start;
  logic                            prior_buffer;
  logic                            prior_release;
  logic                            prior_beat_valid;
  dof_prior_beat_t                 prior_beat;
  logic                            prior_result_valid;
  dof_result_t                     prior_result;
  logic                            prior_credit;
  logic                            prior_row_done;

  // With the prior map on, ENABLE is set, every frame start is accepted and
  // the front end reports its outcome, so that the scheduler's own flags
  // decide which frames use the map. The other tests leave them idle.
  dof_cmd_t     cmd;
  dof_outcome_e front_outcome;
  logic         start_sent;
  int unsigned  start_wait;

  always_comb begin
    cmd = '0;
    cmd.source_memory = 1'b1;
    if (prior_enable != 0) begin
      cmd.enable = 1'b1;
      cmd.source_memory = 1'b0;
    end
  end

  // the outcome of a frame end is the report of its cycle
  assign back_outcome = report_outcome;


  dof_sched dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cmd             (cmd),
      .cfg_front       ((prior_enable != 0) ? cfg_front : cfg),
      .start_request   (start_request),
      .start_accept    (start_accept),
      .start_reject    (1'b0),
      .front_busy      (),
      .front_tag       (),
      .next_frame      (),
      .ref_valid       (),
      .front_valid     (front_valid),
      .front_ready     (front_ready),
      .front           (front),
      .front_rows_valid(front_rows_valid),
      .front_rows      (front_rows),
      .front_outcome   (front_outcome),
      .frame_abort     (frame_abort),
      .frame_drop      (frame_drop),
      .report_valid    (report_valid),
      .report_outcome  (report_outcome),
      .report_frame    (report_frame),
      .back_start      (back_start),
      .back_end        (back_end),
      .back_aborted    (back_aborted),
      .back_flushed    (),
      .back_written    (),
      .back_busy       (back_busy),
      .back_pending    (back_pending),
      .back_frame      (back_frame),
      .back_rows       (back_rows),
      .i_write_ptr     (i_write_ptr),
      .i_saved_ptr     (i_saved_ptr),
      .j_resident_ptr  (j_resident_ptr),
      .i_release_ptr   (i_release_ptr),
      .grad_release_ptr(grad_release_ptr),
      .j_release_ptr   (j_release_ptr),
      .fill_allowed    (fill_allowed),
      .band_frame_valid(band_frame_valid),
      .band_frame_ready(1'b1),
      .band_frame      (band_frame),
      .context_ready   (context_ready),
      .group_valid     (group_valid),
      .group_ready     (group_ready),
      .group           (group),
      .issue_valid     (issue_valid),
      .issue_first     (issue_first),
      .issue           (issue),
      .update_valid    (update_valid),
      .update          (update),
      .result_valid    (result_valid),
      .result          (result),
      .flow_credit     (flow_credit),
      .flow_row_done   (flow_credit),
      .report_prior      (report_prior),
      .prior_valid       (),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .prior_credit      (prior_credit),
      .prior_row_done    (prior_row_done),
      .stats_done      (1'b1),
      .line_cycles     (line_cycles)
  );

  // geometry
  int unsigned half;
  int unsigned slot;
  int unsigned level_w[MAX_LEVELS];
  int unsigned level_h[MAX_LEVELS];
  int unsigned truncate = 0;
  int unsigned truncate_frame = 1;
  int abort_frame = -1;
  int unsigned abort_after = 500;
  int unsigned abort_hold = 1;
  int unsigned abort_when = 0;
  int unsigned abort_delay = 0;
  int unsigned rows_written = 0;
  int unsigned since_written = 0;
  int unsigned abort_left = 0;
  logic abort_applied = 1'b0;
  logic abort_since_end = 1'b0;
  dof_outcome_e reported[int];
  logic started_frames[int];
  int last_ordered = -1;
  int unsigned queue_aborts = 0;
  int unsigned unlaunched_seen = 0;
  logic frame_abort = 1'b0;
  longint unsigned abort_cycle;
  logic aborting = 1'b0;
  int unsigned frame_grants0;
  int unsigned frame_lines0;
  int unsigned frame_issued0;
  int unsigned results_frame;
  int unsigned frame_h[$][MAX_LEVELS];

  function automatic int unsigned round8(int unsigned value);
    return (value + 7) / 8 * 8;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int ring_diff(logic [RING_W-1:0] a, logic [RING_W-1:0] b);
    logic [RING_W-1:0] d;
    d = a - b;
    return int'($signed(d));
  endfunction

  function automatic int clamp_x(int level);
    return (int'(H_CLAMP_PX) * 64) >>> level;
  endfunction

  function automatic int clamp_y(int level);
    return (int'(V_RANGE) * 64) >>> level;
  endfunction

  // both rings start each frame at the next multiple of 8
  int unsigned i_base_of[$][MAX_LEVELS];
  int unsigned j_base_of[$][MAX_LEVELS];

  // front end stand-in
  int unsigned front_index;

  function automatic logic dropped(int number);
    return drop_frame >= 0 && number >= drop_frame && number < drop_frame + int'(drop_count);
  endfunction

  assign dropping_next = dropped(int'(front_index) - 1);
  int unsigned front_written[MAX_LEVELS];
  int unsigned front_base_now[MAX_LEVELS];
  logic front_active;
  logic front_cut = 1'b0;
  int unsigned blank_wait;
  int unsigned front_pushed;
  int unsigned front_stall;

  // band stand-in
  int unsigned band_index;
  int unsigned band_filled[MAX_LEVELS];
  int unsigned j_stall;
  int unsigned band_stall;

  // pixel bookkeeping of the back frame
  int unsigned back_index;
  logic back_active;
  int unsigned issued[MAX_LEVELS][ROWS_MAX][COLUMNS_MAX];
  int flow_x[MAX_LEVELS][ROWS_MAX][COLUMNS_MAX];
  int flow_y[MAX_LEVELS][ROWS_MAX][COLUMNS_MAX];
  logic finished[MAX_LEVELS][ROWS_MAX][COLUMNS_MAX];
  logic final_valid[MAX_LEVELS][ROWS_MAX][COLUMNS_MAX];

  // expected words and prior words of a generated case
  localparam int unsigned CASE_WORDS = ROWS_MAX * COLUMNS_MAX;
  logic [31:0] case_words[FRAMES_MAX][CASE_WORDS];
  logic [31:0] case_prior[FRAMES_MAX][CASE_WORDS];
  logic [31:0] load_buffer[CASE_WORDS];

  // prior maps in the two pyramid buffers, with the frame and rows written
  logic [31:0] prior_map[2][ROWS_MAX][COLUMNS_MAX];
  int prior_map_frame[2] = '{-1, -1};
  int unsigned prior_map_rows[2] = '{0, 0};
  int unsigned row_finished[MAX_LEVELS][ROWS_MAX];
  int unsigned done_prefix[MAX_LEVELS];
  int shadow[MAX_LEVELS][SHADOW_ROWS][COLUMNS_MAX];
  int unsigned result_x;
  int unsigned result_y;
  int unsigned granted0 = 0;
  int unsigned rows_issued0 = 0;
  int unsigned credits_returned = 0;
  int unsigned prior_granted = 0;
  int unsigned prior_credits_returned = 0;
  int unsigned frame_prior_grants;
  int unsigned frame_prior_lines;
  int unsigned frame_prior_results;
  int unsigned frame_prior_done;
  int unsigned prior_x;
  int unsigned prior_y;
  logic prior_buffer_stalled = 1'b0;
  logic prior_rows_stalled = 1'b0;

  // band stand-in for the prior map
  logic band_prior_active;
  logic band_prior_buffer;
  int unsigned band_prior_rows;
  int unsigned band_prior_released;
  int unsigned band_prior_height;
  int unsigned band_prior_beat;
  int unsigned band_prior_wait;
  logic band_prior_sending;
  int unsigned band_prior_starts;
  int unsigned results_seen;
  int unsigned backs_done;

  typedef struct {
    int unsigned level;
    int unsigned row;
    int unsigned x;
  } group_record_t;
  group_record_t announced[$];

  typedef struct {
    longint unsigned due;
    dof_update_t     update;
    int unsigned     level;
    int unsigned     x;
    int unsigned     y;
    logic            last;
  } flight_t;
  flight_t in_flight[$];
  logic in_flight_last[CONTEXTS];
  longint unsigned credit_due[$];
  longint unsigned row_done_cycle[ROWS_MAX];

  // deterministic stand-in for warp and solve
  function automatic void datapath(input dof_issue_t item, output dof_update_t answer);
    int   dx;
    int   dy;
    int   x;
    int   y;
    logic valid;
    x = int'(item.x);
    y = int'(item.y);
    valid = ((x + 2 * y + int'(item.iteration) + int'(item.level)) % 5) != 0 && item.reference_ok;
    dx = ((x * 7 + y * 13 + int'(item.iteration) * 5 + int'(item.level) * 3) % 41) - 20;
    dy = ((x * 5 + y * 3 + int'(item.iteration) * 11 + int'(item.level)) % 23) - 11;
    answer = '0;
    answer.ctx = item.ctx;
    answer.valid = valid;
    answer.conf = valid ? CONF_W'(1 + (x * 3 + y) % 200) : '0;
    if (valid) begin
      answer.flow.x =
          FLOW_X_W'(clamp(int'(item.flow.x) + dx * 37, -clamp_x(item.level), clamp_x(item.level)));
      answer.flow.y =
          FLOW_Y_W'(clamp(int'(item.flow.y) + dy * 9, -clamp_y(item.level), clamp_y(item.level)));
    end else begin
      answer.flow = item.flow;
    end
  endfunction

  // The final answers of level 0 and of the coarsest level are taken from
  // the case, so that the results carry the model's words. A flow word holds
  // the rounded -d, which -2 times the word gives back exactly.
  function automatic void case_answer(input dof_issue_t item, inout dof_update_t answer);
    int unsigned x;
    int unsigned y;
    int unsigned level;
    logic [31:0] word;
    logic [31:0] prior;
    x = int'(item.x);
    y = int'(item.y);
    level = int'(item.level);
    prior = case_prior[back_index][y*level_w[levels-1]+x];
    if (level == 0) begin
      word = case_words[back_index][y*level_w[0]+x];
      answer.conf = word[31:24];
      answer.valid = word[31:24] != '0;
      if (levels == 1 && answer.valid) begin
        answer.flow.x = FLOW_X_W'($signed(prior[15:0]));
        answer.flow.y = FLOW_Y_W'($signed(prior[31:16]));
      end else begin
        answer.flow.x = FLOW_X_W'(-2 * int'($signed(word[12:0])));
        answer.flow.y = FLOW_Y_W'(-2 * int'($signed(word[23:13])));
      end
    end else if (level == levels - 1) begin
      answer.valid = prior != '0;
      answer.conf = answer.valid ? CONF_W'(1) : '0;
      answer.flow = item.flow;
      if (answer.valid) begin
        answer.flow.x = FLOW_X_W'($signed(prior[15:0]));
        answer.flow.y = FLOW_Y_W'($signed(prior[31:16]));
      end
    end
  endfunction

  // flow word and prior word of a result
  function automatic logic [31:0] word_of(dof_result_t item);
    int x;
    int y;
    x = (-int'(item.flow.x) + 1) >>> 1;
    y = (-int'(item.flow.y) + 1) >>> 1;
    return {item.conf, 11'(y), 13'(x)};
  endfunction

  function automatic logic [31:0] prior_word_of(logic valid, int x, int y);
    return valid ? {16'(y), 16'(x)} : '0;
  endfunction

  // upsampled guess from the finished coarse level
  function automatic void expected_guess(int unsigned level, int unsigned x, int unsigned y,
                                         output int gx, output int gy);
    int x0, x1, y0, y1, sx, sy;
    if (level + 1 >= levels) begin
      gx = 0;
      gy = 0;
      if (prior_enable != 0 && prior_used[back_index]) begin
        gx = int'($signed(prior_map[band_prior_buffer][y][x][15:0]));
        gy = int'($signed(prior_map[band_prior_buffer][y][x][31:16]));
      end
      return;
    end
    x0 = x >> 1;
    x1 = clamp((x + 1) >> 1, 0, level_w[level+1] - 1);
    y0 = y >> 1;
    y1 = clamp((y + 1) >> 1, 0, level_h[level+1] - 1);
    sx = flow_x[level+1][y0][x0] + flow_x[level+1][y0][x1] + flow_x[level+1][y1][x0] +
        flow_x[level+1][y1][x1];
    sy = flow_y[level+1][y0][x0] + flow_y[level+1][y0][x1] + flow_y[level+1][y1][x0] +
        flow_y[level+1][y1][x1];
    gx = (sx + 1) >>> 1;
    gy = (sy + 1) >>> 1;
  endfunction

  // readiness of a level's next row by the stated rules, with its coarse rows
  // complete, or only chosen where early is set
  function automatic logic row_ready_now(int unsigned level, int unsigned row,
                                         int unsigned buffers = POST_ROW_BUFFERS,
                                         bit early = 1'b0);
    int unsigned h;
    int have_i, have_j, need_i, need_j;
    int vl;
    h = half;
    if (level >= levels || row >= level_h[level] || !back_active) return 1'b0;
    vl = v_rows(level);
    have_i = ring_diff(i_write_ptr[level], RING_W'(i_base_of[back_index][level]));
    have_j = ring_diff(j_resident_ptr[level], RING_W'(j_base_of[back_index][level]));
    need_i = clamp(int'(row) + int'(h) + 1, 0, int'(level_h[level]) - 1);
    need_j = clamp(int'(row) + vl + int'(h) + 1, 0, int'(level_h[level]) - 1);
    if (have_i <= need_i || have_j <= need_j) return 1'b0;
    if (level + 1 < levels) begin
      int unsigned c1;
      c1 = clamp((int'(row) + 1) >> 1, 0, int'(level_h[level+1]) - 1);
      if ((early ? rows_started_or_granted(level + 1) : done_prefix[level+1]) <= c1) return 1'b0;
    end
    if (level == levels - 1 && prior_enable != 0) begin
      if (prior_granted - prior_credits_returned >= PRIOR_ROW_BUFFERS) return 1'b0;
      if (prior_used[back_index] && band_prior_rows <= row) return 1'b0;
    end
    if (level == 0) begin
      if (granted0 - credits_returned >= buffers) return 1'b0;
    end else if (row >= SHADOW_ROWS) begin
      if (done_prefix[level-1] < (2 * row - 6 < level_h[level-1] ? 2 * row - 6 : level_h[level-1]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // The design sees a finished row about six cycles after the stand-ins do, so
  // the policy is judged against readiness eight cycles old.
  localparam int unsigned HISTORY = 8;
  logic [MAX_LEVELS-1:0] ready_history[HISTORY];
  logic [MAX_LEVELS-1:0] early_history[HISTORY];
  int unsigned next_history[HISTORY][MAX_LEVELS];

  function automatic int unsigned total_results();
    int unsigned total;
    total = 0;
    for (int unsigned frame = 0; frame < frames; frame++) total += frame_h[frame][0] * level_w[0];
    return total;
  endfunction

  // closed-form cycles per input line
  function automatic longint unsigned expected_line_cycles();
    longint unsigned total;
    longint unsigned cycles;
    int unsigned pass;
    pass = (slot + LOOP_CYCLES + slot - 1) / slot;
    if (pass < GROUP_PIX) pass = GROUP_PIX;
    total = 0;
    for (int unsigned level = 0; level < levels; level++) begin
      longint unsigned row_slots;
      row_slots = 0;
      for (int unsigned x = 0; x < level_w[level]; x += GROUP_PIX) begin
        int unsigned count;
        count = (level_w[level] - x) < GROUP_PIX ? level_w[level] - x : GROUP_PIX;
        row_slots += (iterations - 1) * (count > pass ? count : pass) + count;
      end
      total += row_slots * (1 << (levels - 1 - level));
    end
    cycles = total * slot + (total + 15) / 16;
    return (cycles + (1 << (levels - 1)) - 1) / (1 << (levels - 1));
  endfunction

  // From its first issue to its last level-0 row a frame must take no more
  // than its rows at LINE_CYCLES, with an allowance for the first group and
  // the last updates, and not much less.
  localparam real LINE_RATE_ABOVE = 0.01;
  localparam real LINE_RATE_BELOW = 0.03;
  localparam int unsigned LINE_RATE_FILL = 200;

  longint unsigned first_issue_cycle;
  bit first_issue_seen;

  always @(posedge clk) begin
    if (back_start) first_issue_seen = 1'b0;
    if (rst_n && issue_valid && issue_first && !first_issue_seen) begin
      first_issue_seen  = 1'b1;
      first_issue_cycle = cycle;
    end
  end

  function automatic void check_line_rate();
    longint unsigned frame_cycles;
    real measured;
    real allowed;
    frame_cycles = row_done_cycle[height-1] - first_issue_cycle;
    measured = real'(frame_cycles) / real'(height);
    allowed = real'(line_cycles) * (1.0 + LINE_RATE_ABOVE) + real'(LINE_RATE_FILL) / real'(height);
    $display("line rate: %0d cycles for %0d rows, %0.1f per input line, LINE_CYCLES %0d",
             frame_cycles, height, measured, line_cycles);
    if (measured > allowed || measured < real'(line_cycles) * (1.0 - LINE_RATE_BELOW))
      fail($sformatf("%0.1f cycles per input line, LINE_CYCLES %0d", measured, line_cycles));
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("levels=%d", levels));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("slow_j=%d", slow_j));
    void'($value$plusargs("pace=%d", pace));
    void'($value$plusargs("grad_delay=%d", grad_delay));
    void'($value$plusargs("rate_check=%d", rate_check));
    void'($value$plusargs("line_rate=%d", line_rate));
    void'($value$plusargs("grad_latency=%d", grad_latency));
    void'($value$plusargs("buffer_delay=%d", buffer_delay));
    void'($value$plusargs("grad_row_latency=%d", grad_row_latency));
    void'($value$plusargs("tensor_cycles=%d", tensor_cycles));
    void'($value$plusargs("g_latency=%d", g_latency));
    void'($value$plusargs("truncate=%d", truncate));
    void'($value$plusargs("truncate_frame=%d", truncate_frame));
    void'($value$plusargs("abort_frame=%d", abort_frame));
    void'($value$plusargs("abort_after=%d", abort_after));
    void'($value$plusargs("abort_hold=%d", abort_hold));
    void'($value$plusargs("abort_when=%d", abort_when));
    void'($value$plusargs("abort_delay=%d", abort_delay));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ring_skip=%d", ring_skip));
    void'($value$plusargs("drop_frame=%d", drop_frame));
    void'($value$plusargs("drop_at_end=%d", drop_at_end));
    void'($value$plusargs("drop_count=%d", drop_count));
    void'($value$plusargs("drop_rows=%d", drop_rows));
    void'($value$plusargs("drop_request=%d", drop_request));
    void'($value$plusargs("prior_enable=%d", prior_enable));
    void'($value$plusargs("prior_case=%s", prior_case));
    void'($value$plusargs("prior_used=%s", prior_used_list));
    void'($value$plusargs("prior_credit_delay=%d", prior_credit_delay));
    void'($value$plusargs("prior_done_delay=%d", prior_done_delay));
    void'($value$plusargs("prior_latency=%d", prior_latency));
    void'($value$plusargs("prior_hold=%d", prior_hold));
    void'($value$plusargs("prior_overread=%d", prior_overread));
    void'($value$plusargs("levels_from=%d", levels_from));
    void'($value$plusargs("levels_next=%d", levels_next));
    void'($urandom(seed));
    half = (window - 1) / 2;
    slot = slot_cycles(2'((window - 5) / 2));
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_w[level] = (width + (1 << level) - 1) >> level;
      level_h[level] = (height + (1 << level) - 1) >> level;
    end
    for (int unsigned frame = 0; frame < frames + 1; frame++) begin
      int unsigned fh[MAX_LEVELS];
      int unsigned rows;
      rows = (frame == truncate_frame && truncate != 0) ? truncate : height;
      if (dropped(frame) && drop_rows != 0) rows = drop_rows;
      for (int unsigned level = 0; level < MAX_LEVELS; level++)
      fh[level] = (rows + (1 << level) - 1) >> level;
      frame_h.push_back(fh);
    end
    for (int unsigned frame = 0; frame < frames + 1; frame++) begin
      int unsigned ib[MAX_LEVELS];
      int unsigned jb[MAX_LEVELS];
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        // Bases are kept unwrapped. A skip between frames, as dropped frames
        // leave, takes the counters across their wrap in a few frames.
        ib[level] = (frame == 0) ? 0 : i_base_of[frame-1][level] + round8(frame_h[frame-1][level]) +
            (level < levels ? round8(ring_skip) : 0);
        jb[level] = ib[level];
      end
      i_base_of.push_back(ib);
      j_base_of.push_back(jb);
    end
    $display("sched test: %0dx%0d L=%0d W=%0d K=%0d frames=%0d slow_j=%0d seed=%0d", width, height,
             levels, window, iterations, frames, slow_j, seed);
    if (frames > FRAMES_MAX || height > ROWS_MAX || width > COLUMNS_MAX)
      $fatal(1, "%0d frames of %0dx%0d exceed the testbench arrays", frames, width, height);
    for (int unsigned frame = 0; frame < FRAMES_MAX; frame++) prior_used[frame] = 1'b0;
    if (prior_case != "") load_case();
    // a list given on the command line overrides the case
    if (prior_used_list != "") begin
      if (prior_used_list.len() < int'(frames))
        $fatal(1, "prior_used lists %0d frames of %0d", prior_used_list.len(), frames);
      for (int unsigned frame = 0; frame < frames; frame++)
      prior_used[frame] = prior_used_list[frame] == "1";
    end
    if (prior_enable != 0) begin
      string list;
      list = "";
      for (int unsigned frame = 0; frame < frames; frame++)
      list = {list, prior_used[frame] ? "1" : "0"};
      $display("prior map on, frames using it %s, case %s", list, prior_case);
    end
  end

  // The case must match the geometry given on the command line. A missing or
  // short file stops the test.
  function automatic int unsigned case_value(string key);
    int file;
    string line;
    string name;
    int value;
    file = $fopen({prior_case, "/cfg"}, "r");
    if (file == 0) $fatal(1, "no cfg in %s", prior_case);
    while ($fgets(line, file) != 0) begin
      for (int index = 0; index < line.len(); index++) begin
        if (line[index] == "=") begin
          name = line.substr(0, index - 1);
          if (name == key && $sscanf(line.substr(index + 1, line.len() - 1), "%d", value) == 1) begin
            $fclose(file);
            return value;
          end
        end
      end
    end
    $fclose(file);
    return '1;
  endfunction

  task automatic load_file(string name, int unsigned count);
    int file;
    int unsigned lines;
    string line;
    file = $fopen({prior_case, "/", name}, "r");
    if (file == 0) $fatal(1, "no %s in %s", name, prior_case);
    lines = 0;
    while ($fgets(line, file) != 0) begin
      if (line.len() > 1 && line.substr(0, 1) != "//") lines++;
    end
    $fclose(file);
    if (lines != count) $fatal(1, "%s holds %0d words, expected %0d", name, lines, count);
    $readmemh({prior_case, "/", name}, load_buffer, 0, count - 1);
  endtask

  task automatic load_case();
    int unsigned cut_frame;
    cut_frame = (truncate != 0) ? truncate_frame : FRAMES_MAX;
    if (case_value("width") != width || case_value("height") != height ||
        case_value("levels") != levels || case_value("window_sel") != (window - 5) / 2 ||
        case_value("iterations") != iterations || case_value("median_en") != 0 ||
        case_value("frames") < frames || case_value("prior_enable") != 1 ||
        case_value("v_range") != V_RANGE)
      $fatal(1, "case %s does not match the test settings", prior_case);
    if (truncate != 0 && (case_value("cut_frame") != truncate_frame ||
                          case_value("cut_rows") != truncate))
      $fatal(1, "case %s is cut elsewhere", prior_case);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      int unsigned rows;
      int used;
      rows = frame_h[frame][0];
      used = case_value($sformatf("prior_used%0d", frame));
      if (used != 0 && used != 1) $fatal(1, "no prior_used%0d in %s", frame, prior_case);
      prior_used[frame] = used == 1;
      load_file(frame == cut_frame ? "cut_words.hex" : $sformatf("words%0d.hex", frame),
                width * rows);
      for (int unsigned index = 0; index < width * rows; index++)
      case_words[frame][index] = load_buffer[index];
      load_file(frame == cut_frame ? "cut_prior.hex" : $sformatf("prior%0d.hex", frame),
                level_w[levels-1] * frame_h[frame][levels-1]);
      for (int unsigned index = 0; index < level_w[levels-1] * frame_h[frame][levels-1]; index++)
      case_prior[frame][index] = load_buffer[index];
    end
  endtask

  // cycles per input line of the full-size configuration, L=4, W=11, K=1
  localparam int unsigned FULL_WIDTH = 1920;
  localparam int unsigned FULL_LINE_CYCLES = 2550 * 3 + 160;

  logic rate_start;
  logic [23:0] full_line_cycles;
  logic [MAX_LEVELS-1:0][WIDTH_W-1:0] full_widths;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      full_widths[level] = WIDTH_W'((FULL_WIDTH + (1 << level) - 1) >> level);
    end
  end

  dof_sched_rate u_full_rate (
      .clk(clk),
      .rst_n(rst_n),
      .start(rate_start),
      .levels(LEVELS_W'(4)),
      .iterations(ITER_W'(1)),
      .slot_length(4'(slot_cycles(2'd3))),
      .pass_slots(6'(GROUP_PIX)),
      .level_widths(full_widths),
      .line_cycles(full_line_cycles)
  );

  function automatic logic rate_start_done();
    return MAX_WIDTH >= FULL_WIDTH && MAX_LEVELS >= 4 && WARP_ROWS == 4;
  endfunction

  initial begin
    rate_start = 1'b0;
    wait (rst_n);
    @(posedge clk);
    // the budget figure holds for the default build only
    if (MAX_WIDTH >= FULL_WIDTH && MAX_LEVELS >= 4 && WARP_ROWS == 4) begin
      rate_start <= 1'b1;
      @(posedge clk);
      rate_start <= 1'b0;
      repeat (2000) @(posedge clk);
    end
    if (rate_start_done() && full_line_cycles != FULL_LINE_CYCLES)
      fail($sformatf(
           "1920 wide, L=4, W=11, K=1: %0d cycles per line, expected %0d",
           full_line_cycles,
           FULL_LINE_CYCLES
           ));
  end

  // back configuration copy, loaded one cycle after the first back frame start
  logic cfg_loaded = 1'b0;

  always @(posedge clk) begin
    if (back_start) cfg_loaded <= 1'b1;
  end

  always_comb begin
    cfg_front              = '0;
    cfg_front.width        = WIDTH_W'(width);
    cfg_front.height       = HEIGHT_W'(height);
    cfg_front.levels       = LEVELS_W'(levels);
    cfg_front.window_sel   = 2'((window - 5) / 2);
    cfg_front.iterations   = ITER_W'(iterations);
    cfg_front.prior_enable = prior_enable != 0;
    cfg                    = cfg_loaded ? cfg_front : '0;
  end

  // reset
  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("state %0d queued %0d frame_done %0d busy %0d", dut.state, dut.queued,
               dut.frame_done, dut.busy);
      for (int unsigned level = 0; level < levels; level++)
      $display(
          "level %0d: next %0d done %0d ready %0d i_ptr %0d i_rel %0d j_ptr %0d j_rel %0d",
          level,
          dut.u_ready.next_row[level],
          dut.u_ready.done_rows[level],
          dut.u_ready.ready[level],
          i_write_ptr[level],
          i_release_ptr[level],
          j_resident_ptr[level],
          j_release_ptr[level]
      );
      $display("front %0d band %0d back %0d", front_index, band_index, back_index);
      $fatal(1, "watchdog: %0d back frames of %0d finished", backs_done, frames);
    end
  end

  // front end stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_index      <= 0;
      front_active     <= 1'b0;
      front_valid      <= 1'b0;
      front_rows_valid <= 1'b0;
      front_rows       <= '0;
      front            <= '0;
      front_pushed     <= 0;
      start_request    <= 1'b0;
      start_accept     <= 1'b0;
      start_taken      <= 1'b0;
      blank_wait       <= 10;
      front_stall      <= 0;
      front_outcome    <= OUTCOME_COMPLETE;
      start_sent       <= 1'b0;
      start_wait       <= 0;
      i_write_ptr      <= '0;
      i_saved_ptr      <= '0;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        front_written[level]  <= 0;
        front_base_now[level] <= 0;
      end
    end else begin
      front_rows_valid <= 1'b0;
      start_request    <= 1'b0;
      start_accept     <= start_request;
      if (front_valid && front_ready) begin
        front_valid <= 1'b0;
      end
      // A frame that has reached the queue by the end of an abort cycle is
      // aborted, and the front end ends it with the rows it has, as ingest
      // does. No frame starts while the abort is held.
      if (frame_abort && front_active && (!front_valid || front_ready)) front_cut <= 1'b1;
      if (front_cut && front_active && !front_valid) begin
        front_cut        <= 1'b0;
        front_active     <= 1'b0;
        front_rows_valid <= 1'b1;
        front_rows       <= HEIGHT_W'(front_written[0] == 0 ? 1 : front_written[0]);
        front_outcome    <= (prior_enable != 0) ? OUTCOME_ABORTED : OUTCOME_COMPLETE;
        front_index      <= front_index + 1;
        blank_wait       <= 10;
      end else if (!front_active && front_index < frames && !front_valid && !frame_abort
          && !start_request) begin
        if (blank_wait != 0) begin
          blank_wait <= blank_wait - 1;
        end else if (dropping_next && !start_taken) begin
          // The start is taken while the frame before it waits for the back
          // end, or with drop_at_end in the cycle after the back end ends, when
          // the waiting frame has not been taken yet. With drop_request the
          // request falls in that cycle instead.
          if (int'(back_frame.frame) == drop_frame - 1 && drop_request != 0 && back_end) begin
            start_request <= 1'b1;
            start_taken   <= 1'b1;
            start_sent    <= 1'b1;
            start_wait    <= 4;
          end else if (int'(back_frame.frame) == drop_frame - 1 && drop_request == 0 &&
              (drop_at_end != 0 ? back_end : back_busy && back_pending && !back_end)) begin
            start_accept <= 1'b1;
            start_taken  <= 1'b1;
            start_sent   <= 1'b1;
            start_wait   <= 4;
          end else if (back_busy && dropped(int'(back_frame.frame))) begin
            fail($sformatf("frame %0d reached the back end before the next start", back_frame.frame));
            start_taken <= 1'b1;
          end
        end else if (int'(front_index) == levels_from && levels != levels_next) begin
          if (!back_busy && !back_pending && band_index >= front_index) levels <= levels_next;
        end else if (prior_enable != 0 && !start_sent) begin
          // the start waits for the frame before it to leave the queue, so
          // that no frame is dropped, and the tag is ready before the push
          if (!back_pending && !frame_drop) begin
            start_accept <= 1'b1;
            start_sent   <= 1'b1;
            start_wait   <= 4;
          end
        end else if (prior_enable != 0 && start_wait != 0) begin
          start_wait <= start_wait - 1;
        end else begin
          front_active <= 1'b1;
          front_valid <= 1'b1;
          front.frame.frame <= FRAME_CNT_W'(front_index);
          front.frame.buffer <= front_index[0];
          front.frame.reference_ok <= front_index != 0 && !dropped(int'(front_index) - 1) &&
              int'(front_index) != levels_from;
          start_sent <= 1'b0;
          start_taken <= 1'b0;
          front.rows <= HEIGHT_W'(height);
          for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
            front.base[level] <= RING_W'(i_base_of[front_index][level]);
            front_base_now[level] <= i_base_of[front_index][level];
            front_written[level] <= 0;
            if (level < levels) i_write_ptr[level] <= RING_W'(i_base_of[front_index][level]);
          end
        end
      end else if (front_active && !front_valid) begin
        logic complete;
        complete = 1'b1;
        if (front_stall != 0) front_stall <= front_stall - 1;
        else if ($urandom % 500 == 0) front_stall <= $urandom % 600;
        for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
          if (level < levels && front_written[level] < frame_h[front_index][level]) begin
            int unsigned row;
            logic allowed;
            row = front_written[level];
            complete = 1'b0;
            allowed = ring_diff(RING_W'(front_base_now[level] + row), i_release_ptr[level]) <
                int'(i_rows(level));
            if (level > 0) begin
              allowed &= front_written[level-1] >= ((2 * row + 3 < frame_h[front_index][level-1]) ?
                  2 * row + 3 : frame_h[front_index][level-1]);
            end
            if (allowed && front_stall == 0 && ($urandom % (pace * (level + 1) + 1)) == 0) begin
              front_written[level] <= row + 1;
              i_write_ptr[level]   <= RING_W'(front_base_now[level] + row + 1);
            end
          end
        end
        if (complete) begin
          front_active     <= 1'b0;
          front_rows_valid <= 1'b1;
          front_rows       <= HEIGHT_W'(frame_h[front_index][0]);
          front_outcome    <= (prior_enable != 0 && frame_h[front_index][0] != height) ?
              OUTCOME_TRUNCATED : OUTCOME_COMPLETE;
          front_index      <= front_index + 1;
          blank_wait       <= $urandom % 200;
        end
      end
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        if ($urandom % 4 == 0) i_saved_ptr[level] <= i_write_ptr[level];
      end
    end
  end

  // band stand-in, with an optional long stall of level 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_index     <= 0;
      j_resident_ptr <= '0;
      j_stall        <= 0;
      band_stall     <= 0;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) band_filled[level] <= 0;
    end else if (band_index < frames && !(int'(band_index) == levels_from && levels != levels_next)) begin
      logic complete;
      complete = 1'b1;
      if (j_stall != 0) j_stall <= j_stall - 1;
      if (band_stall != 0) band_stall <= band_stall - 1;
      else if ($urandom % 400 == 0) band_stall <= $urandom % 500;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        if (level < levels && band_filled[level] < frame_h[band_index][level]) begin
          int unsigned row;
          logic allowed;
          row = band_filled[level];
          complete = 1'b0;
          allowed = ring_diff(RING_W'(j_base_of[band_index][level] + row), j_release_ptr[level]) <
              int'(j_rows(level));
          if (band_index > 0 && front_index < band_index) begin
            allowed &= (front_index + 1 == band_index) && front_written[level] > row;
          end
          if (level == 0 && j_stall != 0) allowed = 1'b0;
          if (band_stall != 0 && level == band_stall % levels) allowed = 1'b0;
          if (allowed && ($urandom % (pace + 1)) == 0) begin
            band_filled[level] <= row + 1;
            j_resident_ptr[level] <= RING_W'(j_base_of[band_index][level] + row + 1);
            if (slow_j != 0 && level == 0 && row == level_h[0] / 2) j_stall <= 400 * slow_j;
          end
        end
      end
      if (complete) begin
        band_index <= band_index + 1;
        for (int unsigned level = 0; level < MAX_LEVELS; level++) band_filled[level] <= 0;
      end
    end
  end

  // grad stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ready <= 1'b0;
    end else begin
      group_ready <= ($urandom % 3) != 0;
    end
  end

  // Tensors leave the grad stand-in in order, each once its context is free,
  // and the G side is ready g_latency cycles later. With grad_latency set the
  // stand-in keeps the latencies of the real units, otherwise they are random.
  typedef struct {
    int unsigned     ctx;
    longint unsigned earliest;
  } tensor_t;

  tensor_t         tensor_queue[$];
  logic [CTX_W-1:0] grad_context;
  logic            context_loaded[CONTEXTS];
  longint unsigned ready_due[CONTEXTS];
  longint unsigned last_tensor;
  int unsigned     band_frames_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_context <= '0;
      context_ready <= '0;
      band_frames_seen <= 0;
      tensor_queue.delete();
      last_tensor = 0;
      for (int index = 0; index < CONTEXTS; index++) begin
        context_loaded[index] = 1'b0;
        ready_due[index] = '1;
      end
    end else begin
      if (group_valid && group_ready) begin
        longint unsigned due;
        if (grad_latency != 0) begin
          due = cycle + (group.row_first ? grad_row_latency : grad_latency);
        end else begin
          due = cycle + 1 + $urandom % (grad_delay + 1);
        end
        for (int unsigned pixel = 0; pixel < group.count; pixel++) begin
          tensor_t tensor;
          tensor.ctx = 32'(CTX_W'(grad_context + CTX_W'(pixel)));
          tensor.earliest = due;
          if (grad_latency == 0) tensor.earliest += pixel * ($urandom % (grad_delay / 16 + 1));
          tensor_queue.push_back(tensor);
        end
        grad_context <= grad_context + CTX_W'(group.count);
      end
      if (tensor_queue.size() != 0 && tensor_queue[0].earliest <= cycle &&
          !context_loaded[tensor_queue[0].ctx] && cycle >= last_tensor + tensor_cycles) begin
        context_loaded[tensor_queue[0].ctx] = 1'b1;
        ready_due[tensor_queue[0].ctx] = cycle + g_latency;
        last_tensor = cycle;
        void'(tensor_queue.pop_front());
      end
      for (int index = 0; index < CONTEXTS; index++) begin
        if (ready_due[index] <= cycle) begin
          context_ready[index] <= 1'b1;
          ready_due[index] = '1;
        end
      end
      if (update_valid && in_flight_last[update.ctx]) begin
        context_ready[update.ctx] <= 1'b0;
        context_loaded[update.ctx] = 1'b0;
      end
      // an abort empties grad and the G side
      if (frame_abort) begin
        tensor_queue.delete();
        grad_context <= '0;
        context_ready <= '0;
        for (int index = 0; index < CONTEXTS; index++) begin
          context_loaded[index] = 1'b0;
          ready_due[index] = '1;
        end
      end
      if (band_frame_valid) begin
        int unsigned expected;
        // frames that reached the queue during the abort never go to the band
        expected = band_frames_seen;
        while (expected < int'(band_frame.frame.frame) && reported.exists(
            expected
        ) && reported[expected] == OUTCOME_ABORTED && !started_frames.exists(
            expected
        ))
        expected++;
        if (band_frame.base[0] != RING_W'(i_base_of[expected][0]) ||
            band_frame.frame.frame != FRAME_CNT_W'(expected) || band_frame.rows != HEIGHT_W'(height))
          fail($sformatf(
               "frame %0d handed to the band as %0d base %0d rows %0d",
               expected,
               band_frame.frame.frame,
               band_frame.base[0],
               band_frame.rows
               ));
        band_frames_seen <= expected + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && group_valid && group_ready) begin
      group_record_t record;
      int unsigned   count;
      record.level = group.level;
      record.row = group.row;
      record.x = group.x;
      announced.push_back(record);
      count = (level_w[group.level] - group.x) < GROUP_PIX ? level_w[group.level] - group.x :
          GROUP_PIX;
      if (group.count != count)
        fail($sformatf("group count %0d, expected %0d", group.count, count));
      if (group.row_first != (group.x == 0)) fail("group row_first");
      if (group.row_last != (group.x + count == level_w[group.level])) fail("group row_last");
      if (group.level_last != (group.row_last && group.row == level_h[group.level] - 1))
        fail("group level_last");
      if (group.height != HEIGHT_W'(level_h[group.level]) &&
          !(truncate != 0 && group.height == HEIGHT_W'((height + (1 << group.level) - 1) >> group.level)))
        fail("group height");
      if (group.i_slot != SLOT_W'((i_base_of[back_index][group.level] + group.row) % i_rows(
              group.level
          )))
        fail("group I slot");
    end
  end

  always @(negedge clk) begin
    if (rst_n && announced.size() > 8) fail("group announced more than eight groups ahead");
  end

  // datapath stand-in and checks at issue
  int unsigned issue_cycle_count;
  dof_issue_t  held_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update <= '0;
      issue_cycle_count <= 0;
    end else begin
      update_valid <= 1'b0;
      if (in_flight.size() != 0 && in_flight[0].due == cycle + 1) begin
        flight_t item;
        item = in_flight.pop_front();
        update_valid <= 1'b1;
        update <= item.update;
        in_flight_last[item.update.ctx] = item.last;
        if (item.last) begin
          finished[item.level][item.y][item.x] = 1'b1;
          row_finished[item.level][item.y]++;
          if (item.level > 0) begin
            shadow[item.level][item.y%SHADOW_ROWS][item.x] = int'(item.y);
          end
          while (done_prefix[item.level] < level_h[item.level] &&
                 row_finished[item.level][done_prefix[item.level]] == level_w[item.level]) begin
            done_prefix[item.level]++;
          end
        end
      end

      if (issue_valid) begin
        if (issue_first) begin
          dof_update_t answer;
          flight_t item;
          int unsigned level, x, y, k;
          int expected_x, expected_y;
          level = issue.level;
          x = issue.x;
          y = issue.y;
          k = issue.iteration;
          held_issue = issue;
          if (issue_cycle_count != 0 && issue_cycle_count != slot)
            fail($sformatf("slot of %0d cycles", issue_cycle_count));
          issue_cycle_count <= 1;
          if (!back_active) fail("issue outside a back frame");
          if (aborting && cycle > abort_cycle + 2) fail("issue after the abort");
          if (level >= levels || x >= level_w[level] || y >= level_h[level]) begin
            fail($sformatf("issue outside the level: level %0d x %0d y %0d", level, x, y));
          end else begin
            // iteration order and interleaving
            if (issued[level][y][x] + 1 != k)
              fail(
                  $sformatf(
                  "level %0d (%0d,%0d) iteration %0d after %0d", level, x, y, k, issued[level][y][x]
                  ));
            if (issue.last_iteration != (k == iterations)) fail("last_iteration flag");
            for (
                int unsigned other = x / GROUP_PIX * GROUP_PIX;
                other < x / GROUP_PIX * GROUP_PIX + GROUP_PIX && other < level_w[level];
                other++
            ) begin
              int unsigned want;
              want = (other < x) ? k : k - 1;
              if (issued[level][y][other] != want)
                fail($sformatf(
                     "interleave: level %0d row %0d pixel %0d has %0d, pixel %0d at %0d",
                     level,
                     y,
                     other,
                     issued[level][y][other],
                     x,
                     k
                     ));
            end
            if (x % GROUP_PIX == 0 && k == 1) begin
              if (announced.size() == 0) begin
                fail("group issued before it was announced");
              end else begin
                group_record_t record;
                record = announced.pop_front();
                if (record.level != level || record.row != y || record.x != x)
                  fail($sformatf(
                       "issued group %0d/%0d/%0d, announced %0d/%0d/%0d",
                       level,
                       y,
                       x,
                       record.level,
                       record.row,
                       record.x
                       ));
              end
              if (x == 0) begin
                if (level == 0) begin
                  rows_issued0++;
                  frame_issued0++;
                  if (rows_issued0 - credits_returned > POST_ROW_BUFFERS)
                    fail("level-0 row without a row buffer");
                end
              end
            end
            issued[level][y][x] = k;

            // rows present and not released
            begin
              int have_i, have_j, rel_i, rel_g, rel_j, vl;
              vl = v_rows(level);
              have_i = ring_diff(i_write_ptr[level], RING_W'(i_base_of[back_index][level]));
              have_j = ring_diff(j_resident_ptr[level], RING_W'(j_base_of[back_index][level]));
              rel_i = ring_diff(i_release_ptr[level], RING_W'(i_base_of[back_index][level]));
              rel_g = ring_diff(grad_release_ptr[level], RING_W'(i_base_of[back_index][level]));
              rel_j = ring_diff(j_release_ptr[level], RING_W'(j_base_of[back_index][level]));
              if (have_i <= clamp(y + half + 1, 0, level_h[level] - 1))
                fail($sformatf("level %0d row %0d issued with %0d I rows", level, y, have_i));
              if (have_j <= clamp(y + vl + half + 1, 0, level_h[level] - 1))
                fail($sformatf("level %0d row %0d issued with %0d J rows", level, y, have_j));
              if (rel_i > clamp(int'(y) - int'(half) - 1, 0, level_h[level]))
                fail($sformatf("level %0d row %0d issued after I row release %0d", level, y, rel_i
                     ));
              if (rel_g > clamp(int'(y) - int'(half), 0, level_h[level]))
                fail($sformatf("level %0d row %0d issued after Ix/Iy release %0d", level, y, rel_g
                     ));
              if (rel_j > clamp(int'(y) - vl - int'(half), 0, level_h[level]))
                fail($sformatf("level %0d row %0d issued after J release %0d", level, y, rel_j));
            end

            // coarse rows complete, still in the coarse store, and the guess exact
            if (level + 1 < levels) begin
              int y0, y1, x0, x1;
              y0 = y >> 1;
              y1 = clamp((y + 1) >> 1, 0, level_h[level+1] - 1);
              x0 = x >> 1;
              x1 = clamp((x + 1) >> 1, 0, level_w[level+1] - 1);
              if (row_finished[level+1][y0] != level_w[level+1] ||
                  row_finished[level+1][y1] != level_w[level+1])
                fail($sformatf(
                     "level %0d row %0d issued before coarse rows %0d,%0d", level, y, y0, y1));
              if (k == 1) begin
                if (shadow[level+1][y0%SHADOW_ROWS][x0] != y0 ||
                    shadow[level+1][y0%SHADOW_ROWS][x1] != y0 ||
                    shadow[level+1][y1%SHADOW_ROWS][x0] != y1 ||
                    shadow[level+1][y1%SHADOW_ROWS][x1] != y1)
                  fail($sformatf(
                       "coarse row of level %0d overwritten before level %0d row %0d",
                       level + 1,
                       level,
                       y
                       ));
              end
            end
            if (k == 1) begin
              expected_guess(level, x, y, expected_x, expected_y);
            end else begin
              expected_x = flow_x[level][y][x];
              expected_y = flow_y[level][y][x];
            end
            if (int'(issue.flow.x) != expected_x || int'(issue.flow.y) != expected_y)
              fail($sformatf(
                   "level %0d (%0d,%0d) iteration %0d flow %0d,%0d expected %0d,%0d",
                   level,
                   x,
                   y,
                   k,
                   issue.flow.x,
                   issue.flow.y,
                   expected_x,
                   expected_y
                   ));
            if (issue.reference_ok != back_frame.reference_ok) fail("reference_ok of the issue");
          end

          datapath(issue, answer);
          if (prior_case != "" && issue.last_iteration) case_answer(issue, answer);
          if (level < MAX_LEVELS && y < ROWS_MAX && x < COLUMNS_MAX) begin
            flow_x[level][y][x] = int'(answer.flow.x);
            flow_y[level][y][x] = int'(answer.flow.y);
            final_valid[level][y][x] = answer.valid;
          end
          item.due = cycle + slot - 1 + DATAPATH_LATENCY;
          if (!context_ready[issue.ctx]) fail("issue before the G side of its context");
          item.update = answer;
          item.level = level;
          item.x = x;
          item.y = y;
          item.last = issue.last_iteration;
          in_flight.push_back(item);
        end else begin
          issue_cycle_count <= issue_cycle_count + 1;
          if (issue.ctx != held_issue.ctx || issue.iteration != held_issue.iteration)
            fail("issue changed inside its slot");
        end

        // window row slots of this cycle
        for (int unsigned row = 0; row < WIN_READ_ROWS; row++) begin
          int target;
          int unsigned counter;
          int unsigned cycle_in_slot;
          cycle_in_slot = issue_first ? 0 : issue_cycle_count;
          if (cycle_in_slot * WARP_ROWS + row > 2 * half) continue;
          target = clamp(
            int'(issue.y) - int'(half) + int'(cycle_in_slot * WARP_ROWS + row),
            0,
            level_h[issue.level] - 1
          );
          counter = i_base_of[back_index][issue.level] + target;
          if (issue.i_slot[row] != SLOT_W'(counter % i_rows(issue.level)))
            fail($sformatf(
                 "I slot of window row %0d: %0d, expected %0d",
                 target,
                 issue.i_slot[row],
                 counter % i_rows(
                     issue.level
                 )
                 ));
          if (issue.grad_slot[row] != SLOT_W'(counter % GRAD_ROWS))
            fail($sformatf("Ix/Iy slot of window row %0d", target));
        end
        if (fill_allowed) fail("fill allowed during an issue");
      end else if (issue_cycle_count != 0) begin
        if (issue_cycle_count != slot) fail($sformatf("slot of %0d cycles", issue_cycle_count));
        issue_cycle_count <= 0;
      end
    end
  end

  // a maintenance cycle without issue after every 16 slots
  int unsigned busy_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run <= 0;
    end else if (issue_valid) begin
      busy_run <= busy_run + 1;
      if (busy_run + 1 > GROUP_PIX * slot)
        fail($sformatf("%0d issue cycles in a row", busy_run + 1));
    end else begin
      busy_run <= 0;
      if (!fill_allowed) fail("fill not allowed in a cycle without issue");
    end
  end

  // One abort, held for abort_hold cycles as the drain of the AXI master holds
  // it. It hits abort_after cycles into back frame abort_frame, or while the
  // frame after it is pending, or as the frame before it ends with it pending,
  // or abort_delay cycles after the last flow row of abort_frame is written,
  // which leaves that frame complete.
  always @(posedge clk) begin
    logic trigger;
    trigger = 1'b0;
    if (back_start) rows_written = 0;
    else if (flow_credit) rows_written++;
    since_written = (flow_credit || back_start) ? 0 : since_written + 1;
    if (rst_n && abort_frame >= 0 && !abort_applied) begin
      case (abort_when)
        0:
        trigger = back_active && int'(back_index) == abort_frame &&
            cycle == back_started + abort_after;
        1:
        trigger = back_active && int'(back_index) == abort_frame && back_pending && !back_end &&
            cycle > back_started + 16;
        2: trigger = back_end && int'(back_frame.frame) + 1 == abort_frame && back_pending;
        default: trigger = 1'b0;
      endcase
    end
    if (trigger) begin
      abort_applied <= 1'b1;
      abort_left <= abort_hold - 1;
      frame_abort <= 1'b1;
      if (abort_when < 2) aborting = 1'b1;
      $display("cycle %0d: abort in back frame %0d, pending %0b", cycle, back_frame.frame,
               back_pending);
      abort_cycle = cycle;
    end else if (abort_left != 0) begin
      abort_left <= abort_left - 1;
    end else begin
      frame_abort <= 1'b0;
    end
  end

  // The abort after the last flow row is set at the falling edge, so that
  // with abort_delay 0 the scheduler sees it with the row's completion.
  always @(negedge clk) begin
    if (rst_n && abort_frame >= 0 && !abort_applied && abort_when == 3 && back_active
        && int'(back_index) == abort_frame && !back_end
        && (abort_delay == 0 ? flow_credit && rows_written + 1 == level_h[0] :
            rows_written == level_h[0] && since_written + 1 == abort_delay)) begin
      abort_applied <= 1'b1;
      abort_left <= abort_hold - 1;
      frame_abort <= 1'b1;
      $display("cycle %0d: abort %0d cycles after the last flow row of back frame %0d", cycle,
               abort_delay, back_frame.frame);
      abort_cycle = cycle;
    end
  end

  // post stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_credit <= 1'b0;
      result_x <= 0;
      result_y <= 0;
      results_seen <= 0;
    end else begin
      flow_credit <= 1'b0;
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        void'(credit_due.pop_front());
        flow_credit <= 1'b1;
        credits_returned++;
      end
      if (back_start) begin
        result_x <= 0;
        result_y <= 0;
      end
      if (result_valid) begin
        results_seen <= results_seen + 1;
        results_frame++;
        if (result.line_end) begin
          frame_lines0++;
          if (result_y < ROWS_MAX) row_done_cycle[result_y] = cycle;
        end
        if (!finished[0][result_y][result_x]) begin
          fail($sformatf("result for (%0d,%0d) before its last update", result_x, result_y));
        end
        if (int'(result.flow.x) != flow_x[0][result_y][result_x] ||
            int'(result.flow.y) != flow_y[0][result_y][result_x])
          fail($sformatf(
               "result (%0d,%0d) flow %0d,%0d expected %0d,%0d",
               result_x,
               result_y,
               result.flow.x,
               result.flow.y,
               flow_x[0][result_y][result_x],
               flow_y[0][result_y][result_x]
               ));
        if (prior_case != "" && word_of(result) != case_words[back_index][result_y*level_w[0]+result_x])
          fail($sformatf(
               "frame %0d word (%0d,%0d) %08x expected %08x",
               back_index,
               result_x,
               result_y,
               word_of(result),
               case_words[back_index][result_y*level_w[0]+result_x]
               ));
        if (result.line_end != (result_x == level_w[0] - 1)) fail("result line_end");
        if (result.frame_end != (result_x == level_w[0] - 1 && result_y == level_h[0] - 1))
          fail("result frame_end");
        if (result_x == level_w[0] - 1) begin
          result_x <= 0;
          result_y <= (result_y == level_h[0] - 1) ? 0 : result_y + 1;
          credit_due.push_back(cycle + $urandom % buffer_delay);
        end else begin
          result_x <= result_x + 1;
        end
      end
    end
  end

  // Band stand-in for the prior map. After prior_start it reads the rows of
  // the back frame's own coarsest height from the other buffer, each after a
  // random latency and with random gaps between beats, and keeps at most
  // PRIOR_STORE_ROWS rows delivered and not released. With prior_overread set,
  // a cut frame reads up to that many rows of the map past its own height, as
  // the band does before it knows of the cut. Nothing is sent after the frame
  // end.
  localparam int unsigned PRIOR_ROW_BEATS_MAX = (COLUMNS_MAX + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_prior_active   <= 1'b0;
      band_prior_buffer   <= 1'b0;
      band_prior_rows     <= 0;
      band_prior_released <= 0;
      band_prior_height   <= 0;
      band_prior_beat     <= 0;
      band_prior_wait     <= 0;
      band_prior_sending  <= 1'b0;
      band_prior_starts   <= 0;
      prior_beat_valid    <= 1'b0;
      prior_beat          <= '0;
    end else begin
      int unsigned beats;
      beats = (level_w[levels-1] + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS;
      prior_beat_valid <= 1'b0;
      if (prior_release) begin
        if (!band_prior_active && !frame_abort) fail("prior row released with no prior read");
        else if (band_prior_released >= band_prior_rows) fail("prior row released before delivery");
        band_prior_released <= band_prior_released + 1;
      end
      if (prior_start) begin
        int unsigned rows;
        int unsigned whole;
        rows  = frame_h[back_index][levels-1];
        whole = level_size(height, levels - 1);
        if (rows < whole) rows = (rows + prior_overread < whole) ? rows + prior_overread : whole;
        band_prior_starts <= band_prior_starts + 1;
        if (!back_active || !prior_used[back_index])
          fail($sformatf("prior read started for frame %0d, which does not use the map", back_index));
        if (prior_buffer != !back_frame.buffer) fail("prior read from the frame's own buffer");
        if (prior_map_frame[prior_buffer] != int'(back_index) - 1 ||
            prior_map_rows[prior_buffer] < rows)
          fail($sformatf(
               "frame %0d reads a prior map of frame %0d with %0d rows written",
               back_index,
               prior_map_frame[prior_buffer],
               prior_map_rows[prior_buffer]
               ));
        band_prior_active   <= 1'b1;
        band_prior_buffer   <= prior_buffer;
        band_prior_rows     <= 0;
        band_prior_released <= 0;
        band_prior_height   <= rows;
        band_prior_beat     <= 0;
        band_prior_sending  <= 1'b0;
      end else if (frame_abort || back_end) begin
        band_prior_active  <= 1'b0;
        band_prior_sending <= 1'b0;
      end else if (band_prior_active && band_prior_sending) begin
        if (band_prior_wait != 0) begin
          band_prior_wait <= band_prior_wait - 1;
        end else if ($urandom % 4 != 0) begin
          prior_beat_valid <= 1'b1;
          prior_beat.last  <= band_prior_beat + 1 == beats;
          for (int unsigned word = 0; word < PRIOR_BEAT_WORDS; word++) begin
            int unsigned x;
            x = band_prior_beat * PRIOR_BEAT_WORDS + word;
            prior_beat.words[word] <= (x < level_w[levels-1]) ?
                prior_map[band_prior_buffer][band_prior_rows][x] : 32'hdead_0000 | x;
          end
          if (band_prior_beat + 1 == beats) begin
            band_prior_beat    <= 0;
            band_prior_sending <= 1'b0;
            band_prior_rows    <= band_prior_rows + 1;
          end else begin
            band_prior_beat <= band_prior_beat + 1;
          end
        end
      end else if (band_prior_active && band_prior_rows < band_prior_height &&
                   int'(band_prior_rows) - int'(band_prior_released) - (prior_release ? 1 : 0) <
                   int'(PRIOR_STORE_ROWS)) begin
        band_prior_sending <= 1'b1;
        band_prior_wait    <= $urandom % (prior_latency + 1);
      end
    end
  end

  // Post stand-in for the prior map. It checks each coarsest-level result,
  // writes the prior word into the buffer of the frame, returns the row's
  // credit after a random delay and its write response later still.
  typedef struct {
    longint unsigned due;
    int unsigned     frame;
  } prior_due_t;

  prior_due_t prior_credit_due[$];
  prior_due_t prior_done_due[$];
  int unsigned prior_rows_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_credit   <= 1'b0;
      prior_row_done <= 1'b0;
      prior_x        <= 0;
      prior_y        <= 0;
    end else begin
      prior_credit   <= 1'b0;
      prior_row_done <= 1'b0;
      if (prior_credit_due.size() != 0 && prior_credit_due[0].due <= cycle) begin
        prior_due_t item;
        item = prior_credit_due.pop_front();
        prior_credit <= 1'b1;
        prior_credits_returned++;
        item.due = cycle + 1 + $urandom % (prior_done_delay + 1);
        prior_done_due.push_back(item);
      end
      // write responses of an aborted frame are discarded in the drain
      if (prior_done_due.size() != 0 && prior_done_due[0].due <= cycle) begin
        prior_due_t item;
        item = prior_done_due.pop_front();
        if (back_active && item.frame == back_index && !aborting) begin
          int unsigned buffer;
          buffer = back_frame.buffer;
          prior_row_done <= 1'b1;
          frame_prior_done++;
          if (prior_map_frame[buffer] != int'(back_index)) fail("prior row response of no map");
          prior_map_rows[buffer]++;
        end
      end
      if (back_start) begin
        prior_x <= 0;
        prior_y <= 0;
      end
      if (prior_result_valid) begin
        int unsigned coarsest;
        int unsigned buffer;
        logic [31:0] expected;
        logic [31:0] packed_word;
        coarsest = levels - 1;
        buffer = back_frame.buffer;
        if (prior_enable == 0) fail("prior result with the prior map off");
        if (prior_x == 0 && prior_y == 0) begin
          prior_map_frame[buffer] = back_index;
          prior_map_rows[buffer] = 0;
        end
        frame_prior_results++;
        packed_word = prior_word_of(prior_result.valid, prior_result.flow.x, prior_result.flow.y);
        expected = (prior_case != "") ? case_prior[back_index][prior_y*level_w[coarsest]+prior_x] :
            prior_word_of(final_valid[coarsest][prior_y][prior_x], flow_x[coarsest][prior_y][prior_x],
                          flow_y[coarsest][prior_y][prior_x]);
        if (!finished[coarsest][prior_y][prior_x])
          fail($sformatf("prior result (%0d,%0d) before its last update", prior_x, prior_y));
        if (packed_word != expected)
          fail($sformatf(
               "frame %0d prior word (%0d,%0d) %08x expected %08x",
               back_index,
               prior_x,
               prior_y,
               packed_word,
               expected
               ));
        prior_map[buffer][prior_y][prior_x] = packed_word;
        if (prior_result.line_end != (prior_x == level_w[coarsest] - 1)) fail("prior result line_end");
        if (prior_result.frame_end != (prior_x == level_w[coarsest] - 1 &&
                                       prior_y == level_h[coarsest] - 1))
          fail("prior result frame_end");
        if (prior_x == level_w[coarsest] - 1) begin
          prior_due_t item;
          prior_x <= 0;
          prior_y <= prior_y + 1;
          frame_prior_lines++;
          item.frame = back_index;
          item.due = cycle + $urandom % (prior_credit_delay + 1) + prior_hold;
          prior_credit_due.push_back(item);
        end else begin
          prior_x <= prior_x + 1;
        end
      end
    end
  end

  // issue policy at every row grant
  always @(posedge clk) begin
    if (rst_n) begin
      logic [MAX_LEVELS-1:0] now;
      logic [MAX_LEVELS-1:0] early_now;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        now[level] = row_ready_now(level, rows_started_or_granted(level));
        early_now[level] = row_ready_now(level, rows_started_or_granted(level), POST_ROW_BUFFERS,
                                         1'b1);
      end
      for (int index = HISTORY - 1; index > 0; index--) begin
        ready_history[index] = ready_history[index-1];
        early_history[index] = early_history[index-1];
        next_history[index]  = next_history[index-1];
      end
      ready_history[0] = now;
      early_history[0] = early_now;
      for (int unsigned level = 0; level < MAX_LEVELS; level++)
      next_history[0][level] = rows_started_or_granted(level);

      if (dut.u_ready.grant) begin
        int unsigned chosen;
        int unsigned chosen_key;
        bit chosen_ready;
        chosen = dut.u_ready.pick;
        chosen_key = dut.u_ready.next_row[chosen] << chosen;
        chosen_ready = row_ready_now(chosen, dut.u_ready.next_row[chosen]);
        // a level-0 row may be taken up to two rows ahead of its flow row buffer
        // when no row is ready
        if (!row_ready_now(chosen, dut.u_ready.next_row[chosen], POST_ROW_BUFFERS, 1'b1) &&
            !(chosen == 0 && row_ready_now(0, dut.u_ready.next_row[0], POST_ROW_BUFFERS + 2, 1'b1)))
          fail($sformatf(
               "level %0d row %0d granted while not ready", chosen, dut.u_ready.next_row[chosen]));
        for (int unsigned level = 0; level < levels; level++) begin
          if (!chosen_ready && ready_history[HISTORY-1][level] &&
              next_history[HISTORY-1][level] == dut.u_ready.next_row[level])
            fail($sformatf(
                 "policy: granted level %0d row %0d early while level %0d row %0d was ready",
                 chosen,
                 dut.u_ready.next_row[chosen],
                 level,
                 next_history[HISTORY-1][level]
                 ));
        end
        for (int unsigned level = 0; level < levels; level++) begin
          int unsigned key;
          key = next_history[HISTORY-1][level] << level;
          if (level != chosen &&
              (chosen_ready ? ready_history[HISTORY-1][level] : early_history[HISTORY-1][level]) &&
              next_history[HISTORY-1][level] == dut.u_ready.next_row[level] &&
              (key < chosen_key || (key == chosen_key && level > chosen)))
            fail($sformatf(
                 "policy: granted level %0d row %0d while level %0d row %0d was ready",
                 chosen,
                 dut.u_ready.next_row[chosen],
                 level,
                 next_history[HISTORY-1][level]
                 ));
        end
        if (chosen == 0) begin
          granted0++;
          frame_grants0++;
        end
        if (chosen == levels - 1 && prior_enable != 0) begin
          prior_granted++;
          frame_prior_grants++;
        end
      end
    end
  end

  function automatic int unsigned rows_started_or_granted(int unsigned level);
    return dut.u_ready.next_row[level];
  endfunction

  // prior interlocks seen holding a pending coarsest row
  always @(posedge clk) begin
    if (rst_n && dut.cover_prior_buffer === 1'b1) prior_buffer_stalled <= 1'b1;
    if (rst_n && dut.cover_prior_rows === 1'b1) prior_rows_stalled <= 1'b1;
  end

  // release never passes the frame
  always @(posedge clk) begin
    if (rst_n && back_active && !aborting) begin
      // a finished level of I is released up to the oldest later frame not dropped
      int unsigned next;
      next = back_index + 1;
      while (reported.exists(int'(next)) && reported[int'(next)] == OUTCOME_DROPPED) next++;
      for (int unsigned level = 0; level < levels; level++) begin
        int rel_i, rel_j, limit, next_limit;
        rel_i = ring_diff(i_release_ptr[level], RING_W'(i_base_of[back_index][level]));
        rel_j = ring_diff(j_release_ptr[level], RING_W'(j_base_of[back_index][level]));
        next_limit = i_base_of[next][level] - i_base_of[back_index][level];
        limit = (done_prefix[level] == level_h[level]) ? next_limit :
            clamp(int'(done_prefix[level]) - int'(half) - 1, 0, level_h[level]);
        if (rel_i > limit) fail($sformatf("level %0d I release %0d past %0d", level, rel_i, limit));
        limit = (done_prefix[level] == level_h[level]) ? round8(level_h[level]) :
            clamp(int'(done_prefix[level]) - v_rows(level) - int'(half), 0, level_h[level]);
        if (rel_j > limit) fail($sformatf("level %0d J release %0d past %0d", level, rel_j, limit));
        if (ring_diff(i_release_ptr[level], i_saved_ptr[level]) > 0)
          fail("I row released before its pyramid write");
      end
    end
  end

  // back frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_active <= 1'b0;
      back_index  <= 0;
      backs_done  <= 0;
    end else begin
      if (back_start) begin
        if (back_active) fail("back frame start inside a frame");
        // every prior row buffer is free or on its way back from post
        if (32'(dut.u_ready.prior_credits) + prior_credit_due.size() + (prior_credit ? 1 : 0) !=
            PRIOR_ROW_BUFFERS)
          fail($sformatf(
               "frame %0d taken with %0d prior row buffers free and %0d due from post",
               back_frame.frame,
               dut.u_ready.prior_credits,
               prior_credit_due.size() + (prior_credit ? 1 : 0)
               ));
        back_started = cycle;
        back_index = back_frame.frame;
        frame_grants0 = 0;
        frame_lines0 = 0;
        frame_issued0 = 0;
        results_frame = 0;
        frame_prior_grants = 0;
        frame_prior_lines = 0;
        frame_prior_results = 0;
        frame_prior_done = 0;
        for (int unsigned level = 0; level < MAX_LEVELS; level++)
        level_h[level] = frame_h[back_index][level];
        back_active <= 1'b1;
        for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
          done_prefix[level] = 0;
          for (int unsigned y = 0; y < ROWS_MAX; y++) begin
            row_finished[level][y] = 0;
            for (int unsigned x = 0; x < COLUMNS_MAX; x++) begin
              issued[level][y][x]   = 0;
              finished[level][y][x] = 1'b0;
            end
          end
          for (int unsigned row = 0; row < SHADOW_ROWS; row++)
          for (int unsigned x = 0; x < COLUMNS_MAX; x++) shadow[level][row][x] = -1;
        end
      end
      if (back_end && !back_active) begin
        // a head aborted before it ran ends without a start
        if (!abort_since_end) fail("back frame end outside a frame");
        if (!back_aborted || back_outcome != OUTCOME_ABORTED)
          fail($sformatf("frame %0d ended unstarted as %s", back_frame.frame, back_outcome.name()));
        $display("cycle %0d: frame %0d aborted before it ran", cycle, back_frame.frame);
        unlaunched_seen++;
      end else if (back_end) begin
        longint unsigned expected;
        if (aborting) begin
          // unfinished level-0 rows give their buffers back with the abort
          if (!back_aborted || back_outcome != OUTCOME_ABORTED) fail("aborted frame outcome");
          granted0 -= frame_grants0 - frame_lines0;
          rows_issued0 -= frame_issued0 - frame_lines0;
          prior_granted -= frame_prior_grants - frame_prior_lines;
          announced.delete();
        end else begin
          if (back_aborted) fail("frame aborted");
          if (back_outcome != (level_h[0] != height ? OUTCOME_TRUNCATED :
                               !back_frame.reference_ok ? OUTCOME_NO_REFERENCE : OUTCOME_COMPLETE))
            fail($sformatf("outcome %s", back_outcome.name()));
          for (int unsigned level = 0; level < levels; level++)
          for (int unsigned y = 0; y < level_h[level]; y++)
          for (int unsigned x = 0; x < level_w[level]; x++) begin
            if (issued[level][y][x] != iterations)
              fail($sformatf(
                   "level %0d (%0d,%0d) issued %0d times", level, x, y, issued[level][y][x]));
            if (!finished[level][y][x])
              fail($sformatf("level %0d (%0d,%0d) never finished", level, x, y));
          end
          if (result_x != 0 || result_y != 0) fail("frame ended inside the result raster");
          expected = expected_line_cycles();
          // with every input present the frame costs its rows plus the wavefront fill
          if (rate_check != 0 && cycle - back_started > (height + 8) * expected)
            fail($sformatf("frame took %0d cycles, %0d per line", cycle - back_started, expected));
          if (line_cycles != expected)
            fail($sformatf("cycles per line %0d, expected %0d", line_cycles, expected));
          if (line_rate != 0) check_line_rate();
          if (results_frame != level_h[0] * level_w[0])
            fail($sformatf("%0d results in the frame", results_frame));
          if (prior_enable != 0) begin
            int unsigned coarsest;
            coarsest = levels - 1;
            if (frame_prior_results != level_h[coarsest] * level_w[coarsest] ||
                frame_prior_done != level_h[coarsest])
              fail($sformatf(
                   "frame %0d ended with %0d prior results and %0d prior rows written",
                   back_index,
                   frame_prior_results,
                   frame_prior_done
                   ));
            if (prior_used[back_index] && (band_prior_rows < level_h[coarsest] ||
                band_prior_rows > level_h[coarsest] + prior_overread ||
                band_prior_released != level_h[coarsest]))
              fail($sformatf(
                   "frame %0d ended with %0d prior rows read and %0d released",
                   back_index,
                   band_prior_rows,
                   band_prior_released
                   ));
          end
        end
        back_active <= 1'b0;
        aborting = 1'b0;
        backs_done <= backs_done + 1;
        $display("cycle %0d: back frame %0d done, %0d cycles per line", cycle, back_index,
                 line_cycles);
        if (back_index + 1 == frames) begin
          int unsigned starts;
          starts = 0;
          for (int unsigned frame = 0; frame < frames; frame++) begin
            if (prior_enable != 0 && prior_used[frame] && started_frames.exists(frame)) starts++;
          end
          if (band_prior_starts + (prior_start ? 1 : 0) != starts)
            fail($sformatf("%0d prior reads started, expected %0d", band_prior_starts, starts));
          if (prior_hold != 0 && !prior_buffer_stalled)
            fail("no coarsest row waited for a prior row buffer");
          if (drop_frame >= 0 && drops_seen != drop_count) fail($sformatf("%0d drops", drops_seen));
          if (abort_frame >= 0 && !abort_applied) fail("the abort never found its frame");
          for (int number = 0; number + 1 < int'(frames); number++)
          if (!reported.exists(number)) fail($sformatf("frame %0d never reported", number));
          $display("%0d frames reported, %0d aborted off the queue, %0d aborted unstarted",
                   reported.num(), queue_aborts, unlaunched_seen);
          if (prior_enable != 0)
            $display("%0d prior reads, waits seen: prior rows %0b, prior row buffers %0b",
                     band_prior_starts, prior_rows_stalled, prior_buffer_stalled);
          if (errors == 0) $display("PASS");
          else $fatal(1, "FAIL: %0d errors", errors);
          $finish;
        end
      end
    end
  end

  // Every frame is reported once. Drops are reported as they happen, every
  // other report in frame order, and a frame taken off the queue by the abort
  // is reported aborted after the head.
  always @(posedge clk) begin
    if (frame_abort) abort_since_end <= 1'b1;
    else if (back_end) abort_since_end <= 1'b0;
    if (rst_n && back_start) started_frames[int'(back_frame.frame)] = 1'b1;
    if (rst_n && back_end && !report_valid) fail("frame end without a report");
    if (rst_n && back_end && report_frame !== back_frame.frame) fail("report of another frame");
    if (rst_n && report_valid) begin
      int number;
      number = int'(report_frame);
      if (reported.exists(number)) fail($sformatf("frame %0d reported twice", number));
      reported[number] = report_outcome;
      if (report_prior !== (prior_enable != 0 && number < int'(FRAMES_MAX) && prior_used[number]))
        fail($sformatf("frame %0d reported with prior flag %0b", number, report_prior));
      if (report_outcome == OUTCOME_DROPPED) begin
        $display("cycle %0d: frame %0d dropped", cycle, number);
        if (!dropped(number)) fail($sformatf("frame %0d dropped", number));
        drops_seen++;
      end else begin
        if (number <= last_ordered)
          fail($sformatf("frame %0d reported after frame %0d", number, last_ordered));
        last_ordered = number;
        if (!back_end) begin
          $display("cycle %0d: frame %0d aborted off the queue", cycle, number);
          if (report_outcome != OUTCOME_ABORTED)
            fail($sformatf("frame %0d reported %s", number, report_outcome.name()));
          if (!abort_applied) fail($sformatf("frame %0d aborted with no abort", number));
          if (started_frames.exists(number))
            fail($sformatf("frame %0d aborted off the queue after it started", number));
          queue_aborts++;
        end
      end
    end
    // the band sees the drop one cycle after the start that caused it
    if (rst_n && frame_drop !== drop_expected)
      fail("drop without a start while a frame is pending");
    drop_expected <= rst_n && start_accept && dropping_next;
    if (rst_n && back_start && dropped(int'(back_frame.frame)))
      fail("the dropped frame reached the back end");
  end

endmodule
