// prior map across a LEVELS change, and the statistics against an engine reset at a frame end

// Frame 0 runs alone at its own level count. Once it has ended and the engine is idle, the map
// dimensions of the scoreboard follow the new coarsest level, and the later frames run at it.
task automatic edge_levels_feed();
  int stream;
  int levels;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    if (frame > 0 && dp_levels(frame) != dp_levels(frame - 1)) begin
      while (ended_frames.size() < frame) @(posedge clk);
      wait_idle();
      levels = dp_levels(frame);
      scoreboard.prior_maps[0].width = level_size(test_case.width, levels - 1);
      scoreboard.prior_maps[0].height = level_size(test_case.height, levels - 1);
      dp_config_write(DOF_FLOW_CFG_OFFSET, prior_flow_cfg(frame));
      $display("idle before frame %0d: LEVELS %0d, prior map of %0dx%0d words", frame, levels,
               scoreboard.prior_maps[0].width, scoreboard.prior_maps[0].height);
    end else if (frame >= 2) begin
      while (ended_frames.size() < frame - 1) @(posedge clk);
    end

    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    prior_expect(stream, frame, frame, dp_no_reference(frame), 1'b0,
                 dp_setting("prior_used", frame, 0) != 0);
    while (!(u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(0))) begin
      @(posedge clk);
    end
    if (frame + 1 < test_case.frames && dp_levels(frame + 1) == dp_levels(frame)) begin
      dp_config_write(DOF_FLOW_CFG_OFFSET, prior_flow_cfg(frame + 1));
    end
  end
endtask

