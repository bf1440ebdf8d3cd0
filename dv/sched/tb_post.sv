`timescale 1ns / 1ps

module tb_post;
  import dof_pkg::*;

  localparam int unsigned FRAME_FIELDS = 6;
  localparam int unsigned MAX_FRAMES = 16;
  localparam int unsigned MAX_WORDS = 8192;
  localparam int unsigned NONE = 32'hFFFF_FFFF;
  // an abort after the last result lands before the last-row sweep ends
  localparam int unsigned FLUSH_ABORT_DELAY = 8;
  // cycles from a result to the word that it completes
  localparam int unsigned BYPASS_LATENCY = 2;
  localparam int unsigned MEDIAN_LATENCY = 7;
  localparam int unsigned MEDIAN_ROW_END_LATENCY = 9;
  // cycles from the frame's last word at the statistics to their done
  localparam int unsigned STATS_DONE_LATENCY = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned seed = 1;
  string case_path = "dv/tests/cases/post/median_20x6";
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  dof_cfg_t                         cfg;
  logic                             frame_abort;
  logic                             frame_buffer;
  logic                             result_valid;
  dof_result_t                      result;
  logic                             flow_credit;
  logic                             prior_result_valid;
  dof_result_t                      prior_result;
  logic                             prior_credit;
  logic                             flow_req_valid;
  logic                             flow_req_ready;
  dof_row_write_t                   flow_req;
  logic                             flow_beat_valid;
  logic                             flow_beat_ready;
  dof_beat_t                        flow_beat;
  logic                             stats_done;
  logic           [     31:0]       stats_count;
  logic           [TILES-1:0][31:0] stats_tiles;

  dof_post dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_abort       (frame_abort),
      .frame_written     (1'b0),
      .frame_buffer      (frame_buffer),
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

  // case files written by dv/sched/post_vectors.py from the model
  logic [31:0] header[3+FRAME_FIELDS*MAX_FRAMES];
  logic [47:0] inputs[MAX_WORDS];
  logic [31:0] words[MAX_WORDS];
  logic [31:0] stats[1+TILES];
  int unsigned width;
  int unsigned height;
  int unsigned frames;

  function automatic int unsigned field(int unsigned frame, int unsigned index);
    return header[3+FRAME_FIELDS*frame+index];
  endfunction

  // expected rows, in the order they are written
  typedef struct {
    logic [AXI_ADDR_W-1:0] address;
    int unsigned           row;
    logic [31:0]           words[$];
    longint unsigned       complete;
  } row_t;

  row_t expected[$];
  int unsigned credits = POST_ROW_BUFFERS;
  int unsigned rows_written = 0;
  int unsigned rows_expected = 0;
  int unsigned words_checked = 0;
  longint unsigned word_due[$];

  // prior map rows, driven from random results when prior_levels is set
  int unsigned prior_levels = 0;
  int unsigned prior_width = 0;
  int unsigned prior_abort = 0;
  int unsigned prior_dense = 0;
  int unsigned stall_frame = NONE;
  int unsigned stall_cycles = 0;
  int unsigned stall_prior = 0;
  int unsigned hold_last = 0;
  row_t expected_prior[$];
  row_t prior_open;
  int unsigned prior_credits = PRIOR_ROW_BUFFERS;
  int unsigned prior_credits_returned = 0;
  int unsigned prior_rows_written = 0;
  int unsigned prior_rows_dropped = 0;
  int unsigned prior_rows_sent = 0;
  int unsigned prior_words_checked = 0;
  int unsigned prior_rows_total = 0;
  int unsigned prior_frames = 0;
  int unsigned prior_stalls = 0;
  int unsigned prior_holds = 0;
  int unsigned prior_aborts_queued = 0;
  logic prior_stop = 1'b0;
  logic prior_busy = 1'b0;
  logic prior_go = 1'b0;
  logic [AXI_ADDR_W-1:0] prior_origin;
  logic [PITCH_W-1:0] prior_pitch;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2_000_000) $fatal(1, "watchdog: %0d rows written", rows_written);
    if (rst_n && flow_credit) begin
      if (credits == POST_ROW_BUFFERS) fail("credit beyond the flow row buffers");
      credits++;
    end
  end

  // Every word reaches the row assembly a fixed number of cycles after the
  // result that completes its window. Words of the last-row sweep have no
  // such result and come after the others of their frame.
  always @(posedge clk) begin
    if (rst_n && dut.median_valid) begin
      if (word_due.size() != 0) begin
        if (word_due[0] != cycle)
          fail($sformatf("word due at cycle %0d came at %0d", word_due[0], cycle));
        void'(word_due.pop_front());
      end
    end
  end

  // random prior result of the coarsest level, within its clamps
  function automatic dof_result_t prior_sample(int unsigned x, int unsigned y, int unsigned rows);
    dof_result_t sample;
    int clamp_x;
    int clamp_y;
    int flow_x;
    int flow_y;
    clamp_x = (127 * 64) >> (prior_levels - 1);
    clamp_y = (V_RANGE * 64) >> (prior_levels - 1);
    case ($urandom % 8)
      0: flow_x = clamp_x;
      1: flow_x = -clamp_x;
      default: flow_x = int'($urandom % (2 * clamp_x + 1)) - clamp_x;
    endcase
    case ($urandom % 8)
      0: flow_y = clamp_y;
      1: flow_y = -clamp_y;
      default: flow_y = int'($urandom % (2 * clamp_y + 1)) - clamp_y;
    endcase
    sample           = '0;
    sample.flow.x    = FLOW_X_W'(flow_x);
    sample.flow.y    = FLOW_Y_W'(flow_y);
    sample.valid     = ($urandom % 4) != 0;
    sample.conf      = CONF_W'($urandom);
    sample.line_end  = x == prior_width - 1;
    sample.frame_end = x == prior_width - 1 && y == rows - 1;
    return sample;
  endfunction

  // prior word of a result: both components in 16 bits, zero when invalid
  function automatic logic [31:0] prior_expected(dof_result_t sample);
    logic [FLOW_X_W-1:0] bits_x;
    logic [FLOW_Y_W-1:0] bits_y;
    int flow_x;
    int flow_y;
    if (!sample.valid) return 32'h0;
    bits_x = sample.flow.x;
    bits_y = sample.flow.y;
    flow_x = int'(bits_x) - (bits_x[FLOW_X_W-1] ? (1 << FLOW_X_W) : 0);
    flow_y = int'(bits_y) - (bits_y[FLOW_Y_W-1] ? (1 << FLOW_Y_W) : 0);
    return {16'(flow_y), 16'(flow_x)};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] prior_address(int unsigned y);
    return prior_origin + AXI_ADDR_W'(y) * AXI_ADDR_W'(prior_pitch);
  endfunction

  task automatic prior_row_start(int unsigned y);
    prior_open.words.delete();
    prior_open.address = prior_address(y);
    prior_open.row = y;
  endtask

  task automatic prior_row_end();
    prior_open.complete = cycle;
    expected_prior.push_back(prior_open);
    prior_rows_sent++;
  endtask

  task automatic send(int unsigned index, int unsigned x, int unsigned y, int unsigned rows,
                      logic median);
    logic [47:0] value;
    value = inputs[index];
    @(posedge clk);
    result_valid <= 1'b1;
    result.flow.x <= FLOW_X_W'(signed'(value[15:0]));
    result.flow.y <= FLOW_Y_W'(signed'(value[31:16]));
    result.conf <= value[39:32];
    result.valid <= value[40];
    result.line_end <= x == width - 1;
    result.frame_end <= x == width - 1 && y == rows - 1;
    // at one level the prior stream is the level-0 stream itself
    if (prior_levels == 1) begin
      dof_result_t sample;
      sample = prior_sample(x, y, rows);
      prior_result_valid <= 1'b1;
      prior_result <= sample;
      prior_open.words.push_back(prior_expected(sample));
    end
    if (!median) begin
      word_due.push_back(cycle + 1 + BYPASS_LATENCY);
    end else if (y > 0) begin
      if (x > 0) word_due.push_back(cycle + 1 + MEDIAN_LATENCY);
      if (x == width - 1) word_due.push_back(cycle + 1 + MEDIAN_ROW_END_LATENCY);
    end
    @(posedge clk);
    result_valid <= 1'b0;
    if (prior_levels == 1) begin
      prior_result_valid <= 1'b0;
      if (x == width - 1) prior_row_end();
    end
    repeat ($urandom % 3) @(posedge clk);
  endtask

  // Coarsest-level rows run ahead of level 0, each on a prior credit, until
  // the map is sent or an abort stops them. The credit of a row cut short is
  // restored here, as the scheduler does.
  task automatic send_prior(int unsigned rows, logic wait_go);
    prior_busy = 1'b1;
    if (wait_go) while (!prior_go && !prior_stop) @(posedge clk);
    for (int unsigned y = 0; y < rows && !prior_stop; y++) begin
      logic held;
      held = 1'b0;
      while (prior_credits == 0 && !prior_stop) @(posedge clk);
      if (prior_stop) break;
      prior_credits--;
      prior_row_start(y);
      for (int unsigned x = 0; x < prior_width; x++) begin
        dof_result_t sample;
        if (prior_stop) break;
        sample = prior_sample(x, y, rows);
        @(posedge clk);
        prior_result_valid <= 1'b1;
        prior_result <= sample;
        prior_open.words.push_back(prior_expected(sample));
        held = 1'b1;
        // with prior_dense set the results of a row come in consecutive cycles
        if (prior_dense == 0 || x == prior_width - 1) begin
          @(posedge clk);
          prior_result_valid <= 1'b0;
          held = 1'b0;
        end
        if (x == prior_width - 1) prior_row_end();
        else if (prior_dense == 0) repeat ($urandom % 3) @(posedge clk);
      end
      if (held) begin
        @(posedge clk);
        prior_result_valid <= 1'b0;
      end
      if (prior_open.words.size() != prior_width) prior_credits++;
    end
    prior_busy = 1'b0;
  endtask

  task automatic check_stats(int unsigned frame);
    if (stats_count != stats[0])
      fail($sformatf("frame %0d valid count %0d, expected %0d", frame, stats_count, stats[0]));
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (stats_tiles[tile] != stats[1+tile])
        fail(
            $sformatf(
            "frame %0d tile %0d mean %h, expected %h", frame, tile, stats_tiles[tile], stats[1+tile]
            ));
    end
  endtask

  // The statistics are measured at their own input, because with the median
  // the last word comes from the sweep and not from a result.
  longint unsigned last_word_cycle = 0;
  logic stats_waiting = 1'b0;
  int unsigned stats_frames = 0;
  longint unsigned stats_latency_max = 0;

  always @(posedge clk) begin
    if (dut.u_stats.flush) begin
      stats_waiting <= 1'b0;
    end else if (dut.u_stats.word_valid && dut.u_stats.frame_end) begin
      last_word_cycle <= cycle;
      stats_waiting   <= 1'b1;
    end else if (stats_waiting && stats_done) begin
      stats_waiting <= 1'b0;
      if (width >= 16 && height >= 8) begin
        stats_frames++;
        if (cycle - last_word_cycle > stats_latency_max)
          stats_latency_max = cycle - last_word_cycle;
        if (cycle - last_word_cycle > STATS_DONE_LATENCY)
          fail($sformatf(
               "statistics done %0d cycles after the last word, bound %0d",
               cycle - last_word_cycle,
               STATS_DONE_LATENCY
               ));
      end
    end
  end

  // results in raster order, one row per credit, as the scheduler sends them
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", case_path));
    void'($value$plusargs("prior_levels=%d", prior_levels));
    void'($value$plusargs("prior_abort=%d", prior_abort));
    void'($value$plusargs("prior_dense=%d", prior_dense));
    void'($value$plusargs("stall_frame=%d", stall_frame));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("stall_prior=%d", stall_prior));
    void'($value$plusargs("hold_last=%d", hold_last));
    void'($urandom(seed));
    $readmemh({case_path, "/case.hex"}, header);
    width  = header[0];
    height = header[1];
    frames = header[2];
    $display("post test: %s, %0dx%0d, %0d frames, seed %0d", case_path, width, height, frames,
             seed);
    if (prior_levels != 0) begin
      prior_width = level_size(width, prior_levels - 1);
      $display("prior map at L=%0d, %0d words a row", prior_levels, prior_width);
      if (prior_levels > MAX_LEVELS || prior_width > PRIOR_MAX_WIDTH)
        $fatal(1, "prior map wider than the build holds");
    end
    cfg                = '0;
    frame_abort        = 1'b0;
    frame_buffer       = 1'b0;
    result_valid       = 1'b0;
    result             = '0;
    prior_result_valid = 1'b0;
    prior_result       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned frame = 0; frame < frames; frame++) begin
      int unsigned rows;
      logic median;
      int unsigned abort_row;
      int unsigned abort_column;
      int unsigned abort_cycles;
      int unsigned written;
      int unsigned sent;
      int unsigned total;
      int unsigned prior_rows;
      logic prior_late;
      logic [AXI_ADDR_W-1:0] base;
      logic [PITCH_W-1:0] pitch;

      rows         = field(frame, 0);
      median       = field(frame, 1) != 0;
      abort_row    = field(frame, 2);
      abort_column = field(frame, 3);
      abort_cycles = field(frame, 4);
      written      = field(frame, 5);
      total        = (abort_row == NONE) ? width * rows : width * abort_row + abort_column;
      $readmemh($sformatf("%s/results%0d.hex", case_path, frame), inputs, 0, total - 1);
      if (written != 0)
        $readmemh($sformatf("%s/words%0d.hex", case_path, frame), words, 0, width * written - 1);
      $readmemh($sformatf("%s/stats%0d.hex", case_path, frame), stats);

      base           = AXI_ADDR_W'(64'h10_0000 * (frame + 1) + 64 * ($urandom % 16));
      pitch          = PITCH_W'((width * 4 + 63) / 64 * 64 + 64 * (frame % 3));
      cfg.width      = WIDTH_W'(width);
      cfg.height     = HEIGHT_W'(height);
      cfg.median_en  = median;
      cfg.flow_base  = base;
      cfg.flow_pitch = pitch;
      for (int unsigned y = 0; y < written; y++) begin
        row_t row;
        row.words.delete();
        row.address = base + AXI_ADDR_W'(y) * AXI_ADDR_W'(pitch);
        row.row = y;
        for (int unsigned x = 0; x < width; x++) row.words.push_back(words[y*width+x]);
        expected.push_back(row);
      end
      rows_expected += written;

      // prior map of the frame in its own buffer, with bases and offsets that
      // carry across the halves of the address
      prior_rows = 0;
      prior_late = 1'b0;
      if (prior_levels != 0) begin
        prior_rows = level_size(rows, prior_levels - 1);
        prior_late = prior_abort != 0 && abort_row != NONE;
        frame_buffer = frame[0];
        cfg.prior_enable = 1'b1;
        cfg.levels = LEVELS_W'(prior_levels);
        cfg.pyr_base[0] = AXI_ADDR_W'({$urandom, $urandom} & 64'hFF_FFFF_FFC0);
        cfg.pyr_base[1] = AXI_ADDR_W'({$urandom, $urandom} & 64'hFF_FFFF_FFC0);
        cfg.prior_offset = (frame % 2 == 0) ? 32'hFFFF_FF00 - 32'($urandom % 4096) * 64 :
            32'($urandom) & 32'hFFFF_FFC0;
        cfg.prior_pitch = PITCH_W'((prior_width * 4 + 63) / 64 * 64 + 64 * ($urandom % 4));
        prior_origin = cfg.pyr_base[frame_buffer] + AXI_ADDR_W'(cfg.prior_offset);
        prior_pitch = cfg.prior_pitch;
        prior_stop = 1'b0;
        prior_go = 1'b0;
        prior_frames++;
        prior_rows_total += prior_rows;
        repeat (2) @(posedge clk);
      end

      fork
        if (prior_levels > 1) send_prior(prior_rows, prior_late);
        begin
          sent = 0;
          for (int unsigned y = 0; y < rows && sent < total; y++) begin
            while (credits == 0 || (prior_levels == 1 && prior_credits == 0)) @(posedge clk);
            credits--;
            if (prior_levels == 1) begin
              prior_credits--;
              prior_row_start(y);
            end
            for (int unsigned x = 0; x < width && sent < total; x++) begin
              send(sent, x, y, rows, median);
              sent++;
            end
          end

          if (abort_row != NONE) begin
            // the scheduler restores the credits of a row that it did not finish
            if (abort_column != 0) begin
              credits++;
              if (prior_levels == 1) prior_credits++;
            end
            // hold the write port while the map arrives, so that prior rows are
            // queued when the abort comes
            if (prior_late) begin
              prior_go = 1'b1;
              while (prior_busy && prior_credits != 0) @(posedge clk);
              repeat (10) @(posedge clk);
              if (expected_prior.size() != 0) prior_aborts_queued++;
              else fail($sformatf("frame %0d: no prior row queued at the abort", frame));
            end
            prior_stop = 1'b1;
            while (prior_busy) @(posedge clk);
            if (abort_row == rows) repeat (FLUSH_ABORT_DELAY) @(posedge clk);
            frame_abort <= 1'b1;
            repeat (abort_cycles) @(posedge clk);
            frame_abort <= 1'b0;
            repeat (20) @(posedge clk);
            while (rows_written != rows_expected || expected_prior.size() != 0) @(posedge clk);
            // words of the dropped rows never reach the row assembly
            word_due.delete();
          end
        end
      join

      if (abort_row == NONE) begin
        // the next frame starts once every row is written and the statistics are done
        while (rows_written != rows_expected || expected_prior.size() != 0) @(posedge clk);
        while (!stats_done) @(posedge clk);
        // tile columns and rows step by one at most, which holds from a width of
        // 16 and a height of 8, the smallest accepted frame
        if (width >= 16 && height >= 8) check_stats(frame);
        else $display("frame %0d: statistics not checked below 16x8", frame);
        if (word_due.size() != 0)
          fail($sformatf("frame %0d: %0d words missing", frame, word_due.size()));
      end
      repeat (3 + $urandom % 8) @(posedge clk);
    end

    repeat (20) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d rows not written", expected.size()));
    if (credits != POST_ROW_BUFFERS) fail($sformatf("%0d credits at the end", credits));
    $display("%0d rows and %0d words written and checked", rows_written, words_checked);
    if (stats_frames != 0)
      $display("statistics done at most %0d cycles after the last word in %0d frames",
               stats_latency_max, stats_frames);
    if (prior_levels != 0) begin
      if (prior_credits != PRIOR_ROW_BUFFERS)
        fail($sformatf("%0d prior credits at the end", prior_credits));
      if (prior_credits_returned != prior_rows_written + prior_rows_dropped)
        fail($sformatf(
             "%0d prior credits returned for %0d rows written and %0d dropped",
             prior_credits_returned,
             prior_rows_written,
             prior_rows_dropped
             ));
      if (stall_frame != NONE && prior_stalls == 0)
        fail($sformatf("no stall with the %0s buffers full", stall_prior != 0 ? "flow" : "prior"));
      if (hold_last != 0 && prior_holds == 0) fail("no last prior beat held");
      $display("%0d prior rows and %0d prior words written and checked, %0d rows dropped",
               prior_rows_written, prior_words_checked, prior_rows_dropped);
      $display(
          "%0d frames with a map of %0d rows in all, %0d stalls, %0d held last beats, %0d aborts with prior rows queued",
          prior_frames, prior_rows_total, prior_stalls, prior_holds, prior_aborts_queued);
    end
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  // flow write client stand-in
  logic requested = 1'b0;
  logic requested_prior = 1'b0;
  int unsigned beat_count = 0;
  logic req_offer;
  logic beat_offer;
  int unsigned stall_left = 0;
  int unsigned held_cycles = 0;
  logic hold_pending = 1'b0;
  logic stall_done = 1'b0;
  logic stalled_full = 1'b0;
  logic last_prior = 1'b0;
  longint unsigned last_row_end = 0;
  logic holding;
  logic port_hold = 1'b0;
  logic stall_active = 1'b0;
  logic hold_armed = 1'b0;

  // The last beat of a prior row can be held for hold_last cycles, and a
  // stall of stall_cycles blocks both channels in the middle of a flow row,
  // or of a prior row with stall_prior set. The readies follow registered
  // copies of these states, so that they never change in the cycle of an edge.
  assign holding = hold_armed && flow_beat_valid && flow_beat.last;

  always @(posedge clk) port_hold <= prior_go && !prior_stop;

  // While frame_abort is high the stand-in takes and drops every request and
  // beat, as the master does while it is halted. Rows of the aborted frame
  // that are not complete by then are never written.
  assign flow_req_ready  = frame_abort || (req_offer && !stall_active && !port_hold);
  assign flow_beat_ready = frame_abort || (beat_offer && !stall_active && !holding);

  // prior credits, each only after the last beat of a row is taken or the row
  // is dropped
  always @(posedge clk) begin
    if (rst_n && prior_credit) begin
      if (prior_credits == PRIOR_ROW_BUFFERS) fail("credit beyond the prior row buffers");
      else prior_credits++;
      prior_credits_returned++;
      if (prior_credits_returned > prior_rows_written + prior_rows_dropped)
        fail($sformatf(
             "prior credit %0d before the last beat of its row was taken (%0d written, %0d dropped)",
             prior_credits_returned,
             prior_rows_written,
             prior_rows_dropped
             ));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_offer  <= 1'b0;
      beat_offer <= 1'b0;
    end else if (frame_abort) begin
      req_offer  <= ($urandom % 3) == 0;
      beat_offer <= ($urandom % 4) != 0;
      rows_expected -= expected.size();
      expected.delete();
      prior_rows_dropped += expected_prior.size();
      expected_prior.delete();
      requested = 1'b0;
      hold_pending = 1'b0;
    end else begin
      req_offer  <= ($urandom % 3) == 0;
      beat_offer <= ($urandom % 4) != 0;

      // Stall in the middle of a row while the other kind is still arriving.
      // Behind a prior row the flow rows fill their buffers once the stand-in
      // of the scheduler has no flow credit left.
      if (stall_left != 0) begin
        stall_left--;
        if (stall_prior != 0 ? credits == 0 : expected_prior.size() >= PRIOR_ROW_BUFFERS)
          stalled_full = 1'b1;
        if (stall_left == 0) begin
          if (stalled_full) prior_stalls++;
          $display("stall of %0d cycles ends at cycle %0d, %0s buffers %0s", stall_cycles, cycle,
                   stall_prior != 0 ? "flow" : "prior", stalled_full ? "filled" : "not filled");
        end
      end else if (!stall_done && stall_cycles != 0 && requested &&
                   requested_prior == (stall_prior != 0) &&
                   beat_count != 0 && prior_busy) begin
        int unsigned frame_now;
        frame_now = prior_frames - 1;
        if (frame_now == stall_frame) begin
          stall_left   = stall_cycles;
          stall_done   = 1'b1;
          stalled_full = 1'b0;
          $display("stall at cycle %0d, %0s row %0d beat %0d, %0d prior rows sent", cycle,
                   requested_prior ? "prior" : "flow",
                   requested_prior ? expected_prior[0].row : expected[0].row, beat_count,
                   prior_rows_sent);
        end
      end

      if (holding) begin
        held_cycles++;
        if (held_cycles >= hold_last) begin
          hold_pending = 1'b0;
          prior_holds++;
        end
      end

      if (flow_req_valid && flow_req_ready) begin
        if (requested) fail("second request before the beats of a row");
        if (flow_req.level != '0) fail("row level");
        if (flow_req.prior) begin
          if (expected_prior.size() == 0) begin
            fail("prior request without a row");
          end else begin
            if (flow_req.addr != expected_prior[0].address)
              fail($sformatf(
                   "prior row address %h, expected %h", flow_req.addr, expected_prior[0].address));
            if (flow_req.row != Y_W'(expected_prior[0].row))
              fail($sformatf(
                   "prior row number %0d, expected %0d", flow_req.row, expected_prior[0].row));
          end
          if (flow_req.bytes != ROW_BYTES_W'(4 * prior_width)) fail("prior row bytes");
        end else begin
          if (expected.size() == 0) begin
            fail("request without a row");
          end else begin
            if (flow_req.addr != expected[0].address)
              fail($sformatf("row address %h, expected %h", flow_req.addr, expected[0].address));
            if (flow_req.row != Y_W'(expected[0].row))
              fail($sformatf("row number %0d, expected %0d", flow_req.row, expected[0].row));
          end
          if (flow_req.bytes != ROW_BYTES_W'(4 * width)) fail("row bytes");
          // after a flow row, a prior row that waited for the port goes first
          if (!last_prior && expected_prior.size() != 0 &&
              expected_prior[0].complete + 8 < last_row_end)
            fail($sformatf(
                 "prior row %0d, complete at cycle %0d, passed over by a second flow row",
                 expected_prior[0].row,
                 expected_prior[0].complete
                 ));
        end
        requested = 1'b1;
        requested_prior = flow_req.prior;
        last_prior = flow_req.prior;
        beat_count = 0;
        hold_pending = flow_req.prior && hold_last != 0;
        held_cycles = 0;
      end

      if (flow_beat_valid && flow_beat_ready) begin
        int unsigned beats;
        int unsigned row_width;
        row_width = requested_prior ? prior_width : width;
        beats = (row_width + 3) / 4;
        if (!requested) fail("beat before its row request");
        if (requested_prior ? expected_prior.size() == 0 : expected.size() == 0) begin
          fail("beat without a row");
        end else begin
          for (int unsigned lane = 0; lane < 4; lane++) begin
            int unsigned x;
            logic [31:0] word;
            x = beat_count * 4 + lane;
            if (x < row_width) begin
              word = requested_prior ? expected_prior[0].words[x] : expected[0].words[x];
              if (requested_prior) prior_words_checked++;
              else words_checked++;
              if (flow_beat.data[32*lane+:32] != word)
                fail($sformatf(
                     "%s row %0d word %0d: %h, expected %h",
                     requested_prior ? "prior" : "flow",
                     requested_prior ? expected_prior[0].row : expected[0].row,
                     x,
                     flow_beat.data[32*lane+:32],
                     word
                     ));
            end
          end
        end
        if (flow_beat.last != (beat_count + 1 == beats)) fail("beat last flag");
        beat_count++;
        if (flow_beat.last) begin
          if (requested_prior) begin
            if (expected_prior.size() != 0) void'(expected_prior.pop_front());
            prior_rows_written++;
          end else begin
            if (expected.size() != 0) void'(expected.pop_front());
            rows_written++;
          end
          requested = 1'b0;
          last_row_end = cycle;
        end
      end
    end
    stall_active <= rst_n && stall_left != 0;
    hold_armed   <= rst_n && hold_pending;
  end

endmodule
