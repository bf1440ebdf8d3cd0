// data path and configuration corners

// per-frame FLOW_CFG field of a sequence case, the case's own value where the cfg has none
function automatic int dp_setting(string key, int frame, int fallback);
  string name;
  name = $sformatf("%s%0d", key, frame);
  return random_settings.exists(name) ? int'(random_settings[name]) : fallback;
endfunction

function automatic int dp_levels(int frame);
  return dp_setting("levels", frame, test_case.levels);
endfunction

function automatic logic [31:0] dp_flow_cfg(int frame);
  return field(dp_levels(frame), DOF_FLOW_CFG_LEVELS_SHIFT) |
      field(dp_setting("window_sel", frame, test_case.window_sel), DOF_FLOW_CFG_WINDOW_SHIFT) |
      field(dp_setting("iterations", frame, test_case.iterations), DOF_FLOW_CFG_ITERATIONS_SHIFT) |
      field(dp_setting("input_12bit", frame, test_case.input_12bit),
            DOF_FLOW_CFG_INPUT_12BIT_SHIFT) |
      field(dp_setting("median_en", frame, test_case.median_en), DOF_FLOW_CFG_MEDIAN_EN_SHIFT) |
      field(dp_setting("conf_threshold", frame, test_case.conf_threshold),
            DOF_FLOW_CFG_CONF_THRESHOLD_SHIFT);
endfunction

// a frame has a reference when it is not the first and keeps the level count of the one before
function automatic bit dp_no_reference(int frame);
  return frame == 0 || dp_levels(frame) != dp_levels(frame - 1);
endfunction

// Regions near the top of the 40-bit space, with the largest pitches. The level offsets lie
// above 0xF0000000, so that buffer 1's base plus offset carries into bits 39:32, and the
// level-0 rows of buffer 0 cross 2^39 at row 4. The last flow row lies in the last 64 KB of
// the space, and source row 2 starts 64 bytes below a 4 GB boundary.
localparam int unsigned DP_LARGEST_PITCH = 32'hffc0;
localparam addr_t DP_OFFSET_BASE = 40'h00_f000_0000;

