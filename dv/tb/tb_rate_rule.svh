// schedule constants of doc/algorithm.rst
localparam int unsigned RATE_RULE_GROUP = 16;
localparam int unsigned RATE_RULE_PERIOD_SLOTS = 16;
localparam int unsigned RATE_RULE_LOOP_EXTRA = 34;

bit rate_rule_watch = 1'b0;
int rate_rule_frame = -1;
int unsigned rate_rule_beats = 0;
int unsigned rate_rule_frame_beats = 0;
longint unsigned rate_rule_stall_total = 0;
longint unsigned rate_rule_stalls[int];
longint unsigned rate_rule_line_end[int][int];
int unsigned rate_rule_period[int];

// stream port, counted apart from the source model
always @(posedge clk) begin
  if (rate_rule_watch && rst_n) begin
    if (s_axis_tvalid && s_axis_tready) begin
      if (s_axis_tuser) begin
        rate_rule_frame++;
        rate_rule_beats = 0;
        rate_rule_stalls[rate_rule_frame] = 0;
      end
      if (rate_rule_frame >= 0 && rate_rule_beats < rate_rule_frame_beats) begin
        rate_rule_beats++;
        if (s_axis_tlast) begin
          rate_rule_line_end[rate_rule_frame][(rate_rule_beats-1)/test_case.width] = cycle;
        end
      end
    end else if (s_axis_tvalid) begin
      rate_rule_stall_total++;
      if (rate_rule_frame >= 0 && rate_rule_beats != 0 &&
          rate_rule_beats < rate_rule_frame_beats) begin
        rate_rule_stalls[rate_rule_frame]++;
      end
    end
  end
end

function automatic int unsigned rate_rule_line_cycles(int unsigned width, int unsigned levels,
                                                      int unsigned window, int unsigned iterations,
                                                      int unsigned warp_rows);
  int unsigned slot;
  int unsigned pass;
  int unsigned level_width;
  int unsigned pixels;
  longint unsigned row_slots;
  longint unsigned total;
  longint unsigned cycles;
  slot = (window + warp_rows - 1) / warp_rows;
  if (slot < 2) slot = 2;
  pass = (slot + RATE_RULE_LOOP_EXTRA + slot - 1) / slot;
  if (pass < RATE_RULE_GROUP) pass = RATE_RULE_GROUP;

  total = 0;
  level_width = width;
  for (int unsigned level = 0; level < levels; level++) begin
    row_slots = 0;
    for (int unsigned first = 0; first < level_width; first += RATE_RULE_GROUP) begin
      pixels = level_width - first;
      if (pixels > RATE_RULE_GROUP) pixels = RATE_RULE_GROUP;
      row_slots += 64'((iterations - 1) * ((pixels > pass) ? pixels : pass) + pixels);
    end
    total += row_slots << (levels - 1 - level);
    level_width = (level_width + 1) / 2;
  end

  cycles = 64'(slot) * total + (total + RATE_RULE_PERIOD_SLOTS - 1) / RATE_RULE_PERIOD_SLOTS;
  return int'((cycles + (64'd1 << (levels - 1)) - 1) >> (levels - 1));
endfunction

