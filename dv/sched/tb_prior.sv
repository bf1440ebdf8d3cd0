`timescale 1ns / 1ps

module tb_prior;
  import dof_pkg::*;

  // cycles from the prepare to the first guess with no beat in between, and
  // from the first guess of a row's last group to the release of the row
  // beyond its pixel count
  localparam int unsigned GUESS_LATENCY = 11;
  localparam int unsigned RELEASE_DELAY = 0;
  localparam int unsigned BUFFERS = 4;
  localparam longint unsigned WATCHDOG = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned seed = 1;
  int unsigned width = 160;
  int unsigned height = 96;
  int unsigned levels_cfg = 3;
  int unsigned beat_gap = 30;
  int unsigned row_wait = 10;
  int unsigned outside = 6;
  int unsigned early = 40;
  string map_file = "";
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // design under test
  logic                                                 frame_start;
  logic                                                 flush;
  logic            [  LEVELS_W-1:0]                     levels;
  logic            [MAX_LEVELS-1:0][       WIDTH_W-1:0] level_widths;
  logic            [MAX_LEVELS-1:0][      HEIGHT_W-1:0] level_heights;
  logic                                                 prepare_valid;
  logic            [           1:0]                     prepare_buffer;
  dof_group_t                                           prepare_group;
  logic                                                 prepare_ready;
  logic            [   BUFFERS-1:0]                     guess_ready;
  logic            [           1:0]                     read_buffer;
  logic            [GROUP_IDX_W-1:0]                    read_index;
  dof_flow_t                                            read_flow;
  logic            [MAX_LEVELS-1:0]                     row_done;
  logic                                                 prior_use;
  logic                                                 prior_beat_valid;
  dof_prior_beat_t                                      prior_beat;
  logic            [  HEIGHT_W-1:0]                     prior_rows;
  logic                                                 prior_release;

  dof_sched_coarse dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .flush           (flush),
      .frame_end       (1'b0),
      .frame_cut       (1'b0),
      .levels          (levels),
      .level_widths    (level_widths),
      .level_heights   (level_heights),
      .write_valid     (1'b0),
      .write_level     ('0),
      .write_row_mod   ('0),
      .write_x         ('0),
      .write_row_last  (1'b0),
      .write_flow      ('0),
      .prepare_valid   (prepare_valid),
      .prepare_buffer  (prepare_buffer),
      .prepare_group   (prepare_group),
      .prepare_ready   (prepare_ready),
      .guess_ready     (guess_ready),
      .read_buffer     (read_buffer),
      .read_index      (read_index),
      .read_flow       (read_flow),
      .row_done        (row_done),
      .prior_use       (prior_use),
      .prior_beat_valid(prior_beat_valid),
      .prior_beat      (prior_beat),
      .prior_rows      (prior_rows),
      .prior_release   (prior_release)
  );

  // geometry of the coarsest level and its clamps
  int unsigned coarse_width;
  int unsigned coarse_height;
  int unsigned row_beats;
  int signed limit_x;
  int signed limit_y;

  // the map of the running frame, one word per pixel in raster order
  localparam int unsigned MAP_WORDS = PRIOR_MAX_WIDTH * 1088;
  logic [31:0] map[MAP_WORDS];

  function automatic int signed clamp(int signed value, int signed limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int signed field(logic [15:0] bits);
    return int'(signed'(bits));
  endfunction

  // random words, most within the clamps and a few anywhere in 16 bits
  function automatic void random_map();
    for (int unsigned index = 0; index < coarse_width * coarse_height; index++) begin
      int signed x;
      int signed y;
      if ($urandom_range(99) < outside) begin
        x = field(16'($urandom));
        y = field(16'($urandom));
      end else begin
        x = $urandom_range(2 * limit_x) - limit_x;
        y = $urandom_range(2 * limit_y) - limit_y;
      end
      map[index] = {16'(y), 16'(x)};
    end
  endfunction

  function automatic void file_map();
    int file;
    int unsigned words;
    string line;
    file = $fopen(map_file, "r");
    if (file == 0) $fatal(1, "cannot open %s", map_file);
    words = 0;
    while ($fgets(line, file) > 0) begin
      logic [31:0] word;
      if (line.len() < 8 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "%s: unreadable line %s", map_file, line);
      if (words >= coarse_width * coarse_height) $fatal(1, "%s holds more than %0d words", map_file, words);
      map[words] = word;
      words++;
    end
    $fclose(file);
    if (words != coarse_width * coarse_height) begin
      $fatal(1, "%s holds %0d words, expected %0d", map_file, words, coarse_width * coarse_height);
    end
  endfunction

  // The counts are kept by the tasks at the falling edge, and prior_rows is
  // compared a little later, once every task has updated them.
  int unsigned map_rows;
  int unsigned frozen_rows;
  bit started;
  int unsigned releases;
  int unsigned beats_seen;
  int unsigned latency_checked;
  int unsigned latency_collided;
  longint unsigned release_cycle;
  longint unsigned ready_cycle;
  bit ready_before;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d rows held, %0d released", map_rows, releases);
    if (prior_beat_valid) beats_seen <= beats_seen + 1;
  end

  always @(negedge clk) begin
    if (prepare_ready && !ready_before) ready_cycle = cycle;
    ready_before = prepare_ready;
    if (prior_release) begin
      releases++;
      release_cycle = cycle;
    end
    #0.3;
    if (rst_n && 32'(prior_rows) != (started ? map_rows : frozen_rows + map_rows)) begin
      fail($sformatf("prior_rows %0d, expected %0d", prior_rows, started ? map_rows : frozen_rows + map_rows));
    end
  end

  // band: rows in order, at most PRIOR_STORE_ROWS read and not released
  task automatic send_map();
    prior_beat_valid = 1'b0;
    frozen_rows = started ? map_rows : frozen_rows + map_rows;
    started = 1'b0;
    map_rows = 0;
    releases = 0;
    for (int unsigned row = 0; row < coarse_height; row++) begin
      if ($urandom_range(99) < row_wait) repeat ($urandom_range(200)) @(negedge clk);
      while (row - releases >= PRIOR_STORE_ROWS) @(negedge clk);
      for (int unsigned beat = 0; beat < row_beats; beat++) begin
        while ($urandom_range(99) < beat_gap) @(negedge clk);
        prior_beat_valid = 1'b1;
        prior_beat.last  = beat == row_beats - 1;
        for (int unsigned word = 0; word < PRIOR_BEAT_WORDS; word++) begin
          int unsigned x;
          x = beat * PRIOR_BEAT_WORDS + word;
          prior_beat.words[word] = x < coarse_width ? map[row*coarse_width+x] : $urandom;
        end
        @(negedge clk);
        prior_beat_valid = 1'b0;
        if (beat == row_beats - 1) map_rows++;
      end
    end
  endtask

  // the guesses of one group, one a cycle from the first
  task automatic check_guesses(int unsigned buffer, int unsigned row, int unsigned x, int unsigned count,
                               bit use_map);
    for (int unsigned pixel = 0; pixel < count; pixel++) begin
      int signed expect_x;
      int signed expect_y;
      read_buffer = 2'(buffer);
      read_index  = GROUP_IDX_W'(pixel);
      #0.5;
      expect_x = 0;
      expect_y = 0;
      if (use_map) begin
        expect_x = clamp(field(map[row*coarse_width+x+pixel][15:0]), limit_x);
        expect_y = clamp(field(map[row*coarse_width+x+pixel][31:16]), limit_y);
      end
      if (int'(read_flow.x) != expect_x || int'(read_flow.y) != expect_y) begin
        fail($sformatf("row %0d pixel %0d: guess (%0d, %0d), expected (%0d, %0d) from word %08x", row,
                       x + pixel, int'(read_flow.x), int'(read_flow.y), expect_x, expect_y,
                       use_map ? map[row*coarse_width+x+pixel] : 32'h0));
      end
      @(negedge clk);
    end
  endtask

  // scheduler: groups of each coarsest row once its prior row is held
  int unsigned next_buffer;

  task automatic run_groups(bit use_map);
    for (int unsigned row = 0; row < coarse_height; row++) begin
      if (use_map) begin
        while (32'(prior_rows) <= row) @(negedge clk);
      end
      for (int unsigned x = 0; x < coarse_width; x += GROUP_PIX) begin
        int unsigned count;
        int unsigned buffer;
        int unsigned beats_before;
        longint unsigned prepared;
        longint unsigned first;
        bit last;
        count = (coarse_width - x < GROUP_PIX) ? coarse_width - x : GROUP_PIX;
        last = x + GROUP_PIX >= coarse_width;
        buffer = next_buffer;
        next_buffer = (next_buffer + 1) % BUFFERS;
        repeat ($urandom_range(3)) @(negedge clk);
        while (!prepare_ready) @(negedge clk);
        prepare_valid             = 1'b1;
        prepare_buffer            = 2'(buffer);
        prepare_group             = '0;
        prepare_group.level       = LEVEL_W'(levels_cfg - 1);
        prepare_group.row         = Y_W'(row);
        prepare_group.x           = X_W'(x);
        prepare_group.count       = (GROUP_IDX_W + 1)'(count);
        prepare_group.row_first   = x == 0;
        prepare_group.row_last    = last;
        prepare_group.level_last  = row == coarse_height - 1 && last;
        prepare_group.height      = HEIGHT_W'(coarse_height);
        prepared                  = cycle;
        beats_before              = beats_seen;
        @(negedge clk);
        prepare_valid = 1'b0;
        while (!guess_ready[buffer]) @(negedge clk);
        first = cycle;
        if (!use_map && first != prepared + 1) begin
          fail($sformatf("zero guesses of row %0d at %0d ready %0d cycles after the prepare", row, x,
                         first - prepared));
        end
        if (use_map && beats_seen == beats_before) begin
          latency_checked++;
          if (first != prepared + GUESS_LATENCY) begin
            fail($sformatf("guesses of row %0d at %0d ready %0d cycles after the prepare", row, x,
                           first - prepared));
          end
        end else if (use_map) begin
          latency_collided++;
          if (first > prepared + GUESS_LATENCY + (beats_seen - beats_before)) begin
            fail($sformatf("guesses of row %0d at %0d ready %0d cycles after the prepare with %0d beats",
                           row, x, first - prepared, beats_seen - beats_before));
          end
        end
        check_guesses(buffer, row, x, count, use_map);
        // after the edge, once the monitor has seen prepare_ready
        #0.5;
        if (use_map && beats_seen == beats_before && ready_cycle != prepared + count + GUESS_LATENCY) begin
          fail($sformatf("build of row %0d at %0d ended %0d cycles after the prepare", row, x,
                         ready_cycle - prepared));
        end
        if (use_map && last) begin
          // the row is freed only after its last guess
          while (releases == row && cycle < first + count + RELEASE_DELAY + 8) @(negedge clk);
          if (releases != row + 1) begin
            fail($sformatf("row %0d not released, %0d releases", row, releases));
          end else if (release_cycle != first + count + RELEASE_DELAY) begin
            fail($sformatf("row %0d released %0d cycles after its last group's first guess", row,
                           release_cycle - first));
          end
        end
      end
    end
  endtask

  // An aligned start falls in the cycle of the last beat of a row, if the
  // band has one to send within a few hundred cycles.
  task automatic start_frame(bit use_map, bit aligned = 1'b0);
    @(negedge clk);
    for (int unsigned wait_cycles = 0; aligned && wait_cycles < 400; wait_cycles++) begin
      #0.1;
      if (prior_beat_valid && prior_beat.last) break;
      @(negedge clk);
    end
    prior_use   = use_map;
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    started     = 1'b1;
    releases    = 0;
    if (guess_ready != '0) fail("guesses ready after the frame start");
  endtask

  // The band may deliver the first rows of a frame before its frame start.
  task automatic run_frame(bit use_map);
    int unsigned end_releases;
    if (use_map) begin
      fork
        send_map();
        begin
          repeat ($urandom_range(early)) @(negedge clk);
          start_frame(1'b1, early != 0 && $urandom_range(1) == 1);
          run_groups(1'b1);
        end
      join
    end else begin
      frozen_rows = started ? map_rows : frozen_rows + map_rows;
      started = 1'b0;
      map_rows = 0;
      start_frame(1'b0);
      run_groups(1'b0);
    end
    repeat (4) @(negedge clk);
    end_releases = use_map ? coarse_height : 0;
    if (releases != end_releases) fail($sformatf("%0d releases in the frame, expected %0d", releases, end_releases));
    if (32'(prior_rows) != end_releases) fail($sformatf("prior_rows %0d at the frame end", prior_rows));
  endtask

  // An abort in the middle of a row: the band drops its beats, and every
  // count and guess must restart at the next frame start.
  task automatic run_aborted_frame(int unsigned delay);
    fork
      send_map();
      begin
        repeat ($urandom_range(early)) @(negedge clk);
        start_frame(1'b1, early != 0 && $urandom_range(1) == 1);
        run_groups(1'b1);
      end
      begin
        repeat (delay) @(negedge clk);
        while (!prior_beat_valid || prior_beat.last) @(negedge clk);
      end
    join_any
    disable fork;
    prior_beat_valid = 1'b0;
    prepare_valid    = 1'b0;
    frame_start      = 1'b0;
    $display("abort at cycle %0d with %0d rows held and %0d released", cycle, map_rows, releases);
    flush = 1'b1;
    @(negedge clk);
    started     = 1'b0;
    frozen_rows = 0;
    map_rows    = 0;
    releases    = 0;
    repeat ($urandom_range(0, 5)) @(negedge clk);
    if (guess_ready != '0 || prior_release) fail("state left during the flush");
    flush = 1'b0;
    repeat ($urandom_range(0, 8)) @(negedge clk);
  endtask

  initial begin
    int unsigned abort_delay;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("levels=%d", levels_cfg));
    void'($value$plusargs("beat_gap=%d", beat_gap));
    void'($value$plusargs("row_wait=%d", row_wait));
    void'($value$plusargs("outside=%d", outside));
    void'($value$plusargs("early=%d", early));
    void'($value$plusargs("map=%s", map_file));

    levels = LEVELS_W'(levels_cfg);
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_widths[level]  = WIDTH_W'(level_size(width, level));
      level_heights[level] = HEIGHT_W'(level_size(height, level));
    end
    coarse_width = level_size(width, levels_cfg - 1);
    coarse_height = level_size(height, levels_cfg - 1);
    row_beats = (coarse_width + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS;
    limit_x = (127 * 64) >> (levels_cfg - 1);
    limit_y = (V_RANGE * 64) >> (levels_cfg - 1);
    if (coarse_width * coarse_height > MAP_WORDS) $fatal(1, "map of %0d words over %0d", coarse_width * coarse_height, MAP_WORDS);
    if (coarse_width > PRIOR_MAX_WIDTH) $fatal(1, "coarsest width %0d over %0d", coarse_width, PRIOR_MAX_WIDTH);
    $display("coarsest level %0d x %0d, %0d beats a row, clamps %0d and %0d", coarse_width, coarse_height,
             row_beats, limit_x, limit_y);

    frame_start      = 1'b0;
    flush            = 1'b0;
    prepare_valid    = 1'b0;
    prepare_buffer   = '0;
    prepare_group    = '0;
    read_buffer      = '0;
    read_index       = '0;
    prior_use        = 1'b0;
    prior_beat_valid = 1'b0;
    prior_beat       = '0;
    next_buffer      = 0;
    beats_seen       = 0;
    started          = 1'b0;
    frozen_rows      = 0;
    map_rows         = 0;
    releases         = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // a frame from the map, one without it, an abort, then two frames from new maps
    if (map_file != "") file_map();
    else random_map();
    run_frame(1'b1);
    run_frame(1'b0);
    random_map();
    abort_delay = $urandom_range(20, 20 + 60 * row_beats);
    run_aborted_frame(abort_delay);
    run_frame(1'b1);
    random_map();
    run_frame(1'b1);

    $display("%0d groups timed without a beat, %0d with beats during the build", latency_checked, latency_collided);
    if (latency_checked == 0) fail("no group was timed without a beat");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