function automatic void dp_place_far(dof_tb_layout place, int levels);
  addr_t offset;
  addr_t size;
  offset = DP_OFFSET_BASE;
  for (int level = 0; level < levels; level++) begin
    place.pyr_offset[level] = offset;
    if (level == 0) place.pyr_pitch[level] = DP_LARGEST_PITCH;
    size = addr_t'(place.pyr_pitch[level]) * addr_t'(level_size(place.height, level));
    offset += (size + 'h103f) & ~addr_t'('h3f);
  end
  size = offset - DP_OFFSET_BASE;
  place.pyr_base[0] = 40'h80_0000_0000 - DP_OFFSET_BASE - 4 * addr_t'(DP_LARGEST_PITCH) - 'h40;
  place.pyr_base[1] = 40'hfe_3000_0000;
  place.flow_pitch = DP_LARGEST_PITCH;
  place.flow_base = 40'hff_ffff_ffff - addr_t'(place.height) * addr_t'(DP_LARGEST_PITCH) + 1;
  place.src_pitch = DP_LARGEST_PITCH;
  place.src_base = 40'h02_0000_0000 - 2 * addr_t'(DP_LARGEST_PITCH) - 'h40;
  $display(
      "far layout: pyramid bases 0x%010h and 0x%010h, level offsets from 0x%010h over 0x%0h bytes, flow base 0x%010h, source base 0x%010h, level-0, flow and source pitch 0x%0h",
      place.pyr_base[0], place.pyr_base[1], DP_OFFSET_BASE, size, place.flow_base,
      place.src_base, DP_LARGEST_PITCH);
endfunction

// Configuration writes of program_registers and of the sequences. With +reserved_bits every
// bit outside the fields of the register is written as one, the address bits 5:0 of bases,
// offsets and pitches among them. Such bits must read back as zero and change no access.
function automatic logic [31:0] dp_field_mask(logic [31:0] offset);
  if (offset == DOF_FRAME_SIZE_OFFSET) return DOF_FRAME_SIZE_WIDTH_MASK | DOF_FRAME_SIZE_HEIGHT_MASK;
  if (offset == DOF_FLOW_CFG_OFFSET) begin
    return DOF_FLOW_CFG_LEVELS_MASK | DOF_FLOW_CFG_WINDOW_MASK | DOF_FLOW_CFG_ITERATIONS_MASK |
        DOF_FLOW_CFG_INPUT_12BIT_MASK | DOF_FLOW_CFG_MEDIAN_EN_MASK |
        DOF_FLOW_CFG_PRIOR_ENABLE_MASK | DOF_FLOW_CFG_CONF_THRESHOLD_MASK;
  end
  if (offset == DOF_ROW_IRQ_OFFSET) return DOF_ROW_IRQ_INTERVAL_MASK;
  if (offset == DOF_INT_ENABLE_OFFSET) return DOF_INT_ALL_MASK;
  if (offset == DOF_CTRL_OFFSET) begin
    return DOF_CTRL_ENABLE_MASK | DOF_CTRL_SOURCE_MEMORY_MASK | DOF_CTRL_CFG_HOLD_MASK;
  end
  if (offset == DOF_FLOW_PITCH_OFFSET || offset == DOF_SRC_PITCH_OFFSET ||
      offset == DOF_PRIOR_PITCH_OFFSET ||
      (offset >= DOF_PYR_PITCH_OFFSET(0) && offset < DOF_PYR_PITCH_OFFSET(dof_pkg::MAX_LEVELS))) begin
    return DOF_PITCH_MASK;
  end
  if (offset == DOF_FLOW_BASE_HI_OFFSET || offset == DOF_SRC_BASE_HI_OFFSET ||
      offset == DOF_PYR_BASE_HI_OFFSET(0) || offset == DOF_PYR_BASE_HI_OFFSET(1)) begin
    return DOF_BASE_HI_MASK;
  end
  return DOF_BASE_LO_MASK;
endfunction

logic [31:0] dp_written[logic [31:0]];

task automatic dp_config_write(logic [31:0] offset, logic [31:0] value);
  logic [31:0] mask;
  mask = dp_field_mask(offset);
  if ((value & ~mask) != 0) fail($sformatf("value 0x%08h for 0x%03h outside its fields", value, offset));
  dp_written[offset] = value & mask;
  reg_write(offset, $test$plusargs("reserved_bits") ? value | ~mask : value);
endtask

task automatic dp_check_config_registers();
  logic [31:0] data;
  if (!$test$plusargs("reserved_bits")) return;
  foreach (dp_written[offset]) begin
    reg_read(offset, data);
    if (data !== dp_written[offset]) begin
      fail($sformatf("register 0x%03h reads 0x%08h after a write with reserved bits set, expected 0x%08h",
                     offset, data, dp_written[offset]));
    end
  end
  $display("%0d configuration registers written with every reserved bit set read back their fields",
           dp_written.num());
endtask

// With +noisy a memory-source frame carries random values in the ignored bits of every pixel,
// as hunt_queue_noisy_frame gives the stream
function automatic logic [15:0] dp_source_pixel(logic [15:0] pixel);
  logic [15:0] used;
  if (!$test$plusargs("noisy")) return pixel;
  used = test_case.input_12bit ? 16'h0fff : 16'h00ff;
  return (pixel & used) | (16'($urandom) & ~used);
endfunction

// FLOW_CFG changes from frame to frame. A change of LEVELS is written once the frame before
// has ended, and the frame after it has no reference. Any other change is written once the
// frame before has its first row accepted, as in hunt_config_switch. A frame is queued only
// after the frame two before it has ended, so that no frame waits as pending and is dropped.
task automatic dp_feed_sequence();
  int stream;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    if (frame > 0 && dp_levels(frame) != dp_levels(frame - 1)) begin
      while (ended_frames.size() < frame) @(posedge clk);
      wait_idle();
      dp_config_write(DOF_FLOW_CFG_OFFSET, dp_flow_cfg(frame));
    end
    if (frame >= 2) begin
      while (ended_frames.size() < frame - 1) @(posedge clk);
    end
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, frame, dp_no_reference(frame));
    if (frame + 1 == test_case.frames || dp_levels(frame + 1) != dp_levels(frame)) continue;
    while (!(u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(0))) begin
      @(posedge clk);
    end
    dp_config_write(DOF_FLOW_CFG_OFFSET, dp_flow_cfg(frame + 1));
  end
endtask

task automatic test_dp_sequence();
  int unsigned cycles;
  int levels;
  int last;
  int no_reference;
  int pass;
  logic [31:0] value;
  setup_case();
  if (!read_random_settings({case_root, "/", case_name, "/cfg"})) begin
    fail($sformatf("case %s has no cfg in %s", case_name, case_root));
    finish_test();
  end
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;

  // regions of the largest level count, and a line period for the slowest configuration
  levels = 0;
  no_reference = 0;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    if (dp_levels(frame) > levels) levels = dp_levels(frame);
    if (dp_no_reference(frame)) no_reference++;
    if (!$test$plusargs("line_period")) begin
      cycles = line_cycles(test_case.width, dp_levels(frame),
                           dp_setting("window_sel", frame, test_case.window_sel),
                           dp_setting("iterations", frame, test_case.iterations),
                           dof_pkg::WARP_ROWS, 32);
      if (cycles + cycles / 4 + 16 > line_period) line_period = cycles + cycles / 4 + 16;
    end
  end
  if (levels > int'(dof_pkg::MAX_LEVELS)) begin
    fail($sformatf("case %s needs %0d levels", case_name, levels));
    finish_test();
  end
  layout.levels = levels;
  layout.add_regions(u_dram.memory);
  $display("line period %0d cycles for the slowest configuration, %0d frames without a reference",
           line_period, no_reference);

  reset_all();
  program_registers(1'b0);
  dp_config_write(DOF_FLOW_CFG_OFFSET, dp_flow_cfg(0));
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  fork
    dp_feed_sequence();
  join_none
  for (int index = 0; index < test_case.frames; index++) begin
    while (expected_frames.size() <= index) @(posedge clk);
    check_frame_end(expected_frames[index]);
  end
  wait_idle();

  // each pyramid at its own frame's level count and input depth
  foreach (ended_frames[index]) begin
    layout.levels = dp_levels(ended_frames[index].case_frame);
    void'(scoreboard.check_pyramid(
        case_name,
        ended_frames[index].case_frame,
        ended_frames[index].number,
        test_case.frame[ended_frames[index].case_frame].pixels,
        dp_setting("input_12bit", ended_frames[index].case_frame, test_case.input_12bit) != 0
    ));
  end
  check_log_empty();
  check_counters(test_case.frames, test_case.frames - no_reference, no_reference);
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(
             test_case.frames, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS after the last frame");

  // With +check_line_cycles the schedule rate of the last configuration must be the formula's
  // for one pass length P of at least 16. The loop latency that sets P is not specified, so
  // every P up to 64 is tried.
  hunt_shape_final();
  if (!$test$plusargs("check_line_cycles")) return;
  last = test_case.frames - 1;
  reg_read(DOF_LINE_CYCLES_OFFSET, value);
  pass = 0;
  for (int candidate = 16; candidate <= 64 && pass == 0; candidate++) begin
    cycles = line_cycles(test_case.width, dp_levels(last),
                         dp_setting("window_sel", last, test_case.window_sel),
                         dp_setting("iterations", last, test_case.iterations),
                         dof_pkg::WARP_ROWS, candidate);
    if (value === 32'(cycles)) pass = candidate;
  end
  if (pass == 0) begin
    fail($sformatf("LINE_CYCLES %0d fits no pass length of 16 to 64, the formula gives %0d at 16",
                   value, line_cycles(test_case.width, dp_levels(last),
                                      dp_setting("window_sel", last, test_case.window_sel),
                                      dp_setting("iterations", last, test_case.iterations),
                                      dof_pkg::WARP_ROWS, 16)));
  end
  else $display("LINE_CYCLES %0d, the formula's for P = %0d", value, pass);
endtask

// One register change while idle before each frame of a case whose frame 2 repeats frame 0.
// Changes of the flow and source placement, of ROW_IRQ, of the layout of levels at or above
// LEVELS, and of a field written away and back must keep the reference. A changed pyramid
// base, or PYR_OFFSET or PYR_PITCH of a level below LEVELS, must drop it for one frame.
localparam int DP_LAYOUT_FRAMES = 12;

function automatic bit dp_layout_keeps(int frame);
  return !(frame == 0 || frame == 6 || frame == 8 || frame == 9 || frame == 10);
endfunction

task automatic dp_layout_step(int frame);
  string what;
  case (frame)
    2: begin
      layout.flow_base += 'h1_0000;
      layout.flow_pitch += 64;
      dp_config_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
      dp_config_write(DOF_FLOW_PITCH_OFFSET, layout.flow_pitch);
      what = "FLOW_BASE and FLOW_PITCH moved";
    end
    3: begin
      for (int level = test_case.levels; level < int'(dof_pkg::MAX_LEVELS); level++) begin
        layout.pyr_offset[level] += 'h4_0000;
        layout.pyr_pitch[level] += 128;
        dp_config_write(DOF_PYR_OFFSET_OFFSET(level), layout.pyr_offset[level][31:0]);
        dp_config_write(DOF_PYR_PITCH_OFFSET(level), layout.pyr_pitch[level]);
      end
      what = "PYR_OFFSET and PYR_PITCH of the levels at or above LEVELS moved";
    end
    4: begin
      layout.src_base += 'h2_0000;
      layout.src_pitch += 64;
      dp_config_write(DOF_SRC_BASE_LO_OFFSET, layout.src_base[31:0]);
      dp_config_write(DOF_SRC_PITCH_OFFSET, layout.src_pitch);
      row_irq = 3;
      scoreboard.row_interval = row_irq;
      dp_config_write(DOF_ROW_IRQ_OFFSET, row_irq);
      what = "SRC_BASE, SRC_PITCH and ROW_IRQ changed";
    end
    5: begin
      dp_config_write(DOF_FRAME_SIZE_OFFSET, frame_size_value() + field(16, DOF_FRAME_SIZE_WIDTH_SHIFT));
      dp_config_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() + field(1, DOF_FLOW_CFG_LEVELS_SHIFT));
      dp_config_write(DOF_PYR_PITCH_OFFSET(0), layout.pyr_pitch[0] + 64);
      dp_config_write(DOF_FRAME_SIZE_OFFSET, frame_size_value());
      dp_config_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
      dp_config_write(DOF_PYR_PITCH_OFFSET(0), layout.pyr_pitch[0]);
      what = "WIDTH, LEVELS and PYR_PITCH(0) written away and back";
    end
    6: begin
      layout.pyr_pitch[test_case.levels-1] += 64;
      dp_config_write(DOF_PYR_PITCH_OFFSET(test_case.levels - 1), layout.pyr_pitch[test_case.levels-1]);
      what = "PYR_PITCH of the coarsest level moved";
    end
    8: begin
      layout.pyr_offset[0] += 'h8_0000;
      dp_config_write(DOF_PYR_OFFSET_OFFSET(0), layout.pyr_offset[0][31:0]);
      what = "PYR_OFFSET(0) moved";
    end
    9: begin
      layout.pyr_base[0] += 'h100_0000;
      dp_config_write(DOF_PYR_BASE_LO_OFFSET(0), layout.pyr_base[0][31:0]);
      what = "PYR_BASE0 moved before a frame that writes buffer 1";
    end
    10: begin
      layout.pyr_base[1] += 'h1_0000_0000;
      dp_config_write(DOF_PYR_BASE_HI_OFFSET(1), 32'(layout.pyr_base[1][39:32]));
      what = "PYR_BASE1_HI moved before a frame that writes buffer 0";
    end
    default: what = "no change";
  endcase
  layout.add_regions(u_dram.memory);
  $display("before frame %0d: %s, reference %s", frame, what,
           dp_layout_keeps(frame) ? "kept" : "dropped");
endtask

task automatic test_dp_layout_change();
  int stream;
  int case_frame;
  int complete;
  setup_case();
  if (test_case.frames < 3 || test_case.levels >= int'(dof_pkg::MAX_LEVELS)) begin
    fail($sformatf("case %s needs three frames and fewer levels than MAX_LEVELS", case_name));
    finish_test();
  end
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  complete = 0;
  for (int number = 0; number < DP_LAYOUT_FRAMES; number++) begin
    if (number > 0) begin
      wait_idle();
      void'(scoreboard.check_pyramid(
          case_name,
          expected_frames[number-1].case_frame,
          number - 1,
          test_case.frame[expected_frames[number-1].case_frame].pixels,
          test_case.input_12bit != 0
      ));
      dp_layout_step(number);
    end
    case_frame = (number == 0) ? 0 : 2 - number % 2;
    stream = queue_case_frame(case_frame, (number == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, case_frame, number, !dp_layout_keeps(number));
    if (dp_layout_keeps(number)) complete++;
    check_frame_end(expected_frames[number]);
  end
  wait_idle();
  void'(scoreboard.check_pyramid(
      case_name,
      expected_frames[DP_LAYOUT_FRAMES-1].case_frame,
      DP_LAYOUT_FRAMES - 1,
      test_case.frame[expected_frames[DP_LAYOUT_FRAMES-1].case_frame].pixels,
      test_case.input_12bit != 0
  ));
  check_log_empty();
  check_counters(DP_LAYOUT_FRAMES, complete, DP_LAYOUT_FRAMES - complete);
  hunt_shape_final();
endtask

// The frames of +case and then those of +case2, one configuration with different content, at one
// fixed memory latency. Every word of both is checked, and every row must complete at the same
// cycle after its frame start in both passes.
task automatic test_dp_schedule();
  dof_tb_case cases[2];
  string names[2];
  longint unsigned offsets[$];
  longint unsigned offset;
  int stream;
  int mismatches;
  names[0] = case_name;
  names[1] = "";
  void'($value$plusargs("case2=%s", names[1]));
  u_dram.latency_min = (u_dram.latency_min == u_dram.latency_max) ? u_dram.latency_min : 200;
  u_dram.latency_max = u_dram.latency_min;
  u_dram.ready_percent = 100;
  u_dram.gap_percent = 0;
  u_dram.reorder = 1'b0;
  u_apb.gap_percent = 0;
  setup_case();
  cases[0] = test_case;
  cases[1] = new();
  if (!cases[1].load(case_root, names[1])) begin
    fail($sformatf("case %s cannot be loaded from %s", names[1], case_root));
    finish_test();
  end
  if (cases[1].width != cases[0].width || cases[1].height != cases[0].height ||
      cases[1].levels != cases[0].levels || cases[1].window_sel != cases[0].window_sel ||
      cases[1].iterations != cases[0].iterations || cases[1].input_12bit != cases[0].input_12bit ||
      cases[1].median_en != cases[0].median_en ||
      cases[1].conf_threshold != cases[0].conf_threshold || cases[1].frames != cases[0].frames) begin
    fail($sformatf("cases %s and %s differ in their configuration", names[0], names[1]));
    finish_test();
  end
  expect_no_error_irq = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    test_case = cases[pass];
    case_name = names[pass];
    check_row_irq = 1'b0;
    reset_all();
    u_dram.memory.clear_log();
    scoreboard.reset_rows();
    scoreboard.finished.delete();
    expected_frames.delete();
    ended_frames.delete();
    program_registers(1'b0);
    start_row_irq_check();
    for (int frame = 0; frame < test_case.frames; frame++) begin
      stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
      expect_frame(stream, frame, frame, frame == 0);
    end
    foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
    wait_idle();
    check_pyramids_and_log();

    mismatches = 0;
    foreach (scoreboard.finished[index]) begin
      stream = scoreboard.finished[index].stream;
      for (int row = 0; row < scoreboard.finished[index].height; row++) begin
        offset = scoreboard.finished[index].done[row] - u_stream.first_accept[stream];
        if (pass == 0) begin
          offsets.push_back(offset);
        end else if (offsets.size() != 0) begin
          if (offsets[0] != offset) begin
            mismatches++;
            if (mismatches == 1) begin
              $display(
                  "schedule: frame %0d row %0d of %s completes %0d cycles after its start, %0d in %s",
                  scoreboard.finished[index].number, row, names[1], offset, offsets[0], names[0]);
            end
          end
          void'(offsets.pop_front());
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d rows complete at a different cycle", mismatches));
  end
endtask
