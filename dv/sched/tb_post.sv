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
  logic                             result_valid;
  dof_result_t                      result;
  logic                             flow_credit;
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
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .frame_abort    (frame_abort),
      .frame_end      (1'b0),
      .frame_aborted  (1'b0),
      .frame_written  (1'b0),
      .result_valid   (result_valid),
      .result         (result),
      .flow_credit    (flow_credit),
      .frame_buffer      (1'b0),
      .prior_result_valid(1'b0),
      .prior_result      ('0),
      .prior_credit      (),
      .flow_req_valid (flow_req_valid),
      .flow_req_ready (flow_req_ready),
      .flow_req       (flow_req),
      .flow_beat_valid(flow_beat_valid),
      .flow_beat_ready(flow_beat_ready),
      .flow_beat      (flow_beat),
      .stats_done     (stats_done),
      .stats_valid    (),
      .stats_count    (stats_count),
      .stats_tiles    (stats_tiles)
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
  } row_t;

  row_t expected[$];
  int unsigned credits = POST_ROW_BUFFERS;
  int unsigned rows_written = 0;
  int unsigned rows_expected = 0;
  int unsigned words_checked = 0;
  longint unsigned word_due[$];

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
    if (!median) begin
      word_due.push_back(cycle + 1 + BYPASS_LATENCY);
    end else if (y > 0) begin
      if (x > 0) word_due.push_back(cycle + 1 + MEDIAN_LATENCY);
      if (x == width - 1) word_due.push_back(cycle + 1 + MEDIAN_ROW_END_LATENCY);
    end
    @(posedge clk);
    result_valid <= 1'b0;
    repeat ($urandom % 3) @(posedge clk);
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

  // results in raster order, one row per credit, as the scheduler sends them
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", case_path));
    void'($urandom(seed));
    $readmemh({case_path, "/case.hex"}, header);
    width  = header[0];
    height = header[1];
    frames = header[2];
    $display("post test: %s, %0dx%0d, %0d frames, seed %0d", case_path, width, height, frames,
             seed);
    cfg          = '0;
    frame_abort  = 1'b0;
    result_valid = 1'b0;
    result       = '0;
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

      sent = 0;
      for (int unsigned y = 0; y < rows && sent < total; y++) begin
        while (credits == 0) @(posedge clk);
        credits--;
        for (int unsigned x = 0; x < width && sent < total; x++) begin
          send(sent, x, y, rows, median);
          sent++;
        end
      end

      if (abort_row != NONE) begin
        // the scheduler restores the credit of a row that it did not finish
        if (abort_column != 0) credits++;
        if (abort_row == rows) repeat (FLUSH_ABORT_DELAY) @(posedge clk);
        frame_abort <= 1'b1;
        repeat (abort_cycles) @(posedge clk);
        frame_abort <= 1'b0;
        repeat (20) @(posedge clk);
        while (rows_written != rows_expected) @(posedge clk);
        // words of the dropped rows never reach the row assembly
        word_due.delete();
      end else begin
        // the next frame starts once every row is written and the statistics are done
        while (rows_written != rows_expected) @(posedge clk);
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
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  // flow write client stand-in
  logic requested = 1'b0;
  int unsigned beat_count = 0;
  logic req_offer;
  logic beat_offer;

  // While frame_abort is high the stand-in takes and drops every request and
  // beat, as the master does while it is halted. Rows of the aborted frame
  // that are not complete by then are never written.
  assign flow_req_ready  = frame_abort || req_offer;
  assign flow_beat_ready = frame_abort || beat_offer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_offer  <= 1'b0;
      beat_offer <= 1'b0;
    end else if (frame_abort) begin
      req_offer  <= ($urandom % 3) == 0;
      beat_offer <= ($urandom % 4) != 0;
      rows_expected -= expected.size();
      expected.delete();
      requested = 1'b0;
    end else begin
      req_offer  <= ($urandom % 3) == 0;
      beat_offer <= ($urandom % 4) != 0;
      if (flow_req_valid && flow_req_ready) begin
        if (requested) fail("second request before the beats of a row");
        if (expected.size() == 0) begin
          fail("request without a row");
        end else begin
          if (flow_req.addr != expected[0].address)
            fail($sformatf("row address %h, expected %h", flow_req.addr, expected[0].address));
          if (flow_req.row != Y_W'(expected[0].row))
            fail($sformatf("row number %0d, expected %0d", flow_req.row, expected[0].row));
        end
        if (flow_req.bytes != ROW_BYTES_W'(4 * width)) fail("row bytes");
        if (flow_req.level != '0) fail("row level");
        requested  = 1'b1;
        beat_count = 0;
      end
      if (flow_beat_valid && flow_beat_ready) begin
        int unsigned beats;
        beats = (width + 3) / 4;
        if (!requested) fail("beat before its row request");
        if (expected.size() == 0) begin
          fail("beat without a row");
        end else begin
          for (int unsigned lane = 0; lane < 4; lane++) begin
            int unsigned x;
            x = beat_count * 4 + lane;
            if (x < width) words_checked++;
            if (x < width && flow_beat.data[32*lane+:32] != expected[0].words[x])
              fail($sformatf(
                   "row %0d word %0d: %h, expected %h",
                   expected[0].row,
                   x,
                   flow_beat.data[32*lane+:32],
                   expected[0].words[x]
                   ));
          end
        end
        if (flow_beat.last != (beat_count + 1 == beats)) fail("beat last flag");
        beat_count++;
        if (flow_beat.last) begin
          if (expected.size() != 0) void'(expected.pop_front());
          requested = 1'b0;
          rows_written++;
        end
      end
    end
  end

endmodule
