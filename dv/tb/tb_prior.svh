// frames of a prior_ case with the prior map in DRAM

int prior_map_index = 0;

function automatic bit prior_enabled(int frame);
  return dp_setting("prior_enable", frame, test_case.prior_enable) != 0;
endfunction

function automatic logic [31:0] prior_flow_cfg(int frame);
  return dp_flow_cfg(frame) | (prior_enabled(frame) ? DOF_FLOW_CFG_PRIOR_ENABLE_MASK : 32'h0);
endfunction

function automatic void prior_expect(int stream, int case_frame, int number, bit expect_zero,
                                     bit cut, bit prior_used);
  expected_frame_t frame;
  frame.stream = stream;
  frame.case_frame = case_frame;
  frame.number = number;
  frame.expect_zero = expect_zero;
  frame.check_words = 1'b1;
  frame.cut = cut;
  frame.prior_enable = prior_enabled(case_frame);
  frame.prior_used = prior_used;
  frame.prior_map = prior_map_index;
  expected_frames.push_back(frame);
  scoreboard.expect_rows(stream, number, test_case.width, cut ? test_case.cut_rows :
                         test_case.height);
endfunction

task automatic prior_wait_start_taken();
  logic [31:0] status;
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & DOF_STATUS_START_HELD_MASK) == 0) break;
    repeat (16) @(posedge clk);
  end
endtask

