// frames of a case through the stream, checked one by one

typedef struct {
  int stream;
  int case_frame;
  int number;
  bit expect_zero;
  bit check_words;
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
  cycles = line_cycles(test_case.width, test_case.levels, test_case.window_sel,
                       test_case.iterations, dof_pkg::WARP_ROWS, 32);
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
    fail($sformatf("case %s assumes V_RANGE %0d, the build has %0d", case_name,
                   test_case.v_range, dof_pkg::V_RANGE));
  end
  if (test_case.levels > int'(dof_pkg::MAX_LEVELS) || test_case.width > int'(dof_pkg::MAX_WIDTH)) begin
    fail($sformatf("case %s does not fit the build", case_name));
    finish_test();
  end
  layout = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  layout.add_regions(u_dram.memory);
  scoreboard = new(u_dram.memory, layout);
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
  reg_write(DOF_FRAME_SIZE_OFFSET, frame_size_value());
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  reg_write(DOF_ROW_IRQ_OFFSET, row_irq);
  for (int buffer = 0; buffer < 2; buffer++) begin
    reg_write(DOF_PYR_BASE_LO_OFFSET(buffer), layout.pyr_base[buffer][31:0]);
    reg_write(DOF_PYR_BASE_HI_OFFSET(buffer), 32'(layout.pyr_base[buffer][39:32]));
  end
  reg_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
  reg_write(DOF_FLOW_BASE_HI_OFFSET, 32'(layout.flow_base[39:32]));
  reg_write(DOF_FLOW_PITCH_OFFSET, layout.flow_pitch);
  reg_write(DOF_SRC_BASE_LO_OFFSET, layout.src_base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(layout.src_base[39:32]));
  reg_write(DOF_SRC_PITCH_OFFSET, layout.src_pitch);
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    reg_write(DOF_PYR_OFFSET_OFFSET(level), layout.pyr_offset[level][31:0]);
    reg_write(DOF_PYR_PITCH_OFFSET(level), layout.pyr_pitch[level]);
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory_source));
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
  u_stream.queue_frame(stream, pixels, test_case.width,
                       test_case.height, line_period - test_case.width, blank_lines * line_period,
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
  expected_frames.push_back(frame);
  scoreboard.expect_rows(stream, number, test_case.width, test_case.height);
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
  stats = test_case.frame[frame.case_frame].stats;
  reg_expect(DOF_VALID_COUNT_OFFSET, frame.expect_zero ? 32'h0 : stats[0],
             $sformatf("VALID_COUNT of frame %0d", frame.number));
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
    fail($sformatf("statistics case %s frame %0d: %0d of %0d tile means differ", case_name,
                   frame.case_frame, mismatches, DOF_TILES));
  end
endtask

// row latency in line periods and backpressure of one frame, printed on every run
function automatic void report_timing(expected_frame_t frame);
  row_record_t record;
  real latency;
  real worst;
  int worst_row;
  string rows;
  bit found;
  found = 1'b0;
  foreach (scoreboard.finished[index]) begin
    if (scoreboard.finished[index].number == frame.number &&
        scoreboard.finished[index].stream == frame.stream) begin
      record = scoreboard.finished[index];
      found = 1'b1;
    end
  end
  if (!found) begin
    fail($sformatf("frame %0d ended before all its flow rows were acknowledged", frame.number));
    return;
  end
  if (frame.stream >= 0 && u_stream.row_end.exists(frame.stream)) begin
    worst = -1.0e9;
    worst_row = 0;
    rows = "";
    for (int row = 0; row < record.height; row++) begin
      if (!u_stream.row_end[frame.stream].exists(row)) continue;
      latency = (real'(record.done[row]) - real'(u_stream.row_end[frame.stream][row])) /
          real'(line_period);
      rows = {rows, $sformatf(" %0.2f", latency)};
      if (latency > worst) begin
        worst = latency;
        worst_row = row;
      end
    end
    $display("frame %0d latency in line periods: worst %0.2f at row %0d, rows:%s", frame.number,
             worst, worst_row, rows);
    $display("frame %0d backpressure cycles %0d", frame.number,
             u_stream.backpressure.exists(frame.stream) ? u_stream.backpressure[frame.stream] : 0);
    if (no_backpressure && u_stream.backpressure.exists(frame.stream) &&
        u_stream.backpressure[frame.stream] != 0) begin
      fail($sformatf("frame %0d saw %0d backpressure cycles", frame.number,
                     u_stream.backpressure[frame.stream]));
    end
  end else begin
    $display("frame %0d completion cycles of rows 0 and %0d: %0d %0d", frame.number,
             record.height - 1, record.done[0], record.done[record.height-1]);
  end
endfunction

// end of one frame: outcome, words, statistics, row progress and interrupts
task automatic check_frame_end(expected_frame_t frame);
  logic [31:0] last_frame;
  logic [31:0] status;
  logic [31:0] outcome;
  outcome = frame.expect_zero ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE;
  wait_frame_interrupt(last_frame, status);
  $display("frame %0d ended at cycle %0d, LAST_FRAME 0x%08h, INT_STATUS 0x%08h", frame.number,
           cycle, last_frame, status);
  if (last_frame !== (field(frame.number, DOF_LAST_FRAME_FRAME_SHIFT) | outcome)) begin
    fail($sformatf("LAST_FRAME 0x%08h, expected frame %0d outcome %0d", last_frame, frame.number,
                   outcome));
  end
  if ((status & DOF_INT_FRAME_MASK) == 0) fail("irq_frame high without INT_STATUS.FRAME");
  if (row_irq != 0 && test_case.height >= int'(row_irq) && (status & DOF_INT_ROW_MASK) == 0) begin
    fail($sformatf("INT_STATUS.ROW not set by frame %0d", frame.number));
  end
  if (expect_no_error_irq && (status & DOF_INT_ERROR_MASK) != 0) begin
    fail($sformatf("error status 0x%08h after frame %0d", status & DOF_INT_ERROR_MASK,
                   frame.number));
  end
  if (frame.check_words) begin
    void'(scoreboard.check_flow(case_name, frame.case_frame, frame.number,
                                test_case.frame[frame.case_frame].words, frame.expect_zero));
    check_statistics(frame);
  end
  reg_expect(DOF_ROW_PROGRESS_OFFSET,
             field(frame.number, DOF_ROW_PROGRESS_FRAME_SHIFT) | 32'(test_case.height),
             $sformatf("ROW_PROGRESS after frame %0d", frame.number));
  report_timing(frame);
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
    void'(scoreboard.check_pyramid(case_name, ended_frames[index].case_frame,
                                   ended_frames[index].number,
                                   test_case.frame[ended_frames[index].case_frame].pixels,
                                   test_case.input_12bit != 0));
  end
  if (u_dram.memory.log_entries() != 0) begin
    fail($sformatf("%0d half-words written beyond one write per frame",
                   u_dram.memory.log_entries()));
  end
  if (u_dram.memory.partial_writes != 0) begin
    fail($sformatf("%0d half-words written with one strobe of two", u_dram.memory.partial_writes));
  end
  if (u_dram.memory.stray_writes != 0) begin
    fail($sformatf("%0d half-words written outside the flow and pyramid rows",
                   u_dram.memory.stray_writes));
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
  expected = line_cycles(test_case.width, test_case.levels, test_case.window_sel,
                         test_case.iterations, dof_pkg::WARP_ROWS, 16);
  if (test_case.iterations == 1) begin
    if (value !== 32'(expected)) fail($sformatf("LINE_CYCLES %0d, expected %0d", value, expected));
  end
  $display("LINE_CYCLES %0d (formula %0d for P = 16), line period %0d", value, expected,
           line_period);
  if (last_stream >= 0) begin
    reg_expect(DOF_BP_CYCLES_OFFSET,
               u_stream.backpressure.exists(last_stream) ? 32'(u_stream.backpressure[last_stream]) : 0,
               "BP_CYCLES of the last frame");
  end
endtask

// band reads of ID 2 held for a number of line periods once the stream has passed a row
task automatic stall_band_reads(int stream, int row, int unsigned lines);
  while (!(u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(row))) begin
    @(posedge clk);
  end
  $display("band reads held at cycle %0d for %0d line periods", cycle, lines);
  u_dram.hold[DOF_AXI_ID_BAND] = 1'b1;
  repeat (lines * line_period) @(posedge clk);
  u_dram.hold[DOF_AXI_ID_BAND] = 1'b0;
  $display("band reads released at cycle %0d", cycle);
endtask