task automatic test_edge_prior_levels();
  int unsigned cycles;
  int largest;
  int complete;
  int no_reference;
  int used;
  int last;
  logic [31:0] status;
  expected_frame_t frame;
  setup_case();
  if (!read_random_settings({case_root, "/", case_name, "/cfg"}) ||
      test_case.prior_enable == 0) begin
    fail($sformatf("case %s has no cfg with prior maps in %s", case_name, case_root));
    finish_test();
  end

  // pyramid regions of the largest level count, so that no level is taken for a stray write
  largest = 0;
  for (int index = 0; index < test_case.frames; index++) begin
    if (dp_levels(index) > largest) largest = dp_levels(index);
    cycles = line_cycles(test_case.width, dp_levels(index),
                         dp_setting("window_sel", index, test_case.window_sel),
                         dp_setting("iterations", index, test_case.iterations),
                         dof_pkg::WARP_ROWS, 32);
    if (!$test$plusargs("line_period") && cycles + cycles / 4 + 16 > line_period) begin
      line_period = cycles + cycles / 4 + 16;
    end
  end
  layout.levels = largest;
  layout.add_regions(u_dram.memory);
  $display("line period %0d for the slowest configuration", line_period);

  reset_all();
  program_registers(1'b0);
  dp_config_write(DOF_FLOW_CFG_OFFSET, prior_flow_cfg(0));
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  fork
    edge_levels_feed();
  join_none

  // the check of each frame takes the level count of that frame
  for (int index = 0; index < test_case.frames; index++) begin
    while (expected_frames.size() <= index) @(posedge clk);
    test_case.levels = dp_levels(expected_frames[index].case_frame);
    check_frame_end(expected_frames[index]);
  end
  wait_idle();

  complete = 0;
  no_reference = 0;
  used = 0;
  foreach (ended_frames[index]) begin
    frame = ended_frames[index];
    if (frame.expect_zero) no_reference++;
    else complete++;
    if (frame.prior_used) used++;
    layout.levels = dp_levels(frame.case_frame);
    void'(scoreboard.check_pyramid(case_name, frame.case_frame, frame.number,
                                   test_case.frame[frame.case_frame].pixels,
                                   dp_setting("input_12bit", frame.case_frame,
                                              test_case.input_12bit) != 0));
  end
  if (u_dram.memory.log_entries() != 0) begin
    fail($sformatf("%0d half-words written beyond one write per frame", u_dram.memory.log_entries()
         ));
  end
  if (u_dram.memory.partial_writes != 0) begin
    fail($sformatf("%0d half-words written with one strobe of two", u_dram.memory.partial_writes));
  end
  if (u_dram.memory.stray_writes != 0) begin
    fail($sformatf("%0d half-words written outside the flow, pyramid and prior rows",
                   u_dram.memory.stray_writes));
  end

  last = ended_frames.size() - 1;
  test_case.levels = dp_levels(ended_frames[last].case_frame);
  prior_check_reads();

  reg_expect(DOF_FRAMES_STARTED_OFFSET, test_case.frames, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_TRUNCATED_OFFSET, 0, "FRAMES_TRUNCATED");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference, "FRAMES_NO_REF");
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, 0, "FRAMES_ABORTED");
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, 0, "FRAMES_DROPPED");
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED");
  reg_expect(DOF_FRAMES_PRIOR_OFFSET, used, "FRAMES_PRIOR");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 0, "AXI_ERR_INFO");
  reg_expect(DOF_INT_STATUS_OFFSET, 32'h0, "INT_STATUS error bits", DOF_INT_ERROR_MASK);
  status = DOF_STATUS_REF_VALID_MASK | field(test_case.frames, DOF_STATUS_NEXT_FRAME_SHIFT);
  if (ended_frames[last].prior_enable && !ended_frames[last].expect_zero) begin
    status |= DOF_STATUS_PRIOR_VALID_MASK;
  end
  reg_expect(DOF_STATUS_OFFSET, status, "STATUS after the last frame");
endtask

// statistics records of one frame: STATS_FRAME, VALID_COUNT, then TILE_MEAN(0) to (63)
function automatic void edge_stats_values(int case_frame, logic [15:0] number, bit zero,
                                          output logic [31:0] values[$]);
  values.delete();
  values.push_back(DOF_STATS_FRAME_VALID_MASK | 32'(number));
  for (int index = 0; index < 1 + int'(DOF_TILES); index++) begin
    values.push_back(zero ? 32'h0 : test_case.frame[case_frame].stats[index]);
  end
endfunction

function automatic string edge_stats_name(int index);
  if (index == 0) return "STATS_FRAME";
  if (index == 1) return "VALID_COUNT";
  return $sformatf("TILE_MEAN(%0d)", index - 2);
endfunction

// Every frame of the case from a fresh engine, frame 0 without a reference and the others
// complete, then rst_n alone offset cycles after the last flow write response of the last frame.
// A negative offset lets that frame end and returns the cycles from the response to the rise of
// irq_frame.
int edge_started = 0;
int edge_complete = 0;
int edge_no_reference = 0;

task automatic edge_stats_run(int offset, output int irq_delay, output bit recorded);
  int stream;
  int records;
  int last;
  int shown;
  longint unsigned response;
  logic [31:0] last_frame;
  logic [31:0] status;
  logic [31:0] actual[$];
  logic [31:0] expected[$];
  logic [31:0] value;
  irq_delay = -1;
  recorded = 1'b0;
  last = test_case.frames - 1;
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  scoreboard.finished.delete();

  // nothing may be recorded after the previous run's clear
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if (status != 0) begin
    reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
    fail($sformatf("offset %0d: INT_STATUS 0x%08h and LAST_FRAME 0x%08h before the frames",
                   offset, status, last_frame));
    reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  end

  // a frame is queued once the frame two before it has ended, so that none is dropped
  for (int frame = 0; frame <= last; frame++) begin
    if (frame >= 2) begin
      wait_frame_interrupt(last_frame, status);
      edge_check_record(offset, frame - 2, last_frame);
    end
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    scoreboard.expect_rows(stream, frame, test_case.width, test_case.height);
  end
  edge_started += last + 1;
  edge_no_reference++;
  edge_complete += last - 1;
  wait_frame_interrupt(last_frame, status);
  edge_check_record(offset, last - 1, last_frame);
  records = scoreboard.finished.size();

  // the scoreboard takes a write response at its own edge or the next
  while (scoreboard.finished.size() == records) @(negedge clk);
  response = scoreboard.finished[records].done[test_case.height-1];
  if (offset < 0) begin
    while (irq_frame !== 1'b1) @(posedge clk);
    irq_delay = int'(cycle - response);
    wait_frame_interrupt(last_frame, status);
    edge_check_record(offset, last, last_frame);
    recorded = 1'b1;
  end else begin
    if (cycle > response + longint'(offset)) begin
      fail($sformatf("offset %0d: the last flow response at cycle %0d was seen at cycle %0d",
                     offset, response, cycle));
    end
    while (cycle < response + longint'(offset)) @(negedge clk);
    rst_n = 1'b0;
    repeat (reset_low_cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (RESET_SYNC_STAGES + 2) @(posedge clk);
    reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
    reg_read(DOF_INT_STATUS_OFFSET, status);
    recorded = last_frame === (field(last, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_COMPLETE);
    if (!recorded) edge_check_record(offset, last - 1, last_frame);
    if (((status & DOF_INT_FRAME_MASK) != 0) != recorded) begin
      fail($sformatf("offset %0d: INT_STATUS 0x%08h against LAST_FRAME 0x%08h", offset, status,
                     last_frame));
    end
  end
  if (recorded) edge_complete++;

  // every statistics register from the frame that LAST_FRAME names
  reg_read(DOF_STATS_FRAME_OFFSET, value);
  actual.push_back(value);
  reg_read(DOF_VALID_COUNT_OFFSET, value);
  actual.push_back(value);
  for (int tile = 0; tile < int'(DOF_TILES); tile++) begin
    reg_read(DOF_TILE_MEAN_OFFSET(tile), value);
    actual.push_back(value);
  end
  shown = recorded ? last : last - 1;
  edge_stats_values(shown, 16'(shown), shown == 0, expected);
  foreach (expected[index]) begin
    if (actual[index] !== expected[index]) begin
      fail($sformatf(
           "offset %0d: %s reads 0x%08h, expected 0x%08h of frame %0d (STATS_FRAME 0x%08h, VALID_COUNT 0x%08h)",
           offset, edge_stats_name(index), actual[index], expected[index], shown, actual[0],
           actual[1]));
      break;
    end
  end
  reg_expect(DOF_FRAMES_STARTED_OFFSET, edge_started, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, edge_complete, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, edge_no_reference, "FRAMES_NO_REF");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
endtask

// LAST_FRAME of a frame that ended: no reference for frame 0, complete for the others
function automatic void edge_check_record(int offset, int frame, logic [31:0] last_frame);
  logic [31:0] outcome;
  outcome = (frame == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE;
  if (last_frame !== (field(frame, DOF_LAST_FRAME_FRAME_SHIFT) | outcome)) begin
    fail($sformatf("offset %0d: LAST_FRAME 0x%08h, expected frame %0d with outcome %0d", offset,
                   last_frame, frame, outcome));
  end
endfunction

// With a fixed memory latency the records of the last frame change a fixed number of cycles after
// its last flow response, about 800 at a latency of 300, which two calibration runs measure. rst_n
// then falls every coarse step from that response on and in every cycle of a window around the
// rise of irq_frame.
task automatic test_edge_stats_reset();
  int delay[2];
  int unused;
  int step;
  int ahead;
  int behind;
  int first;
  int boundary;
  int offsets[$];
  bit recorded;
  bit previous;
  step = 256;
  ahead = 14;
  behind = 4;
  void'($value$plusargs("sweep_step=%d", step));
  void'($value$plusargs("sweep_ahead=%d", ahead));
  void'($value$plusargs("sweep_behind=%d", behind));
  setup_case();
  if (test_case.frames < 3) begin
    fail($sformatf("case %s has fewer than three frames", case_name));
    finish_test();
  end
  if (u_dram.latency_min != u_dram.latency_max || u_dram.reorder) begin
    fail("the statistics sweep needs a fixed memory latency");
    finish_test();
  end
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    edge_stats_run(-1, delay[pass], recorded);
    engine_reset_pulse(reset_low_cycles);
    repeat (RESET_SYNC_STAGES + 2) @(posedge clk);
    reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  end
  if (delay[0] != delay[1]) begin
    fail($sformatf("irq_frame rose %0d and %0d cycles after the last flow response", delay[0],
                   delay[1]));
  end

  // coarse steps, then every cycle of the window
  first = delay[0] - ahead;
  if (first < 2) first = 2;
  for (int offset = 2; offset < first; offset += step) offsets.push_back(offset);
  for (int offset = first; offset <= delay[0] + behind; offset++) offsets.push_back(offset);
  $display("irq_frame rose %0d cycles after the last flow response", delay[0]);
  $display("rst_n swept in steps of %0d from 2, then cycle by cycle from %0d to %0d", step, first,
           delay[0] + behind);

  boundary = -1;
  previous = 1'b0;
  foreach (offsets[index]) begin
    edge_stats_run(offsets[index], unused, recorded);
    $display("rst_n %0d cycles after the last flow response: last frame %s", offsets[index],
             recorded ? "recorded" : "lost");
    if (recorded && boundary < 0) boundary = offsets[index];
    if (!recorded && previous) begin
      fail($sformatf("last frame lost at offset %0d after recorded", offsets[index]));
    end
    previous = recorded;
  end
  if (boundary < 0 || !previous) begin
    fail($sformatf("the sweep to offset %0d did not cross the statistics event",
                   delay[0] + behind));
  end
endtask