// Source frames alternate between two slots, so that a frame is written only after the
// front end has left the one two starts before it.
task automatic prior_start_source(int case_frame, int number);
  addr_t size;
  addr_t base;
  prior_wait_start_taken();
  size = (addr_t'(layout.src_pitch) * addr_t'(test_case.height) + 'hfff) & ~addr_t'('hfff);
  base = layout.src_base + addr_t'(number % 2) * (size + 'h1000);
  reg_write(DOF_SRC_BASE_LO_OFFSET, base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(base[39:32]));
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(base + addr_t'(y) * addr_t'(layout.src_pitch) + addr_t'(2 * x),
                           test_case.frame[case_frame].pixels[y*test_case.width+x]);
    end
  end
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
endtask

// A frame is started only after the frame two before it has ended, so that none is dropped
// while pending. The next frame's FLOW_CFG is written once this frame's start is taken.
task automatic prior_feed(bit memory_source, int pause_frame, bit move);
  int stream;
  int number;
  faults_t faults;
  number = 0;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    if (frame == pause_frame) begin
      while (ended_frames.size() < number) @(posedge clk);
      wait_idle();
      if (move) begin
        layout.move_prior();
        prior_map_index = 1;
        dp_config_write(DOF_PRIOR_OFFSET_OFFSET, layout.prior_offset[31:0]);
        $display("prior map moved to offset 0x%0h before frame %0d", layout.prior_offset, number);
      end else begin
        dp_config_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, memory_source));
        repeat (4) @(posedge clk);
        dp_config_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory_source));
        $display("ENABLE cleared and set while idle before frame %0d", number);
      end
    end
    if (number >= 2) begin
      while (ended_frames.size() < number - 1) @(posedge clk);
    end

    if (memory_source) begin
      prior_start_source(frame, number);
      stream = -1;
      prior_wait_start_taken();
    end else if (frame == test_case.cut_frame) begin
      stream = next_stream++;
      faults = u_stream.no_faults();
      faults.cut_rows = test_case.cut_rows;
      u_stream.queue_frame(stream, test_case.frame[frame].pixels, test_case.width,
                           test_case.height, line_period - test_case.width,
                           vblank_lines * line_period, faults);
    end else begin
      stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    end
    prior_expect(stream, frame, number, frame == 0 || dp_setting("no_reference", frame, 0) != 0,
                 frame == test_case.cut_frame, dp_setting("prior_used", frame, 0) != 0);
    number++;

    // the cut frame is followed by the whole frame again, which has no usable reference
    if (frame == test_case.cut_frame) begin
      while (ended_frames.size() < number - 1) @(posedge clk);
      stream = queue_case_frame(frame, vblank_lines);
      prior_expect(stream, frame, number, 1'b1, 1'b0, 1'b0);
      number++;
    end

    if (!memory_source) begin
      while (!(u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(0))) begin
        @(posedge clk);
      end
    end
    if (frame + 1 < test_case.frames) dp_config_write(DOF_FLOW_CFG_OFFSET, prior_flow_cfg(frame + 1));
  end
endtask

// A cut frame can read up to four rows past its own coarsest height before the cut is known.
function automatic int prior_rows_allowed(expected_frame_t frame);
  int rows;
  rows = level_size(frame_rows(frame), test_case.levels - 1);
  if (!frame.cut) return rows;
  rows += 4;
  return (rows > scoreboard.prior_maps[frame.prior_map].height) ?
      scoreboard.prior_maps[frame.prior_map].height : rows;
endfunction

// prior reads: one pass over the map of the frame before for every frame that uses it
task automatic prior_check_reads();
  int sweeps;
  longint unsigned previous_end;
  expected_frame_t frame;
  sweeps = 0;
  foreach (ended_frames[index]) begin
    frame = ended_frames[index];
    if (!frame.prior_used) continue;

    // the back end takes a frame only after the frame before has its last flow row
    previous_end = 0;
    foreach (scoreboard.finished[record]) begin
      if (scoreboard.finished[record].number != frame.number - 1) continue;
      foreach (scoreboard.finished[record].done[row]) begin
        if (scoreboard.finished[record].done[row] > previous_end) begin
          previous_end = scoreboard.finished[record].done[row];
        end
      end
    end
    if (sweeps < scoreboard.prior_sweeps.size() &&
        scoreboard.prior_sweeps[sweeps].first <= previous_end) begin
      fail($sformatf("prior reads of frame %0d began at cycle %0d, before the last flow row of frame %0d completed at %0d",
                     frame.number, scoreboard.prior_sweeps[sweeps].first, frame.number - 1,
                     previous_end));
    end

    if (sweeps >= scoreboard.prior_sweeps.size()) begin
      fail($sformatf("frame %0d used the prior map and read none of it", frame.number));
    end else if (scoreboard.prior_sweeps[sweeps].map != frame.prior_map ||
                 scoreboard.prior_sweeps[sweeps].buffer != (frame.number + 1) % 2 ||
                 scoreboard.prior_sweeps[sweeps].rows < level_size(
                     frame_rows(frame), test_case.levels - 1
                 ) || scoreboard.prior_sweeps[sweeps].rows > prior_rows_allowed(frame)) begin
      fail($sformatf(
           "prior reads of frame %0d: %0d rows of buffer %0d (place %0d), expected %0d rows of buffer %0d (place %0d)",
           frame.number, scoreboard.prior_sweeps[sweeps].rows,
           scoreboard.prior_sweeps[sweeps].buffer, scoreboard.prior_sweeps[sweeps].map,
           level_size(frame_rows(frame), test_case.levels - 1), (frame.number + 1) % 2,
           frame.prior_map));
    end else begin
      $display("prior reads of frame %0d: %0d rows of buffer %0d from cycle %0d", frame.number,
               scoreboard.prior_sweeps[sweeps].rows, scoreboard.prior_sweeps[sweeps].buffer,
               scoreboard.prior_sweeps[sweeps].first);
    end
    sweeps++;
  end
  if (scoreboard.prior_sweeps.size() != sweeps) begin
    fail($sformatf("%0d passes of prior reads for %0d frames that use the map",
                   scoreboard.prior_sweeps.size(), sweeps));
  end
endtask

// FRAMES_PRIOR, STATUS and the prior reads after the frames of test_flow and test_random, which
// run every frame of the case in order with the case's own PRIOR_ENABLE
task automatic check_prior_end();
  int used;
  logic [31:0] status;
  status = DOF_STATUS_REF_VALID_MASK | field(test_case.frames, DOF_STATUS_NEXT_FRAME_SHIFT);
  if (test_case.prior_enable != 0) begin
    used = 0;
    foreach (ended_frames[index]) if (ended_frames[index].prior_used) used++;
    reg_expect(DOF_FRAMES_PRIOR_OFFSET, used, "FRAMES_PRIOR");
    if (test_case.frames > 1) status |= DOF_STATUS_PRIOR_VALID_MASK;
    prior_check_reads();
  end
  reg_expect(DOF_STATUS_OFFSET, status, "STATUS after the last frame");
endtask

task automatic test_prior();
  int unsigned cycles;
  int pause_frame;
  bit move;
  bit memory_source;
  int total;
  int complete;
  int truncated;
  int no_reference;
  int used;
  int last;
  addr_t first_offset;
  logic [31:0] status;
  expected_frame_t frame;
  setup_case();
  if (!read_random_settings({case_root, "/", case_name, "/cfg"})) begin
    fail($sformatf("case %s has no cfg in %s", case_name, case_root));
    finish_test();
  end
  if (test_case.prior_enable == 0) begin
    fail($sformatf("case %s has no prior maps", case_name));
    finish_test();
  end
  memory_source = $test$plusargs("memory_source");
  pause_frame = -1;
  move = 1'b0;
  void'($value$plusargs("no_reference_frame=%d", pause_frame));
  if ($value$plusargs("move_prior_frame=%d", pause_frame)) move = 1'b1;
  if (pause_frame >= 0 && dp_setting("no_reference", pause_frame, 0) == 0) begin
    fail($sformatf("case %s expects a reference in frame %0d", case_name, pause_frame));
    finish_test();
  end
  if (memory_source && test_case.cut_frame >= 0) begin
    fail($sformatf("case %s cuts a frame, which a memory-source frame cannot", case_name));
    finish_test();
  end

  // line period for the slowest configuration of the case
  if (!$test$plusargs("line_period")) begin
    for (int index = 0; index < test_case.frames; index++) begin
      cycles = line_cycles(test_case.width, test_case.levels,
                           dp_setting("window_sel", index, test_case.window_sel),
                           dp_setting("iterations", index, test_case.iterations),
                           dof_pkg::WARP_ROWS, 32);
      if (cycles + cycles / 4 + 16 > line_period) line_period = cycles + cycles / 4 + 16;
    end
  end

  if (move) begin
    first_offset = layout.prior_offset;
    layout.move_prior();
    layout.add_prior_regions(u_dram.memory);
    void'(scoreboard.add_prior_map(layout));
    layout.prior_offset = first_offset;
  end
  $display("line period %0d for the slowest configuration, %s", line_period,
           memory_source ? "memory source" : "stream");

  reset_all();
  program_registers(memory_source);
  dp_config_write(DOF_FLOW_CFG_OFFSET, prior_flow_cfg(0));
  expect_no_error_irq = test_case.cut_frame < 0;
  start_row_irq_check(1'b1);
  fork
    prior_feed(memory_source, pause_frame, move);
  join_none

  total = test_case.frames + ((test_case.cut_frame >= 0) ? 1 : 0);
  for (int index = 0; index < total; index++) begin
    while (expected_frames.size() <= index) @(posedge clk);
    check_frame_end(expected_frames[index]);
  end
  wait_idle();

  // The pyramid of the cut frame is left to the truncation tests and dropped from the log
  // after the other pyramids have taken their own writes.
  complete = 0;
  truncated = 0;
  no_reference = 0;
  used = 0;
  foreach (ended_frames[index]) begin
    frame = ended_frames[index];
    if (frame.cut) truncated++;
    else if (frame.expect_zero) no_reference++;
    else complete++;
    if (frame.prior_used) used++;
    if (frame.cut) continue;
    void'(scoreboard.check_pyramid(case_name, frame.case_frame, frame.number,
                                   test_case.frame[frame.case_frame].pixels,
                                   dp_setting("input_12bit", frame.case_frame,
                                              test_case.input_12bit) != 0));
  end
  foreach (ended_frames[index]) begin
    if (!ended_frames[index].cut) continue;
    u_dram.memory.discard_log(layout.pyr_addr(ended_frames[index].number % 2, 0, 0, 0),
                              layout.pyr_addr(ended_frames[index].number % 2, 0, 0, 0) +
                              layout.pyr_offset[test_case.levels-1] +
                              addr_t'(layout.pyr_pitch[test_case.levels-1]) *
                              addr_t'(level_size(test_case.height, test_case.levels - 1)));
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

  prior_check_reads();

  // counters and flags at the end
  reg_expect(DOF_FRAMES_STARTED_OFFSET, total, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_TRUNCATED_OFFSET, truncated, "FRAMES_TRUNCATED");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference, "FRAMES_NO_REF");
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, 0, "FRAMES_ABORTED");
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, 0, "FRAMES_DROPPED");
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED");
  reg_expect(DOF_FRAMES_PRIOR_OFFSET, used, "FRAMES_PRIOR");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 0, "AXI_ERR_INFO");
  reg_expect(DOF_INT_STATUS_OFFSET, truncated != 0 ? DOF_INT_TRUNCATED_MASK : 32'h0,
             "INT_STATUS error bits", DOF_INT_ERROR_MASK);
  last = ended_frames.size() - 1;
  status = DOF_STATUS_REF_VALID_MASK | field(total, DOF_STATUS_NEXT_FRAME_SHIFT);
  if (ended_frames[last].prior_enable && !ended_frames[last].expect_zero) begin
    status |= DOF_STATUS_PRIOR_VALID_MASK;
  end
  reg_expect(DOF_STATUS_OFFSET, status, "STATUS after the last frame");
  if (!memory_source) begin
    reg_expect(DOF_BP_CYCLES_OFFSET, u_stream.backpressure.exists(ended_frames[last].stream
               ) ? 32'(u_stream.backpressure[ended_frames[last].stream]) : 0,
               "BP_CYCLES of the last frame");
  end
endtask
