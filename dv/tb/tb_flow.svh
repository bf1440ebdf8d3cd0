// frames of a case through the stream, checked one by one

typedef struct {
  int stream;
  int case_frame;
  int number;
  bit expect_zero;
  bit check_words;
  bit cut;
  bit prior_enable;
  bit prior_used;
  int prior_map;
} expected_frame_t;

expected_frame_t expected_frames[$];
expected_frame_t ended_frames[$];
bit expect_no_error_irq = 1'b0;

always @(posedge clk) begin
  if (expect_no_error_irq && presetn && irq_error === 1'b1) begin
    fail("irq_error raised in a test without stream or memory errors");
    expect_no_error_irq <= 1'b0;
  end
end

function automatic int unsigned default_line_period();
  int unsigned cycles;
  int unsigned period;
  cycles = line_cycles(
      test_case.width,
      test_case.levels,
      test_case.window_sel,
      test_case.iterations,
      dof_pkg::WARP_ROWS,
      32
  );
  period = cycles + cycles / 4 + 16;
  if (period < test_case.width + 32) period = test_case.width + 32;
  return period;
endfunction

task automatic setup_case();
  test_case = new();
  if (!test_case.load(case_root, case_name)) begin
    fail($sformatf("case %s cannot be loaded from %s", case_name, case_root));
    finish_test();
  end
  if (test_case.v_range != int'(dof_pkg::V_RANGE)) begin
    fail($sformatf(
         "case %s assumes V_RANGE %0d, the build has %0d",
         case_name,
         test_case.v_range,
         dof_pkg::V_RANGE
         ));
  end
  if (test_case.levels > int'(dof_pkg::MAX_LEVELS) || test_case.width > int'(dof_pkg::MAX_WIDTH)) begin
    fail($sformatf("case %s does not fit the build", case_name));
    finish_test();
  end
  layout = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  if ($test$plusargs("far_layout")) dp_place_far(layout, dof_pkg::MAX_LEVELS);
  if (test_case.prior_enable != 0) layout.place_prior(test_case.levels);
  layout.add_regions(u_dram.memory);
  scoreboard = new(u_dram.memory, layout);
  if (test_case.prior_enable != 0) begin
    void'(scoreboard.add_prior_map(layout));
    $display("prior map at offset 0x%0h, pitch %0d, %0dx%0d words, pyramid bases 0x%010h and 0x%010h",
             layout.prior_offset, layout.prior_pitch, layout.prior_width, layout.prior_height,
             layout.pyr_base[0], layout.pyr_base[1]);
  end
  if (line_period == 0) line_period = default_line_period();
  $display("%s", test_case.summary());
  $display("line period %0d cycles, vertical blanking %0d lines (%0d before the last frame)",
           line_period, vblank_lines, vblank_last_lines);
  $display("dram latency %0d to %0d, ready %0d%%, response gaps %0d%%, reorder %0d",
           u_dram.latency_min, u_dram.latency_max, u_dram.ready_percent, u_dram.gap_percent,
           u_dram.reorder);
endtask

function automatic logic [31:0] flow_cfg_value();
  return field(test_case.levels, DOF_FLOW_CFG_LEVELS_SHIFT) |
      field(test_case.window_sel, DOF_FLOW_CFG_WINDOW_SHIFT) |
      field(test_case.iterations, DOF_FLOW_CFG_ITERATIONS_SHIFT) |
      field(test_case.input_12bit, DOF_FLOW_CFG_INPUT_12BIT_SHIFT) |
      field(test_case.median_en, DOF_FLOW_CFG_MEDIAN_EN_SHIFT) |
      field(test_case.prior_enable, DOF_FLOW_CFG_PRIOR_ENABLE_SHIFT) |
      field(test_case.conf_threshold, DOF_FLOW_CFG_CONF_THRESHOLD_SHIFT);
endfunction

function automatic logic [31:0] frame_size_value();
  return field(test_case.width, DOF_FRAME_SIZE_WIDTH_SHIFT) |
      field(test_case.height, DOF_FRAME_SIZE_HEIGHT_SHIFT);
endfunction

function automatic logic [31:0] ctrl_value(bit enable, bit memory_source);
  return (enable ? DOF_CTRL_ENABLE_MASK : 32'h0) | (memory_source ? DOF_CTRL_SOURCE_MEMORY_MASK : 32'h0);
endfunction

task automatic program_registers(bit memory_source);
  dp_config_write(DOF_FRAME_SIZE_OFFSET, frame_size_value());
  dp_config_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  dp_config_write(DOF_ROW_IRQ_OFFSET, row_irq);
  for (int buffer = 0; buffer < 2; buffer++) begin
    dp_config_write(DOF_PYR_BASE_LO_OFFSET(buffer), layout.pyr_base[buffer][31:0]);
    dp_config_write(DOF_PYR_BASE_HI_OFFSET(buffer), 32'(layout.pyr_base[buffer][39:32]));
  end
  dp_config_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
  dp_config_write(DOF_FLOW_BASE_HI_OFFSET, 32'(layout.flow_base[39:32]));
  dp_config_write(DOF_FLOW_PITCH_OFFSET, layout.flow_pitch);
  dp_config_write(DOF_SRC_BASE_LO_OFFSET, layout.src_base[31:0]);
  dp_config_write(DOF_SRC_BASE_HI_OFFSET, 32'(layout.src_base[39:32]));
  dp_config_write(DOF_SRC_PITCH_OFFSET, layout.src_pitch);
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    dp_config_write(DOF_PYR_OFFSET_OFFSET(level), layout.pyr_offset[level][31:0]);
    dp_config_write(DOF_PYR_PITCH_OFFSET(level), layout.pyr_pitch[level]);
  end
  if (layout.prior_pitch != 0) begin
    dp_config_write(DOF_PRIOR_OFFSET_OFFSET, layout.prior_offset[31:0]);
    dp_config_write(DOF_PRIOR_PITCH_OFFSET, layout.prior_pitch);
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  dp_config_write(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK);
  dp_config_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory_source));
  dp_check_config_registers();
endtask

// source frame for memory-source mode, written behind the engine
function automatic void load_source_frame(int case_frame);
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(layout.src_addr(x, y),
                           test_case.frame[case_frame].pixels[y*test_case.width+x]);
    end
  end
endfunction

function automatic int queue_case_frame(int case_frame, int unsigned blank_lines,
                                        bit invert = 1'b0);
  int stream;
  logic [15:0] pixels[$];
  stream = next_stream++;
  pixels = test_case.frame[case_frame].pixels;
  if (invert) foreach (pixels[index]) pixels[index] = ~pixels[index];
  u_stream.queue_frame(stream, pixels, test_case.width, test_case.height,
                       line_period - test_case.width, blank_lines * line_period,
                       u_stream.no_faults());
  return stream;
endfunction

function automatic void expect_frame(int stream, int case_frame, int number, bit expect_zero);
  expected_frame_t frame;
  frame.stream = stream;
  frame.case_frame = case_frame;
  frame.number = number;
  frame.expect_zero = expect_zero;
  frame.check_words = 1'b1;
  frame.cut = 1'b0;
  frame.prior_enable = test_case.prior_enable != 0;
  frame.prior_used = test_case.prior_used.exists(case_frame) && test_case.prior_used[case_frame];
  frame.prior_map = 0;
  expected_frames.push_back(frame);
  scoreboard.expect_rows(stream, number, test_case.width, test_case.height);
endfunction

function automatic int frame_rows(expected_frame_t frame);
  return frame.cut ? test_case.cut_rows : test_case.height;
endfunction

// wait for irq_frame, return LAST_FRAME and INT_STATUS, clear FRAME and ROW
task automatic wait_frame_interrupt(output logic [31:0] last_frame, output logic [31:0] status);
  while (irq_frame !== 1'b1) @(posedge clk);
  reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
  reg_read(DOF_INT_STATUS_OFFSET, status);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
  repeat (2) @(posedge clk);
endtask

task automatic check_statistics(expected_frame_t frame);
  logic [31:0] stats[$];
  logic [31:0] value;
  int mismatches;
  stats = frame.cut ? test_case.cut_stats : test_case.frame[frame.case_frame].stats;
  reg_expect(DOF_VALID_COUNT_OFFSET, frame.expect_zero ? 32'h0 : stats[0], $sformatf(
             "VALID_COUNT of frame %0d", frame.number));
  reg_expect(DOF_STATS_FRAME_OFFSET, DOF_STATS_FRAME_VALID_MASK | 32'(frame.number[15:0]),
             $sformatf("STATS_FRAME of frame %0d", frame.number));
  mismatches = 0;
  for (int tile = 0; tile < int'(DOF_TILES); tile++) begin
    reg_read(DOF_TILE_MEAN_OFFSET(tile), value);
    if (value !== (frame.expect_zero ? 32'h0 : stats[1+tile])) begin
      mismatches++;
      if (mismatches == 1) begin
        $display("statistics case %s frame %0d: first mismatch tile %0d expected %08h actual %08h",
                 case_name, frame.case_frame, tile, frame.expect_zero ? 32'h0 : stats[1+tile],
                 value);
      end
    end
  end
  if (mismatches != 0) begin
    fail($sformatf(
         "statistics case %s frame %0d: %0d of %0d tile means differ",
         case_name,
         frame.case_frame,
         mismatches,
         DOF_TILES
         ));
  end
endtask

// row latency in line periods and backpressure of one frame, printed on every run
function automatic void report_timing(int stream, int number);
  row_record_t record;
  real latency;
  real worst;
  int worst_row;
  string rows;
  bit found;
  found = 1'b0;
  foreach (scoreboard.finished[index]) begin
    if (scoreboard.finished[index].number == number &&
        scoreboard.finished[index].stream == stream) begin
      record = scoreboard.finished[index];
      found  = 1'b1;
    end
  end
  if (!found) begin
    fail($sformatf("frame %0d ended before all its flow rows were acknowledged", number));
    return;
  end
  if (stream >= 0 && u_stream.row_end.exists(stream)) begin
    worst = -1.0e9;
    worst_row = 0;
    rows = "";
    for (int row = 0; row < record.height; row++) begin
      if (!u_stream.row_end[stream].exists(row)) continue;
      latency = (real'(record.done[row]) - real'(u_stream.row_end[stream][row])) /
          real'(line_period);
      rows = {rows, $sformatf(" %0.2f", latency)};
      if (latency > worst) begin
        worst = latency;
        worst_row = row;
      end
    end
    $display("frame %0d latency in line periods: worst %0.2f at row %0d, rows:%s", number, worst,
             worst_row, rows);
    $display("frame %0d backpressure cycles %0d", number, u_stream.backpressure.exists(stream
             ) ? u_stream.backpressure[stream] : 0);
    if (no_backpressure && u_stream.backpressure.exists(
            stream
        ) && u_stream.backpressure[stream] != 0) begin
      fail($sformatf("frame %0d saw %0d backpressure cycles", number, u_stream.backpressure[stream]
           ));
    end
  end else begin
    // a memory-source frame has no line ends, so its rows are timed from the first
    rows = "";
    for (int row = 0; row < record.height; row++) begin
      rows = {
        rows,
        $sformatf(" %0.2f", (real'(record.done[row]) - real'(record.done[0])) / real'(line_period))
      };
    end
    $display(
        "frame %0d (memory source) rows complete at cycle %0d and after it, in line periods:%s",
        number, record.done[0], rows);
    $display("frame %0d backpressure cycles 0 (no stream)", number);
  end
endfunction

// ROW_PROGRESS read at a frame's FRAME interrupt. It shows that frame with all its rows, or,
// once the back end has taken a later frame, that frame with no more rows than have completed.
// The later frame must be the next one that writes flow rows and must have started.
task automatic check_row_progress(int stream, int number, int rows, string what);
  logic [31:0] progress;
  int record;
  int shown;
  int completed;
  int expected_next;
  int next_stream;
  reg_read(DOF_ROW_PROGRESS_OFFSET, progress);
  shown = int'(progress[31:16]);
  if (shown == int'(number[15:0])) begin
    if (int'(progress[11:0]) != rows) begin
      fail($sformatf(
           "ROW_PROGRESS 0x%08h after %s, expected frame %0d with %0d rows",
           progress,
           what,
           number,
           rows
           ));
    end
    return;
  end

  if (rows_paused) begin
    fail($sformatf(
         "ROW_PROGRESS 0x%08h after %s names another frame while rows are not tracked",
         progress,
         what
         ));
    return;
  end
  record = scoreboard.find_finished(stream, number);
  expected_next = -1;
  next_stream = -1;
  if (record >= 0 && record + 1 < scoreboard.finished.size()) begin
    expected_next = scoreboard.finished[record+1].number;
    next_stream   = scoreboard.finished[record+1].stream;
  end else if (scoreboard.row_frames.size() != 0) begin
    expected_next = scoreboard.row_frames[0].number;
    next_stream   = scoreboard.row_frames[0].stream;
  end
  if (record < 0 || expected_next < 0 || shown != int'(expected_next[15:0])) begin
    fail($sformatf(
         "ROW_PROGRESS 0x%08h after %s, expected frame %0d or the next frame %0s",
         progress,
         what,
         number,
         (expected_next < 0) ? "(none expected)" : $sformatf(
             "%0d", expected_next
         )
         ));
    return;
  end
  if (next_stream >= 0 && !(u_stream.first_accept.exists(
          next_stream
      ) && u_stream.first_accept[next_stream] < u_apb.done_cycle)) begin
    fail($sformatf(
         "ROW_PROGRESS 0x%08h after %s names frame %0d before it started", progress, what, shown));
    return;
  end
  completed = scoreboard.rows_before(record, expected_next, u_apb.done_cycle);
  if (int'(progress[11:0]) > completed) begin
    fail($sformatf(
         "ROW_PROGRESS 0x%08h after %s: frame %0d shows %0d rows, %0d have completed",
         progress,
         what,
         shown,
         progress[11:0],
         completed
         ));
  end
  $display(
      "ROW_PROGRESS after %s shows frame %0d, taken by the back end, at %0d rows (%0d completed)",
      what, shown, progress[11:0], completed);
endtask

// The row interrupt against the rows completed in the scoreboard. A rise of irq_row needs a
// row event since the last W1C of ROW, and an event must raise it unless ROW is cleared
// meanwhile. The specification gives no bound from a row's last write response to its event,
// so ROW_EVENT_LAG cycles are allowed.
localparam longint unsigned ROW_EVENT_LAG = 64;
bit check_row_irq = 1'b0;
bit row_irq_clearing = 1'b0;
logic irq_row_before = 1'b0;
longint unsigned row_clear_cycle = 0;
int row_event_next = 0;
int row_irq_rises = 0;

// with clear set, ROW is cleared at every rise so that each event shows
task automatic start_row_irq_check(bit clear = 1'b0);
  scoreboard.row_interval = row_irq;
  scoreboard.row_events.delete();
  row_event_next = 0;
  row_irq_rises = 0;
  check_row_irq = 1'b1;
  row_irq_clearing = clear;
  if (clear) begin
    fork
      forever begin
        while (irq_row !== 1'b1) @(posedge clk);
        reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ROW_MASK);
        repeat (2) @(posedge clk);
      end
    join_none
  end
endtask

function automatic void report_row_irq();
  if (check_row_irq) begin
    $display("irq_row rose %0d times for %0d row events", row_irq_rises,
             scoreboard.row_events.size());
  end
endfunction

function automatic bit row_event_between(longint unsigned first, longint unsigned last);
  foreach (scoreboard.row_events[index]) begin
    if (scoreboard.row_events[index] >= first && scoreboard.row_events[index] <= last) return 1'b1;
  end
  return 1'b0;
endfunction

always @(posedge clk) begin
  if (psel && penable && pready && pwrite && paddr == DOF_INT_STATUS_OFFSET[11:0] && pstrb[0] &&
      (pwdata & DOF_INT_ROW_MASK) != 0) begin
    row_clear_cycle = cycle;
  end
  if (check_row_irq && rst_n && presetn && scoreboard != null) begin
    if (irq_row === 1'b1 && irq_row_before !== 1'b1) begin
      row_irq_rises++;
      if (!row_event_between(
              (row_clear_cycle > ROW_EVENT_LAG) ? row_clear_cycle - ROW_EVENT_LAG : 0, cycle - 2
          )) begin
        fail($sformatf(
             "irq_row rose at cycle %0d with no row event since ROW was cleared at %0d",
             cycle,
             row_clear_cycle
             ));
      end
    end
    while (row_event_next < scoreboard.row_events.size() &&
           scoreboard.row_events[row_event_next] + ROW_EVENT_LAG <= cycle) begin
      if (row_clear_cycle <= scoreboard.row_events[row_event_next] && irq_row !== 1'b1) begin
        fail($sformatf(
             "irq_row low %0d cycles after the row event of cycle %0d",
             ROW_EVENT_LAG,
             scoreboard.row_events[row_event_next]
             ));
      end
      row_event_next++;
    end
  end
  irq_row_before <= irq_row;
end

// end of one frame: outcome, words, statistics, row progress and interrupts
task automatic check_frame_end(expected_frame_t frame);
  logic [31:0] last_frame;
  logic [31:0] status;
  logic [31:0] outcome;
  logic [31:0] prior;
  outcome = frame.cut ? DOF_OUTCOME_TRUNCATED :
      frame.expect_zero ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE;
  prior = frame.prior_used ? DOF_LAST_FRAME_PRIOR_MASK : 32'h0;
  wait_frame_interrupt(last_frame, status);
  $display("frame %0d ended at cycle %0d, LAST_FRAME 0x%08h, INT_STATUS 0x%08h", frame.number,
           cycle, last_frame, status);
  check_row_progress(frame.stream, frame.number, frame_rows(frame), $sformatf(
                     "frame %0d", frame.number));
  if (last_frame !== (field(frame.number, DOF_LAST_FRAME_FRAME_SHIFT) | prior | outcome)) begin
    fail($sformatf(
         "LAST_FRAME 0x%08h, expected frame %0d outcome %0d prior %0d",
         last_frame,
         frame.number,
         outcome,
         frame.prior_used
         ));
  end
  if ((status & DOF_INT_FRAME_MASK) == 0) fail("irq_frame high without INT_STATUS.FRAME");
  if (!row_irq_clearing && row_irq != 0 && test_case.height >= int'(row_irq) &&
      (status & DOF_INT_ROW_MASK) == 0) begin
    fail($sformatf("INT_STATUS.ROW not set by frame %0d", frame.number));
  end
  if (expect_no_error_irq && (status & DOF_INT_ERROR_MASK) != 0) begin
    fail($sformatf("error status 0x%08h after frame %0d", status & DOF_INT_ERROR_MASK, frame.number
         ));
  end
  if (frame.check_words && frame.cut) begin
    void'(scoreboard.check_flow(case_name, frame.case_frame, frame.number, test_case.cut_words,
                                frame.expect_zero, test_case.cut_rows));
    check_statistics(frame);
  end else if (frame.check_words) begin
    if (scoreboard.check_flow(
            case_name,
            frame.case_frame,
            frame.number,
            test_case.frame[frame.case_frame].words,
            frame.expect_zero
        ) == 0 && !frame.expect_zero) begin
      cover_words(test_case.frame[frame.case_frame].words, test_case.conf_threshold);
    end
    check_statistics(frame);
  end
  if (frame.check_words && frame.prior_enable && frame.cut) begin
    void'(scoreboard.check_prior(case_name, frame.case_frame, frame.number, frame.prior_map,
                                 test_case.cut_prior, level_size(
                                 test_case.cut_rows, test_case.levels - 1), frame.expect_zero));
  end else if (frame.check_words && frame.prior_enable) begin
    void'(scoreboard.check_prior(case_name, frame.case_frame, frame.number, frame.prior_map,
                                 test_case.frame[frame.case_frame].prior, level_size(
                                 test_case.height, test_case.levels - 1), frame.expect_zero));
  end
  report_timing(frame.stream, frame.number);
  ended_frames.push_back(frame);
endtask

task automatic wait_idle(longint unsigned limit = 100000);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & DOF_STATUS_BUSY_MASK) == 0) break;
    if (cycle - start > limit) begin
      fail($sformatf("STATUS.BUSY still set %0d cycles after the last frame", limit));
      break;
    end
    repeat (64) @(posedge clk);
  end
endtask

// pyramids of every ended frame, then nothing may be left in the write log
task automatic check_pyramids_and_log();
  foreach (ended_frames[index]) begin
    void'(scoreboard.check_pyramid(
        case_name,
        ended_frames[index].case_frame,
        ended_frames[index].number,
        test_case.frame[ended_frames[index].case_frame].pixels,
        test_case.input_12bit != 0
    ));
  end
  if (u_dram.memory.log_entries() != 0) begin
    fail($sformatf("%0d half-words written beyond one write per frame", u_dram.memory.log_entries()
         ));
  end
  if (u_dram.memory.partial_writes != 0) begin
    fail($sformatf("%0d half-words written with one strobe of two", u_dram.memory.partial_writes));
  end
  if (u_dram.memory.stray_writes != 0) begin
    fail($sformatf(
         "%0d half-words written outside the flow and pyramid rows", u_dram.memory.stray_writes));
  end
endtask

task automatic check_counters(int started, int complete, int no_reference);
  reg_expect(DOF_FRAMES_STARTED_OFFSET, started, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference, "FRAMES_NO_REF");
  reg_expect(DOF_FRAMES_TRUNCATED_OFFSET, 0, "FRAMES_TRUNCATED");
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, 0, "FRAMES_ABORTED");
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, 0, "FRAMES_DROPPED");
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED");
  reg_expect(DOF_SHORT_LINES_OFFSET, 0, "SHORT_LINES");
  reg_expect(DOF_LONG_LINES_OFFSET, 0, "LONG_LINES");
  reg_expect(DOF_EXTRA_ROWS_OFFSET, 0, "EXTRA_ROWS");
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 0, "STRAY_PIXELS");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 0, "AXI_ERR_INFO");
  reg_expect(DOF_INT_STATUS_OFFSET, 0, "INT_STATUS error bits", DOF_INT_ERROR_MASK);