task automatic rate_rule_check_registers(int frame, int unsigned expected);
  logic [31:0] value;
  reg_read(DOF_LINE_CYCLES_OFFSET, value);
  if (value !== 32'(expected)) begin
    fail($sformatf("LINE_CYCLES %0d after frame %0d, the formula gives %0d", value, frame, expected
         ));
  end
  reg_read(DOF_BP_CYCLES_OFFSET, value);
  if (value !== 32'(rate_rule_stalls[frame])) begin
    fail($sformatf(
         "BP_CYCLES %0d after frame %0d, %0d counted at the port",
         value,
         frame,
         rate_rule_stalls[frame]
         ));
  end
endtask

// BP_CYCLES of a frame is read in the middle of the next frame's input, when its front end
// has long ended and the next one cannot have
task automatic rate_rule_read_during(int frames, int unsigned expected);
  for (int frame = 0; frame + 1 < frames; frame++) begin
    while (rate_rule_frame < frame + 1 ||
           (rate_rule_frame == frame + 1 && rate_rule_beats < rate_rule_frame_beats / 2)) begin
      @(posedge clk);
    end
    rate_rule_check_registers(frame, expected);
  end
endtask

// worst row latency in cycles, and the spacing of row completions over the middle half
function automatic void rate_rule_timing(int frame, output longint worst, output int worst_row,
                                         output real spacing);
  int record;
  int first;
  int last;
  worst = -1;
  worst_row = -1;
  spacing = 0.0;
  record = scoreboard.find_finished(frame, frame);
  if (record < 0 || !rate_rule_line_end.exists(frame)) return;
  for (int row = 0; row < scoreboard.finished[record].height; row++) begin
    if (!rate_rule_line_end[frame].exists(row)) continue;
    if (longint'(scoreboard.finished[record].done[row] - rate_rule_line_end[frame][row]) > worst)
    begin
      worst = longint'(scoreboard.finished[record].done[row] - rate_rule_line_end[frame][row]);
      worst_row = row;
    end
  end
  first = test_case.height / 4;
  last = test_case.height - first;
  spacing = real'(scoreboard.finished[record].done[last] -
                  scoreboard.finished[record].done[first]) / real'(last - first);
endfunction

task automatic test_rate_rule();
  logic [31:0] value;
  int unsigned expected;
  int stream;
  int frames;
  longint limit;
  longint worst[int];
  int worst_row;
  real spacing;
  longint tolerance;
  int settled;

  setup_case();
  frames = test_case.frames;
  if ($value$plusargs("rule_frames=%d", frames) && frames > test_case.frames) begin
    frames = test_case.frames;
  end
  if (frames < 4) begin
    fail("the rate rule needs a case of four frames or more");
    finish_test();
  end
  if (rate_rule_line_cycles(1920, 4, 11, 1, 4) != 7810) begin
    fail($sformatf(
         "the LINE_CYCLES formula gives %0d at 1920 x 1080, the figure is 7810",
         rate_rule_line_cycles(
             1920, 4, 11, 1, 4
         )
         ));
  end
  expected = rate_rule_line_cycles(
      test_case.width,
      test_case.levels,
      5 + 2 * test_case.window_sel,
      test_case.iterations,
      dof_pkg::WARP_ROWS
  );

  reset_all();
  program_registers(1'b0);
  reg_expect(DOF_LINE_CYCLES_OFFSET, 0, "LINE_CYCLES before the first frame");
  expect_no_error_irq = 1'b1;
  no_backpressure = 1'b1;
  start_row_irq_check(1'b1);
  rate_rule_frame_beats = test_case.width * test_case.height;
  rate_rule_watch = 1'b1;

  // frame 0 at the default line period
  rate_rule_period[0] = line_period;
  stream = queue_case_frame(0, first_vblank_lines);
  expect_frame(stream, 0, 0, 1'b1);
  value = 0;
  limit = cycle + frame_limit(test_case.height);
  while (value == 0 && cycle < limit) begin
    repeat (256) @(posedge clk);
    reg_read(DOF_LINE_CYCLES_OFFSET, value);
  end
  if (value != 32'(expected)) begin
    fail($sformatf(
         "LINE_CYCLES %0d with frame 0 in the back end, the formula gives %0d", value, expected));
  end
  if (value == 0) finish_test();
  check_frame_end(expected_frames[0]);

  // frames 1 on at one cycle per line above LINE_CYCLES
  line_period = int'(value) + 1;
  if (line_period < test_case.width) line_period = test_case.width;
  $display("LINE_CYCLES %0d (formula %0d), frames 1 to %0d at %0d cycles per line", value,
           expected, frames - 1, line_period);
  for (int frame = 1; frame < frames; frame++) begin
    rate_rule_period[frame] = line_period;
    stream = queue_case_frame(frame, vblank_lines);
    expect_frame(stream, frame, frame, 1'b0);
  end
  fork
    rate_rule_read_during(frames, expected);
  join_none
  for (int frame = 1; frame < frames; frame++) check_frame_end(expected_frames[frame]);
  wait_idle();
  rate_rule_check_registers(frames - 1, expected);
  check_pyramids_and_log();
  check_counters(frames, frames - 1, 1);

  // backpressure and latency of every frame
  if (rate_rule_frame != frames - 1 || rate_rule_beats != rate_rule_frame_beats) begin
    fail(
        $sformatf(
        "%0d frames seen at the port, the last with %0d beats", rate_rule_frame + 1, rate_rule_beats
        ));
  end
  if (rate_rule_stall_total != 0) begin
    fail($sformatf("%0d cycles with s_axis_tvalid high and s_axis_tready low", rate_rule_stall_total
         ));
  end
  // Frame 1 starts with the back end idle, and the latency can take a few frames to settle
  // a few hundred cycles above it without any loss of rate, so only the frames after the
  // middle one are held to it. The random memory latency moves a row's completion by up to
  // its spread, which is allowed on top of half a line period.
  settled   = frames / 2;
  tolerance = longint'(line_period / 2 + u_dram.latency_max - u_dram.latency_min);
  for (int frame = 0; frame < frames; frame++) begin
    rate_rule_timing(frame, worst[frame], worst_row, spacing);
    $display(
        "rate rule frame %0d: line period %0d, stalls %0d, worst row latency %0d cycles (%0.2f line periods) at row %0d, rows complete every %0.1f cycles in the middle half",
        frame, rate_rule_period[frame], rate_rule_stalls[frame], worst[frame],
        real'(worst[frame]) / real'(rate_rule_period[frame]), worst_row, spacing);
    if (rate_rule_stalls[frame] != 0) begin
      fail($sformatf("frame %0d saw %0d cycles of backpressure", frame, rate_rule_stalls[frame]));
    end
    if (worst[frame] < 0) fail($sformatf("frame %0d has no row latency", frame));
    if (frame > settled && worst[frame] > worst[settled] + tolerance) begin
      fail($sformatf(
           "worst row latency grows from %0d cycles in frame %0d to %0d in frame %0d",
           worst[settled],
           settled,
           worst[frame],
           frame
           ));
    end
  end
endtask