endtask

// schedule rate and backpressure of the last frame
task automatic check_rate_registers(int last_stream);
  logic [31:0] value;
  int unsigned expected;
  reg_read(DOF_LINE_CYCLES_OFFSET, value);
  expected = line_cycles(
      test_case.width,
      test_case.levels,
      test_case.window_sel,
      test_case.iterations,
      dof_pkg::WARP_ROWS,
      16
  );
  if (test_case.iterations == 1) begin
    if (value !== 32'(expected)) fail($sformatf("LINE_CYCLES %0d, expected %0d", value, expected));
  end
  $display("LINE_CYCLES %0d (formula %0d for P = 16), line period %0d", value, expected,
           line_period);
  if (last_stream >= 0) begin
    reg_expect(DOF_BP_CYCLES_OFFSET, u_stream.backpressure.exists(last_stream
               ) ? 32'(u_stream.backpressure[last_stream]) : 0, "BP_CYCLES of the last frame");
  end
endtask

// band reads of ID 2 held for a number of line periods once the stream has passed a row
task automatic stall_band_reads(int stream, int row, int unsigned lines);
  while (!(u_stream.row_end.exists(
      stream
  ) && u_stream.row_end[stream].exists(
      row
  ))) begin
    @(posedge clk);
  end
  $display("band reads held at cycle %0d for %0d line periods", cycle, lines);
  u_dram.hold[DOF_AXI_ID_BAND] = 1'b1;
  repeat (lines * line_period) @(posedge clk);
  u_dram.hold[DOF_AXI_ID_BAND] = 1'b0;
  $display("band reads released at cycle %0d", cycle);
endtask
