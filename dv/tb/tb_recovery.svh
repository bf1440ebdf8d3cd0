// error, recovery and review-case sequences, checked frame by frame

longint unsigned beat_cycles[$];
longint unsigned tuser_cycles[$];
longint unsigned request_cycles[$];
longint unsigned stall_cycles = 0;
logic aw_waiting = 1'b0;
logic ar_waiting = 1'b0;
logic [31:0] last_frame_seen[$];
bit watch_last_frame = 1'b0;

// accepted beats, stalls and newly presented AXI requests
always @(posedge clk) begin
  if (s_axis_tvalid && s_axis_tready) begin
    beat_cycles.push_back(cycle);
    if (s_axis_tuser) tuser_cycles.push_back(cycle);
  end
  if (s_axis_tvalid && rst_n && !s_axis_tready) stall_cycles++;
  if ((m_axi_awvalid && !aw_waiting) || (m_axi_arvalid && !ar_waiting)) begin
    request_cycles.push_back(cycle);
  end
  aw_waiting <= m_axi_awvalid && !m_axi_awready;
  ar_waiting <= m_axi_arvalid && !m_axi_arready;
end

// pready against the two synchronizers as modelled from the pins. The ports
// close from the second stage, so a transfer may still complete at the first
// two edges that sample a pin low. The model starts released, because the
// synchronizer flops start from any value and may hold the ports open until
// the pin has been sampled low twice.
logic [RESET_SYNC_STAGES-1:0] engine_sync = '1;
logic [RESET_SYNC_STAGES-1:0] register_sync = '1;
logic engine_open;
logic register_open;

assign engine_open   = &engine_sync[RESET_SYNC_STAGES-1:1];
assign register_open = &register_sync[RESET_SYNC_STAGES-1:1];

always @(posedge clk) begin
  if (psel && penable && pready === 1'b1 && !(engine_open && register_open)) begin
    fail($sformatf(
         "APB access to 0x%03h completed at cycle %0d inside a reset (pins %b%b, synchronizers %b %b)",
         paddr,
         cycle,
         rst_n,
         presetn,
         engine_sync,
         register_sync
         ));
  end
  engine_sync   <= {engine_sync[RESET_SYNC_STAGES-2:0], rst_n};
  register_sync <= {register_sync[RESET_SYNC_STAGES-2:0], presetn};
end

// no transfer accepted or acknowledged until the engine's synchronizer has released
always @(posedge clk) begin
  if (!engine_open &&
      (s_axis_tready === 1'b1 || m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1 ||
       m_axi_arvalid === 1'b1 || m_axi_bready === 1'b1 || m_axi_rready === 1'b1)) begin
    fail($sformatf(
         "a port handshake is open at cycle %0d inside the engine reset: tready %b awvalid %b wvalid %b arvalid %b bready %b rready %b (pin %b, synchronizer %b)",
         cycle,
         s_axis_tready,
         m_axi_awvalid,
         m_axi_wvalid,
         m_axi_arvalid,
         m_axi_bready,
         m_axi_rready,
         rst_n,
         engine_sync
         ));
  end
end

function automatic int unsigned beats_since(longint unsigned first);
  int unsigned count;
  count = 0;
  foreach (beat_cycles[index]) if (beat_cycles[index] >= first) count++;
  return count;
endfunction

function automatic int unsigned requests_after(longint unsigned first);
  int unsigned count;
  count = 0;
  foreach (request_cycles[index]) if (request_cycles[index] > first) count++;
  return count;
endfunction

function automatic dof_tb_case load_case(string name);
  dof_tb_case loaded;
  loaded = new();
  if (!loaded.load(case_root, name)) begin
    fail($sformatf("case %s cannot be loaded from %s", name, case_root));
    return null;
  end
  if (loaded.v_range != int'(dof_pkg::V_RANGE) || loaded.levels > int'(dof_pkg::MAX_LEVELS) ||
      loaded.width > int'(dof_pkg::MAX_WIDTH)) begin
    fail($sformatf("case %s does not fit the build", name));
  end
  return loaded;
endfunction

function automatic int unsigned case_line_period(dof_tb_case frame_case);
  int unsigned cycles;
  int unsigned period;
  cycles = line_cycles(
      frame_case.width,
      frame_case.levels,
      frame_case.window_sel,
      frame_case.iterations,
      dof_pkg::WARP_ROWS,
      32
  );
  period = cycles + cycles / 4 + 16;
  if (period < frame_case.width + 32) period = frame_case.width + 32;
  return period;
endfunction

function automatic logic [31:0] case_frame_size(dof_tb_case frame_case);
  return field(frame_case.width, DOF_FRAME_SIZE_WIDTH_SHIFT) |
      field(frame_case.height, DOF_FRAME_SIZE_HEIGHT_SHIFT);
endfunction

function automatic logic [31:0] case_flow_cfg(dof_tb_case frame_case);
  return field(frame_case.levels, DOF_FLOW_CFG_LEVELS_SHIFT) |
      field(frame_case.window_sel, DOF_FLOW_CFG_WINDOW_SHIFT) |
      field(frame_case.iterations, DOF_FLOW_CFG_ITERATIONS_SHIFT) |
      field(frame_case.input_12bit, DOF_FLOW_CFG_INPUT_12BIT_SHIFT) |
      field(frame_case.median_en, DOF_FLOW_CFG_MEDIAN_EN_SHIFT) |
      field(frame_case.prior_enable, DOF_FLOW_CFG_PRIOR_ENABLE_SHIFT) |
      field(frame_case.conf_threshold, DOF_FLOW_CFG_CONF_THRESHOLD_SHIFT);
endfunction

// Expected prior words and LAST_FRAME.PRIOR of the recovery tests, by frame number. The map
// is placed by the layout (place_prior) and registered with the scoreboard as map 0.
logic [31:0] prior_expected[int][$];
bit prior_used_expected[int];
int prior_case_frame[int];

// The map that a frame must write: the case's words of the frame, or zeros for a frame
// without a usable reference. used is the expected LAST_FRAME.PRIOR.
function automatic void expect_prior(dof_tb_expect frame, int case_frame, bit used,
                                     bit cut = 1'b0);
  prior_used_expected[frame.number] = used;
  if (frame.source.prior_enable == 0 || frame.layout.prior_pitch == 0) return;
  prior_case_frame[frame.number] = case_frame;
  prior_expected[frame.number] = cut ? frame.source.cut_prior :
      frame.source.frame[case_frame].prior;
endfunction

function automatic logic [31:0] prior_record(int number, logic [31:0] outcome);
  return record(number, outcome) |
      ((prior_used_expected.exists(number) && prior_used_expected[number]) ?
       DOF_LAST_FRAME_PRIOR_MASK : 32'h0);
endfunction

task automatic check_prior_words(dof_tb_expect frame);
  logic [31:0] expected[$];
  expected = prior_expected[frame.number];
  void'(scoreboard.check_prior(frame.source.name, prior_case_frame[frame.number], frame.number, 0,
                               expected, int'(level_size(frame.rows, frame.source.levels - 1)),
                               frame.zero));
endtask

// the whole configuration of one case and layout, CTRL last
task automatic program_config(dof_tb_case frame_case, dof_tb_layout frame_layout,
                              bit memory_source);
  reg_write(DOF_FRAME_SIZE_OFFSET, case_frame_size(frame_case));
  reg_write(DOF_FLOW_CFG_OFFSET, case_flow_cfg(frame_case));
  reg_write(DOF_ROW_IRQ_OFFSET, row_irq);
  for (int buffer = 0; buffer < 2; buffer++) begin
    reg_write(DOF_PYR_BASE_LO_OFFSET(buffer), frame_layout.pyr_base[buffer][31:0]);
    reg_write(DOF_PYR_BASE_HI_OFFSET(buffer), 32'(frame_layout.pyr_base[buffer][39:32]));
  end
  reg_write(DOF_FLOW_BASE_LO_OFFSET, frame_layout.flow_base[31:0]);
  reg_write(DOF_FLOW_BASE_HI_OFFSET, 32'(frame_layout.flow_base[39:32]));
  reg_write(DOF_FLOW_PITCH_OFFSET, frame_layout.flow_pitch);
  reg_write(DOF_SRC_BASE_LO_OFFSET, frame_layout.src_base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(frame_layout.src_base[39:32]));
  reg_write(DOF_SRC_PITCH_OFFSET, frame_layout.src_pitch);
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    reg_write(DOF_PYR_OFFSET_OFFSET(level), frame_layout.pyr_offset[level][31:0]);
    reg_write(DOF_PYR_PITCH_OFFSET(level), frame_layout.pyr_pitch[level]);
  end
  if (frame_layout.prior_pitch != 0) begin
    reg_write(DOF_PRIOR_OFFSET_OFFSET, frame_layout.prior_offset[31:0]);
    reg_write(DOF_PRIOR_PITCH_OFFSET, frame_layout.prior_pitch);
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory_source));
endtask

function automatic faults_t clean();
  return u_stream.no_faults();
endfunction

function automatic int queue_stream(dof_tb_case frame_case, int case_frame,
                                    int unsigned blank_lines, faults_t faults);
  int stream;
  stream = next_stream++;
  u_stream.queue_frame(stream, frame_case.frame[case_frame].pixels, frame_case.width,
                       frame_case.height, line_period - frame_case.width, blank_lines * line_period,
                       faults);
  return stream;
endfunction

// a frame that ends complete, truncated or without a reference writes flow rows
function automatic dof_tb_expect expect_end(dof_tb_case frame_case, dof_tb_layout frame_layout,
                                            int stream, int case_frame, int number,
                                            logic [31:0] outcome, bit cut = 1'b0);
  dof_tb_expect frame;
  frame = new(
      frame_case,
      frame_layout,
      case_frame,
      number,
      int'(outcome),
      outcome == DOF_OUTCOME_NO_REFERENCE || (cut && case_frame == 0),
      cut
  );
  frame.stream = stream;
  if (outcome == DOF_OUTCOME_COMPLETE || outcome == DOF_OUTCOME_TRUNCATED ||
      outcome == DOF_OUTCOME_NO_REFERENCE) begin
    scoreboard.expect_rows(stream, number, frame_case.width, frame.rows, frame_layout);
  end
  return frame;
endfunction

task automatic check_words(dof_tb_expect frame);
  logic [31:0] actual;
  logic [31:0] want;
  int mismatches;
  int missing;
  mismatches = 0;
  missing = 0;
  for (int y = 0; y < frame.rows; y++) begin
    for (int x = 0; x < frame.layout.width; x++) begin
      want = frame.zero ? 32'h0 : frame.words[y*frame.layout.width+x];
      if (!u_dram.memory.pop32(frame.layout.flow_addr(x, y), actual)) begin
        missing++;
        if (missing == 1) $display("flow %s: word x %0d y %0d never written", frame.name, x, y);
      end else if (actual !== want) begin
        mismatches++;
        if (mismatches == 1) begin
          $display("flow %s: first mismatch x %0d y %0d expected %08h actual %08h", frame.name, x,
                   y, want, actual);
        end
      end
    end
  end
  if (mismatches != 0 || missing != 0) begin
    fail($sformatf(
         "flow %s: %0d mismatching and %0d missing words of %0d",
         frame.name,
         mismatches,
         missing,
         frame.rows * frame.layout.width
         ));
  end else begin
    $display("flow %s: %0d words match%s", frame.name, frame.rows * frame.layout.width,
             frame.zero ? " (all zero)" : "");
    if (!frame.zero) cover_words(frame.words, frame.source.conf_threshold);
  end
endtask

// statistics of the frame, with STATS_FRAME read before and after the tiles
task automatic check_frame_statistics(dof_tb_expect frame);
  logic [31:0] stats_first;
  logic [31:0] stats_last;
  logic [31:0] value;
  logic [31:0] want;
  int mismatches;
  reg_read(DOF_STATS_FRAME_OFFSET, stats_first);
  reg_expect(DOF_VALID_COUNT_OFFSET, frame.zero ? 32'h0 : frame.stats[0], $sformatf(
             "VALID_COUNT of %s", frame.name));
  mismatches = 0;
  for (int tile = 0; tile < int'(DOF_TILES); tile++) begin
    reg_read(DOF_TILE_MEAN_OFFSET(tile), value);
    want = frame.zero ? 32'h0 : frame.stats[1+tile];
    if (value !== want) begin
      mismatches++;
      if (mismatches == 1) begin
        $display("statistics %s: first mismatch tile %0d expected %08h actual %08h", frame.name,
                 tile, want, value);
      end
    end
  end
  reg_read(DOF_STATS_FRAME_OFFSET, stats_last);
  if (stats_first !== (DOF_STATS_FRAME_VALID_MASK | 32'(frame.number[15:0])) ||
      stats_last !== stats_first) begin
    fail($sformatf(
         "STATS_FRAME of %s reads 0x%08h before the tiles and 0x%08h after, expected 0x%08h",
         frame.name,
         stats_first,
         stats_last,
         DOF_STATS_FRAME_VALID_MASK | 32'(frame.number[15:0])
         ));
  end
  if (mismatches != 0) begin
    fail($sformatf("statistics %s: %0d of %0d tile means differ", frame.name, mismatches, DOF_TILES
         ));
  end
endtask

// pyramid rows of the frame's buffer, for the rows that it received
function automatic void check_frame_pyramid(dof_tb_expect frame);
  dof_tb_image pyramid[$];
  logic [15:0] actual;
  int mismatches;
  int missing;
  int buffer;
  build_pyramid(frame.pixels, frame.layout.width, frame.rows, frame.layout.levels,
                frame.source.input_12bit != 0, pyramid);
  buffer = frame.number % 2;
  mismatches = 0;
  missing = 0;
  foreach (pyramid[level]) begin
    for (int y = 0; y < pyramid[level].height; y++) begin
      for (int x = 0; x < pyramid[level].width; x++) begin
        if (!u_dram.memory.pop16(frame.layout.pyr_addr(buffer, level, x, y), actual)) begin
          missing++;
          if (missing == 1) begin
            $display("pyramid %s: level %0d x %0d y %0d never written", frame.name, level, x, y);
          end
        end else if (actual !== 16'(pyramid[level].at(x, y))) begin
          mismatches++;
          if (mismatches == 1) begin
            $display("pyramid %s: first mismatch level %0d x %0d y %0d expected %04h actual %04h",
                     frame.name, level, x, y, 16'(pyramid[level].at(x, y)), actual);
          end
        end
      end
    end
  end
  if (mismatches != 0 || missing != 0) begin
    fail($sformatf(
         "pyramid %s: %0d mismatching and %0d missing pixels", frame.name, mismatches, missing));
  end else begin
    $display("pyramid %s: buffer %0d, %0d levels of %0d rows and up match", frame.name, buffer,
             frame.layout.levels, frame.rows);
  end
endfunction

// a generous bound on the time from queueing a frame to its end
function automatic longint unsigned frame_limit(int rows);
  longint unsigned lines;
  longint unsigned limit;
  lines = 64'(rows) + 64'(2 * vblank_lines) + 64;
  limit = 4 * lines * 64'(line_period) + 20000;

  // below the watchdog, so that a hang is reported by the check that waits
  if (limit > watchdog_cycles / 4 * 3) limit = watchdog_cycles / 4 * 3;
  return limit;
endfunction

// outcome, words, statistics, progress and pyramid at the frame's interrupt; INT_STATUS as
// read at the interrupt is left in end_status
logic [31:0] end_status = '0;

task automatic check_end(dof_tb_expect frame);
  logic [31:0] last_frame;
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(frame.rows);
  while (irq_frame !== 1'b1 && cycle < limit) @(posedge clk);
  if (irq_frame !== 1'b1) begin
    reg_read(DOF_STATUS_OFFSET, status);
    fail($sformatf(
         "%s never ended: no FRAME interrupt within %0d cycles, STATUS 0x%08h",
         frame.name,
         frame_limit(
             frame.rows
         ),
         status
         ));
    finish_test();
  end
  wait_frame_interrupt(last_frame, status);
  end_status = status;
  $display("%s ended at cycle %0d, LAST_FRAME 0x%08h, INT_STATUS 0x%08h", frame.name, cycle,
           last_frame, status);
  if (last_frame !== prior_record(frame.number, 32'(frame.outcome))) begin
    fail($sformatf(
         "LAST_FRAME 0x%08h at the end of %s, expected outcome %0d",
         last_frame,
         frame.name,
         frame.outcome
         ));
  end
  if (frame.outcome == int'(DOF_OUTCOME_ABORTED)) return;
  check_row_progress(frame.stream, frame.number, frame.rows, frame.name);
  check_words(frame);
  if (prior_expected.exists(frame.number)) check_prior_words(frame);
  check_frame_statistics(frame);
  report_timing(frame.stream, frame.number);
  check_frame_pyramid(frame);
endtask

task automatic wait_abort_interrupt(string what);
  longint unsigned limit;
  logic [31:0] status;
  limit = cycle + frame_limit(2 * test_case.height);
  while (irq_frame !== 1'b1 && cycle < limit) @(posedge clk);
  if (irq_frame !== 1'b1) begin
    reg_read(DOF_STATUS_OFFSET, status);
    fail($sformatf(
         "%s: no FRAME interrupt within %0d cycles, STATUS 0x%08h",
         what,
         frame_limit(
             2 * test_case.height
         ),
         status
         ));
    finish_test();
  end
endtask

task automatic check_counters_all(int started, int complete, int truncated, int aborted,
                                  int dropped, int no_reference, int rejected, string when);
  reg_expect(DOF_FRAMES_STARTED_OFFSET, started, {"FRAMES_STARTED ", when});
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete, {"FRAMES_COMPLETE ", when});
  reg_expect(DOF_FRAMES_TRUNCATED_OFFSET, truncated, {"FRAMES_TRUNCATED ", when});
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, aborted, {"FRAMES_ABORTED ", when});
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, dropped, {"FRAMES_DROPPED ", when});
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference, {"FRAMES_NO_REF ", when});
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, rejected, {"FRAMES_REJECTED ", when});
endtask

task automatic check_stream_counters(int short_lines, int long_lines, int extra_rows,
                                     int stray_pixels, string when);
  reg_expect(DOF_SHORT_LINES_OFFSET, short_lines, {"SHORT_LINES ", when});
  reg_expect(DOF_LONG_LINES_OFFSET, long_lines, {"LONG_LINES ", when});
  reg_expect(DOF_EXTRA_ROWS_OFFSET, extra_rows, {"EXTRA_ROWS ", when});
  reg_expect(DOF_STRAY_PIXELS_OFFSET, stray_pixels, {"STRAY_PIXELS ", when});
endtask

// error bits of INT_STATUS exactly, and irq_error with every source enabled
task automatic check_error_bits(logic [31:0] expected, string when);
  logic [31:0] status;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_ERROR_MASK) !== expected) begin
    fail($sformatf(
         "INT_STATUS error bits 0x%08h %s, expected 0x%08h",
         status & DOF_INT_ERROR_MASK,
         when,
         expected
         ));
  end
  repeat (2) @(posedge clk);
  if (irq_error !== (expected != 0)) begin
    fail($sformatf("irq_error %b %s with error bits 0x%08h enabled", irq_error, when, expected));
  end
endtask

task automatic check_log_empty();
  if (u_dram.memory.log_entries() != 0) begin
    fail($sformatf("%0d half-words written that no frame accounts for", u_dram.memory.log_entries()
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

task automatic wait_stream_done();
  while (u_stream.busy()) @(posedge clk);
  repeat (4) @(posedge clk);
endtask

task automatic wait_row_accepted(int stream, int row);
  while (!(u_stream.row_end.exists(
      stream
  ) && u_stream.row_end[stream].exists(
      row
  ))) begin
    @(posedge clk);
  end
endtask

task automatic poll_last_frame();
  logic [31:0] value;
  logic [31:0] previous;
  previous = 32'hffff_ffff;
  while (watch_last_frame) begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
    if (value !== previous) begin
      last_frame_seen.push_back(value);
      previous = value;
    end
    repeat (4) @(posedge clk);
  end
endtask

function automatic int find_last_frame(logic [31:0] value);
  foreach (last_frame_seen[index]) if (last_frame_seen[index] === value) return index;
  return -1;
endfunction

function automatic logic [31:0] record(int number, logic [31:0] outcome);
  return field(number, DOF_LAST_FRAME_FRAME_SHIFT) | outcome;
endfunction

task automatic setup_recovery(bit memory_source);
  setup_case();
  reset_all();
  program_registers(memory_source);
endtask

// frame cut after cut_rows rows, then a frame without a reference, then a valid one
task automatic test_truncated_then_clean();
  dof_tb_expect frames[$];
  faults_t faults;
  int stream;
  setup_recovery(1'b0);
  if (test_case.cut_frame != 1) begin
    fail($sformatf("case %s has no cut of frame 1", case_name));
    return;
  end

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  faults = clean();
  faults.cut_rows = test_case.cut_rows;
  stream = queue_stream(test_case, 1, vblank_lines, faults);
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_TRUNCATED, 1'b1));
  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 2, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 3, DOF_OUTCOME_COMPLETE));

  foreach (frames[index]) begin
    check_end(frames[index]);
    if (index == 1 && (end_status & DOF_INT_TRUNCATED_MASK) == 0) begin
      fail("INT_STATUS.TRUNCATED not set at the end of the truncated frame");
    end
  end
  wait_idle();
  check_log_empty();
  check_counters_all(4, 1, 1, 0, 0, 2, 0, "after the truncated frame and two clean ones");
  check_stream_counters(0, 0, 0, 0, "after a cut at a row boundary");
  check_error_bits(DOF_INT_TRUNCATED_MASK, "after the truncated frame");
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(4, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the last frame");
endtask

// a valid frame, a start rejected for LEVELS 0, then two valid frames
task automatic test_rejected_between_frames();
  dof_tb_expect frame;
  int stream;
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);

  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  stream = queue_stream(test_case, 1, 2, clean());
  wait_stream_done();
  repeat (4 * line_period) @(posedge clk);
  check_counters_all(1, 0, 0, 0, 0, 1, 1, "after the rejected start");
  check_stream_counters(0, 0, 0, test_case.width * test_case.height,
                        "after the rejected frame (every beat of it dropped)");
  check_error_bits(DOF_INT_INVALID_CONFIG_MASK | DOF_INT_STRAY_MASK, "after the rejected start");
  reg_expect(DOF_STATUS_OFFSET, field(1, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the rejected start (reference flag cleared)");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(0, DOF_OUTCOME_NO_REFERENCE),
             "LAST_FRAME after the rejected start");

  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  stream = queue_stream(test_case, 1, 2, clean());
  frame  = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 0, 0, 0, 2, 1, "at the end");
endtask

// frame 2 cut to two rows in frame 1's tail, frame 3 starts while it is pending
task automatic test_truncated_in_tail();
  dof_tb_expect frames[$];
  dof_tb_expect dropped;
  logic [31:0] status;
  faults_t faults;
  int stream;
  int unsigned tail_lines;
  int index_dropped;
  int index_complete;
  tail_lines = 1;
  void'($value$plusargs("tail_vblank=%d", tail_lines));
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  faults = clean();
  faults.cut_rows = 2;
  stream = queue_stream(test_case, 2, tail_lines, faults);
  dropped = new(test_case, layout, 2, 2, int'(DOF_OUTCOME_DROPPED), 1'b1);
  dropped.rows = 2;
  dropped.stream = stream;
  stream = queue_stream(test_case, 1, 0, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 3, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 4, DOF_OUTCOME_COMPLETE));

  watch_last_frame = 1'b1;
  fork
    poll_last_frame();
  join_none
  check_end(frames[0]);
  check_end(frames[1]);
  check_end(frames[2]);
  watch_last_frame = 1'b0;
  check_frame_pyramid(dropped);
  check_end(frames[3]);
  wait_idle();
  check_log_empty();

  foreach (last_frame_seen[index]) $display("LAST_FRAME seen 0x%08h", last_frame_seen[index]);
  index_dropped  = find_last_frame(record(2, DOF_OUTCOME_DROPPED));
  index_complete = find_last_frame(record(1, DOF_OUTCOME_COMPLETE));
  if (index_dropped < 0) fail("LAST_FRAME never showed frame 2 dropped");
  else if (index_complete >= 0 && index_complete < index_dropped) begin
    fail("frame 2 was dropped after frame 1 ended, so it was never pending");
  end
  check_counters_all(5, 2, 0, 0, 1, 2, 0, "after the drop");
  check_stream_counters(0, 0, 0, 0, "after the drop");
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_DROPPED_MASK) == 0) fail("INT_STATUS.DROPPED not set by the drop");
  if ((status & ~(DOF_INT_DROPPED_MASK | DOF_INT_TRUNCATED_MASK) & DOF_INT_ERROR_MASK) != 0) begin
    fail($sformatf("INT_STATUS 0x%08h has error bits besides DROPPED and TRUNCATED", status));
  end
  if (irq_error !== 1'b1) fail("irq_error low with INT_STATUS.DROPPED set and enabled");
  $display("stream stall cycles over the test: %0d", stall_cycles);
  if (stall_cycles != 0) begin
    fail($sformatf("the stream saw %0d backpressure cycles around the drop", stall_cycles));
  end
endtask

// geometry changed with a frame in flight (rejected) and while idle (accepted)
task automatic test_geometry_change();
  dof_tb_case other;
  dof_tb_layout other_layout;
  dof_tb_expect frame;
  logic [31:0] status;
  string other_name;
  int stream;
  int unsigned starts;
  other_name = "two_object8_96x64";
  void'($value$plusargs("case2=%s", other_name));
  setup_case();
  other = load_case(other_name);
  if (other == null) return;
  other_layout = new(other.width, other.height, other.levels, dof_pkg::MAX_LEVELS);
  other_layout.add_regions(u_dram.memory, 1'b1);
  if (case_line_period(other) > line_period) line_period = case_line_period(other);
  $display("second geometry %s, line period now %0d", other.summary(), line_period);
  reset_all();
  program_registers(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE);

  // flow responses held so that frame 1 is surely in flight at the new start
  wait_row_accepted(stream, test_case.height - 1);
  u_dram.hold[DOF_AXI_ID_FLOW] = 1'b1;
  program_config(other, other_layout, 1'b0);
  starts = tuser_cycles.size();
  stream = queue_stream(other, 0, 1, clean());
  while (tuser_cycles.size() == starts) @(posedge clk);
  repeat (2 * line_period) @(posedge clk);
  reg_read(DOF_STATUS_OFFSET, status);
  if ((status & DOF_STATUS_BUSY_MASK) == 0)
    fail("frame 1 ended while its flow responses were held");
  u_dram.hold[DOF_AXI_ID_FLOW] = 1'b0;
  check_end(frame);
  wait_stream_done();
  wait_idle();
  check_counters_all(2, 1, 0, 0, 0, 1, 1, "after the start with a new geometry in flight");
  check_stream_counters(0, 0, 0, other.width * other.height, "after the rejected frame");
  check_error_bits(DOF_INT_INVALID_CONFIG_MASK | DOF_INT_STRAY_MASK, "after the rejected start");

  // the same geometry once idle
  stream = queue_stream(other, 0, 2, clean());
  frame  = expect_end(other, other_layout, stream, 0, 2, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(other, 1, vblank_lines, clean());
  frame  = expect_end(other, other_layout, stream, 1, 3, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(4, 2, 0, 0, 0, 2, 1, "at the end");
endtask

task automatic expect_tready(logic value, int unsigned cycles, string when);
  int unsigned wrong;
  wrong = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (s_axis_tready !== value) wrong++;
  end
  if (wrong != 0) begin
    fail($sformatf("s_axis_tready not %b in %0d of %0d cycles %s", value, wrong, cycles, when));
  end
endtask

// SOURCE_MEMORY switched during a stream frame, during a memory frame and while idle
task automatic test_mode_switch();
  dof_tb_expect frame;
  logic [31:0] status;
  longint unsigned limit;
  int stream;
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  wait_row_accepted(stream, test_case.height / 2);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  check_end(frame);
  wait_stream_done();
  repeat (8) @(posedge clk);
  expect_tready(1'b0, 64, "in memory-source mode after the stream frame");

  load_source_frame(1);
  frame = expect_end(test_case, layout, -1, 1, 1, DOF_OUTCOME_COMPLETE);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);

  // the stream is selected again once the held START has been taken
  limit = cycle + 20000;
  do begin
    reg_read(DOF_STATUS_OFFSET, status);
  end while ((status & DOF_STATUS_START_HELD_MASK) != 0 && cycle < limit);
  if ((status & DOF_STATUS_START_HELD_MASK) != 0) begin
    fail($sformatf(
         "the memory-source START is still held 20000 cycles after it was written, STATUS 0x%08h",
         status
         ));
    finish_test();
  end
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  check_end(frame);
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'h0, "BP_CYCLES of the memory-source frame");

  stream = queue_stream(test_case, 2, 2, clean());
  frame  = expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();

  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  repeat (4) @(posedge clk);
  expect_tready(1'b0, 64, "after switching to memory source while idle");
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  repeat (8) @(posedge clk);
  expect_tready(1'b1, 16, "after switching back to the stream while idle");
  check_log_empty();
  check_counters_all(3, 2, 0, 0, 0, 1, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// DECERR on a source read of a wrong base, then corrected STARTs
task automatic test_source_error_restart();
  dof_tb_expect frame;
  logic [31:0] status;
  logic [31:0] last_frame;
  addr_t bad_base;
  addr_t bad_addr;
  setup_recovery(1'b1);
  bad_base = 40'h7f_0000_0000;
  bad_addr = bad_base + addr_t'(3 * layout.src_pitch);
  reg_write(DOF_SRC_BASE_LO_OFFSET, bad_base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(bad_base[39:32]));
  u_dram.error_addr = bad_addr;
  u_dram.error_id = int'(DOF_AXI_ID_SOURCE);
  u_dram.error_resp = 2'b11;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  rows_paused = 1'b1;
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);

  wait_abort_interrupt("the memory-source frame with a DECERR");
  wait_frame_interrupt(last_frame, status);
  $display("frame 0 ended at cycle %0d, LAST_FRAME 0x%08h, INT_STATUS 0x%08h", cycle, last_frame,
           status);
  if (u_dram.errors_injected != 1) fail("the DECERR was never returned");
  if (last_frame !== record(0, DOF_OUTCOME_ABORTED)) begin
    fail($sformatf("LAST_FRAME 0x%08h after the DECERR, expected frame 0 aborted", last_frame));
  end
  wait_idle();
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK | field(
             DOF_AXI_ID_SOURCE, DOF_AXI_ERR_INFO_CLIENT_SHIFT) | field(
             3, DOF_AXI_ERR_INFO_RESP_SHIFT) | field(1, DOF_AXI_ERR_INFO_COUNT_SHIFT),
             "AXI_ERR_INFO after the DECERR");
  reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, bad_addr[31:0], "AXI_ERR_ADDR_LO after the DECERR");
  reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, 32'(bad_addr[39:32]), "AXI_ERR_ADDR_HI after the DECERR");
  check_error_bits(DOF_INT_AXI_ERROR_MASK, "after the DECERR");
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  // clearing VALID keeps CLIENT, RESP and the address of the capture
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, field(DOF_AXI_ID_SOURCE, DOF_AXI_ERR_INFO_CLIENT_SHIFT
             ) | field(3, DOF_AXI_ERR_INFO_RESP_SHIFT) | field(1, DOF_AXI_ERR_INFO_COUNT_SHIFT),
             "AXI_ERR_INFO after clearing VALID");
  reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, bad_addr[31:0], "AXI_ERR_ADDR_LO after clearing VALID");
  reg_write(DOF_SRC_BASE_LO_OFFSET, layout.src_base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(layout.src_base[39:32]));
  load_source_frame(0);
  frame = expect_end(test_case, layout, -1, 0, 1, DOF_OUTCOME_NO_REFERENCE);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  check_end(frame);
  wait_idle();
  load_source_frame(1);
  frame = expect_end(test_case, layout, -1, 1, 2, DOF_OUTCOME_COMPLETE);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 0, 1, 0, 1, 0, "at the end");
endtask

// bursts of one AXI ID accepted by the memory and not yet answered
function automatic int unsigned bursts_waiting(int id);
  int unsigned count;
  count = 0;
  foreach (u_dram.write_requests[index]) begin
    if (int'(u_dram.write_requests[index].id) == id) count++;
  end
  count += u_dram.write_responses[id].size();
  for (int index = 0; index < u_dram.read_beats[id].size(); index++) begin
    if (u_dram.read_beats[id][index].last) count++;
  end
  return count;
endfunction

// outstanding limits of the AXI master
int unsigned writes_outstanding = 0;
int unsigned band_outstanding = 0;
int unsigned source_outstanding = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    writes_outstanding = 0;
    band_outstanding   = 0;
    source_outstanding = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) writes_outstanding++;
    if (m_axi_bvalid && m_axi_bready && writes_outstanding != 0) writes_outstanding--;
    if (m_axi_arvalid && m_axi_arready) begin
      if (m_axi_arid == 2'(DOF_AXI_ID_BAND)) band_outstanding++;
      else source_outstanding++;
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      if (m_axi_rid == 2'(DOF_AXI_ID_BAND) && band_outstanding != 0) band_outstanding--;
      if (m_axi_rid == 2'(DOF_AXI_ID_SOURCE) && source_outstanding != 0) source_outstanding--;
    end
    if (writes_outstanding > 16 || band_outstanding > 16 || source_outstanding > 8) begin
      fail($sformatf(
           "outstanding bursts above the limits at cycle %0d: %0d writes, %0d band reads, %0d source reads",
           cycle,
           writes_outstanding,
           band_outstanding,
           source_outstanding
           ));
      writes_outstanding = 0;
      band_outstanding   = 0;
      source_outstanding = 0;
    end
  end
end

// memory-source frames alternate between two source slots, so that a frame is loaded only
// once the frame two before it has left the front end
function automatic addr_t source_slot(int number);
  addr_t size;
  size = (addr_t'(layout.src_pitch) * addr_t'(test_case.height) + 'hfff) & ~addr_t'('hfff);
  return layout.src_base + addr_t'(number % 2) * (size + 'h1000);
endfunction

task automatic wait_start_taken();
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & DOF_STATUS_START_HELD_MASK) == 0) break;
    if (cycle > limit) begin
      fail($sformatf(
           "a memory-source START is still held after %0d cycles, STATUS 0x%08h",
           frame_limit(
               test_case.height
           ),
           status
           ));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
endtask

// a frame of the case from the stream, or from DRAM by START in memory-source mode
task automatic start_frame(int case_frame, int unsigned blank_lines, bit memory_source, int number,
                           output int stream);
  addr_t base;
  if (!memory_source) begin
    stream = queue_stream(test_case, case_frame, blank_lines, clean());
    return;
  end
  stream = -1;
  wait_start_taken();
  base = source_slot(number);
  reg_write(DOF_SRC_BASE_LO_OFFSET, base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(base[39:32]));
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(base + addr_t'(y) * addr_t'(layout.src_pitch) + addr_t'(2 * x),
                           dp_source_pixel(test_case.frame[case_frame].pixels[y*test_case.width+x]));
    end
  end
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
endtask

task automatic poll_status(logic [31:0] mask, string what, output logic [31:0] status);
  longint unsigned limit;
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & mask) != 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS never showed %s, last 0x%08h", what, status));
      finish_test();
    end
  end
endtask

// The error is placed on the next request of the client once every client of the frame has
// bursts outstanding. The address is taken while the request waits at a falling edge, so the
// memory sees it before the request is accepted.
task automatic inject_when_busy(int client, logic [1:0] resp, bit memory_source,
                                output addr_t error_addr);
  longint unsigned limit;
  bit busy;
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    @(negedge clk);
    if (cycle > limit) begin
      fail($sformatf("no request of client %0d met bursts outstanding on every client", client));
      finish_test();
    end
    busy = bursts_waiting(DOF_AXI_ID_PYRAMID) != 0 && bursts_waiting(DOF_AXI_ID_FLOW) != 0 &&
        bursts_waiting(DOF_AXI_ID_BAND) != 0 &&
        (!memory_source || bursts_waiting(DOF_AXI_ID_SOURCE) != 0);
    if (!busy) continue;
    if (client < 2 && m_axi_awvalid && int'(m_axi_awid) == client) begin
      error_addr = m_axi_awaddr;
      break;
    end
    if (client >= 2 && m_axi_arvalid && int'(m_axi_arid) == client) begin
      error_addr = m_axi_araddr;
      break;
    end
  end
  u_dram.error_addr = error_addr;
  u_dram.error_id = client;
  u_dram.error_resp = resp;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  $display("error placed on client %0d at 0x%010h, cycle %0d, bursts outstanding %0d %0d %0d %0d",
           client, error_addr, cycle, bursts_waiting(0), bursts_waiting(1), bursts_waiting(2),
           bursts_waiting(3));
endtask

// An AXI error response or ABORT in mid-frame, then a frame without a reference and a valid
// one. +fault names the failing client (flow, pyramid, band, source) or the abort (abort,
// abort_pending, abort_drain), +resp the response (slverr, decerr). With +busy_all the error
// is placed while every client of the frame has bursts outstanding.
task automatic test_axi_error();
  dof_tb_expect frame;
  logic [31:0] status;
  logic [31:0] last_frame;
  logic [31:0] started;
  logic [31:0] info;
  string fault;
  string resp_name;
  logic [1:0] resp;
  bit busy_all;
  bit memory_source;
  bit aborted_by_command;
  addr_t error_addr;
  longint unsigned effect;
  longint unsigned tolerance;
  int unsigned stray_most;
  int unsigned stray_least;
  logic [31:0] stray;
  longint unsigned limit;
  int stream;
  int later_stream;
  int client;
  fault = "flow";
  resp_name = "slverr";
  void'($value$plusargs("fault=%s", fault));
  void'($value$plusargs("resp=%s", resp_name));
  busy_all = $test$plusargs("busy_all");
  resp = (resp_name == "decerr") ? 2'b11 : 2'b10;
  memory_source = fault == "source";
  aborted_by_command = fault == "abort" || fault == "abort_pending";
  case (fault)
    "pyramid": client = int'(DOF_AXI_ID_PYRAMID);
    "band": client = int'(DOF_AXI_ID_BAND);
    "source": client = int'(DOF_AXI_ID_SOURCE);
    default: client = int'(DOF_AXI_ID_FLOW);
  endcase
  setup_recovery(memory_source);

  start_frame(0, first_vblank_lines, memory_source, 0, stream);
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  start_frame(1, vblank_lines, memory_source, 1, stream);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  // Frame 2 follows at once when the error hits frame 1's tail, when a pending frame is
  // aborted, and with +busy_all, because at small sizes frame 1's flow writes overlap only
  // the pyramid writes and band reads of the frame after it.
  if (fault == "flow" || fault == "abort_pending" || busy_all) begin
    if (memory_source) begin
      start_frame(2, 0, 1'b1, 2, later_stream);
    end else begin
      void'(queue_stream(test_case, 2, 0, clean()));
    end
  end
  check_end(frame);

  if (aborted_by_command) begin
    if (fault == "abort") begin
      wait_row_accepted(stream, test_case.height / 2 + 4);
    end else begin
      // Frame 1 would leave the back end about one line period after its front end, so its
      // last flow response is held until frame 2 has ended its front end behind it.
      hold_flow_from_last_row(stream);
      while (u_stream.busy()) begin
        reg_read(DOF_STATUS_OFFSET, status);
        if ((status & DOF_STATUS_FRONT_BUSY_MASK) != 0 && (status & DOF_STATUS_PENDING_MASK) != 0)
        begin
          fail($sformatf("STATUS 0x%08h shows PENDING with FRONT_BUSY", status));
          break;
        end
      end
      wait_stream_done();
      poll_status(DOF_STATUS_PENDING_MASK, "a pending frame", status);
      $display("frame pending at cycle %0d, STATUS 0x%08h", cycle, status);
    end
    rows_paused = 1'b1;
    reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
    effect = u_apb.done_cycle;
    tolerance = 0;
    $display("ABORT written at cycle %0d", effect);
    if (fault == "abort_pending") release_flow_responses(u_dram.gap_percent);
  end else begin
    if (busy_all) begin
      if (!memory_source) wait_row_accepted(stream, test_case.height / 2);
      inject_when_busy(client, resp, memory_source, error_addr);
    end else begin
      error_addr = (fault == "pyramid") ? layout.pyr_addr(1, 0, 0, test_case.height / 2 + 4) :
          (fault == "band") ? layout.pyr_addr(0, 0, 0, test_case.height / 2) : (fault == "source") ?
          source_slot(1) + addr_t'((test_case.height / 2) * layout.src_pitch) :
          layout.flow_addr(0, test_case.height - 1);
      u_dram.error_addr = error_addr;
      u_dram.error_id = client;
      u_dram.error_resp = resp;
      u_dram.error_addr_once = 1'b1;
      u_dram.error_addr_armed = 1'b1;
    end
    limit = cycle + frame_limit(2 * test_case.height);
    while (!error_response_seen && cycle < limit) @(posedge clk);
    if (!error_response_seen) begin
      fail($sformatf("the %s burst at 0x%010h never returned its error", fault, error_addr));
      finish_test();
    end
    effect = error_response_cycle;
    tolerance = 16;
    $display("%s on the %s burst at 0x%010h returned at cycle %0d", resp_name, fault, error_addr,
             effect);
    if (fault == "abort_drain") begin
      poll_status(DOF_STATUS_DRAINING_MASK, "DRAINING after the error", status);
      reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
      $display("ABORT written during the drain at cycle %0d, STATUS 0x%08h before it",
               u_apb.done_cycle, status);
    end
  end

  wait_abort_interrupt("frame 1 after the abort");
  wait_frame_interrupt(last_frame, status);
  if ((status & DOF_INT_FRAME_MASK) == 0)
    fail("irq_frame high after the abort without INT_STATUS.FRAME");
  wait_stream_done();
  wait_idle();
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  $display("after the abort: LAST_FRAME 0x%08h, %0d frames started, %0d aborted in flight",
           last_frame, started, started - 1);
  if (started < 2) fail("frame 1 never started");
  if (fault == "abort_pending" && started < 3) fail("frame 2 was not pending at the abort");
  if (last_frame !== record(int'(started) - 1, DOF_OUTCOME_ABORTED)) begin
    fail($sformatf(
         "LAST_FRAME 0x%08h after the abort, expected frame %0d aborted", last_frame, started - 1));
  end
  check_counters_all(int'(started), 0, 0, int'(started) - 1, 0, 1, 0,
                     "after the abort (every frame in flight aborted)");

  // capture, reported once, stray input and requests after the abort
  if (aborted_by_command) begin
    reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO after ABORT");
  end else begin
    if (u_dram.errors_injected != 1) begin
      fail($sformatf("%0d error responses returned, expected one", u_dram.errors_injected));
    end
    reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
    $display("AXI_ERR_INFO 0x%08h", info);
    if (info !== (DOF_AXI_ERR_INFO_VALID_MASK | field(
            client, DOF_AXI_ERR_INFO_CLIENT_SHIFT
        ) | field(
            resp, DOF_AXI_ERR_INFO_RESP_SHIFT
        ) | field(
            1, DOF_AXI_ERR_INFO_COUNT_SHIFT
        ))) begin
      fail($sformatf(
           "AXI_ERR_INFO 0x%08h after the %s, expected valid, client %0d, response %0d, count 1",
           info,
           resp_name,
           client,
           resp
           ));
    end
    reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, error_addr[31:0], "AXI_ERR_ADDR_LO after the error");
    reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, 32'(error_addr[39:32]),
               "AXI_ERR_ADDR_HI after the error");
  end
  // beats accepted before the abort and still in the one-line input buffer may be dropped too
  stray_most  = beats_since(effect) + test_case.width;
  stray_least = beats_since(effect + tolerance);
  reg_read(DOF_STRAY_PIXELS_OFFSET, stray);
  $display("STRAY_PIXELS %0d, beats after the abort %0d to %0d", stray, stray_least, stray_most);
  if (stray < stray_least || stray > stray_most) begin
    fail($sformatf(
         "STRAY_PIXELS %0d after the abort, expected %0d to %0d (beats accepted from %0d cycles after it, up to those from its cycle plus one buffered line)",
         stray,
         stray_least,
         stray_most,
         tolerance
         ));
  end
  if (requests_after(effect + tolerance) != 0) begin
    fail(
        $sformatf(
        "%0d AXI requests presented after the abort took effect", requests_after(effect + tolerance)
        ));
  end
  check_error_bits(
      (aborted_by_command ? 32'h0 : DOF_INT_AXI_ERROR_MASK) |
                   ((stray != 0) ? DOF_INT_STRAY_MASK : 32'h0),
      "after the abort");
  reg_expect(DOF_STATUS_OFFSET, field(started, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the drain");

  // partial rows of the aborted frames are not checked
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  start_frame(1, 2, memory_source, int'(started), stream);
  frame = expect_end(test_case, layout, stream, 1, int'(started), DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  start_frame(2, vblank_lines, memory_source, int'(started) + 1, stream);
  frame = expect_end(test_case, layout, stream, 2, int'(started) + 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(int'(started) + 2, 1, 0, int'(started) - 1, 0, 2, 0, "at the end");
endtask

// stray pixels before the first frame, a short, a long line and extra rows in frame 1
task automatic test_malformed_stream();
  dof_tb_expect frames[$];
  faults_t faults;
  int stream;
  setup_recovery(1'b0);
  if (test_case.short_frame != 1) begin
    fail($sformatf("case %s has no short line in frame 1", case_name));
    return;
  end

  faults = clean();
  faults.stray_pixels = 7;
  stream = queue_stream(test_case, 0, first_vblank_lines, faults);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  faults = clean();
  faults.short_row = test_case.short_row;
  faults.short_length = test_case.short_length;
  faults.long_row = test_case.short_row + 3;
  faults.long_length = test_case.width + 11;
  faults.extra_rows = 2;
  stream = queue_stream(test_case, 1, vblank_lines, faults);
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));

  // counters of frame 0's stream before frame 1 arrives
  wait_row_accepted(frames[0].stream, test_case.height - 1);
  check_stream_counters(0, 0, 0, 7, "after the stray pixels");
  check_error_bits(DOF_INT_STRAY_MASK, "after the stray pixels");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ERROR_MASK);
  if (u_stream.first_accept.exists(frames[1].stream)) begin
    fail("frame 1 started before the counters of frame 0 were read");
  end
  check_end(frames[0]);
  check_end(frames[1]);
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_stream_counters(1, 1, 2, 7, "after the malformed frame");
  check_error_bits(DOF_INT_LINE_MASK | DOF_INT_EXTRA_ROWS_MASK, "after the malformed frame");
  check_counters_all(3, 2, 0, 0, 0, 1, 0, "at the end");
endtask

// flow base rewritten under CFG_HOLD with a frame start between its two halves
task automatic test_cfg_hold();
  dof_tb_layout moved;
  dof_tb_expect frames[$];
  int stream;
  setup_case();
  moved = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  moved.flow_base = layout.flow_base + 40'h01_0010_0000;
  moved.add_regions(u_dram.memory, 1'b1);
  reset_all();
  program_registers(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  wait_row_accepted(stream, test_case.height - 1);
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));

  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0) | DOF_CTRL_CFG_HOLD_MASK);
  reg_write(DOF_FLOW_BASE_LO_OFFSET, moved.flow_base[31:0]);
  if (u_stream.first_accept.exists(stream)) fail("frame 1 started before the low half was written");
  while (!u_stream.first_accept.exists(stream)) @(posedge clk);
  repeat (2 * line_period) @(posedge clk);
  reg_write(DOF_FLOW_BASE_HI_OFFSET, 32'(moved.flow_base[39:32]));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  $display("frame 1 started at cycle %0d between the two halves of FLOW_BASE",
           u_stream.first_accept[stream]);

  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, moved, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 2, 0, 0, 0, 1, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// one access set up after the second low pin sample, held across a reset of each pin and of
// both, ending after the later release
task automatic access_across_reset(bit engine, bit register_file, int unsigned stagger,
                                   logic [11:0] addr, logic [31:0] expected, string what);
  logic [31:0] data;
  logic error;
  longint unsigned released;
  @(negedge clk);
  fork
    begin
      @(negedge clk);
      u_apb.access(addr, 1'b0, '0, 4'h0, 1'b1, data, error);
    end
    begin
      if (engine) rst_n = 1'b0;
      if (register_file) presetn = 1'b0;
      repeat (reset_low_cycles) @(negedge clk);
      if (engine) rst_n = 1'b1;
      repeat (stagger) @(negedge clk);
      if (register_file) presetn = 1'b1;
      released = cycle;
    end
  join
  $display("%s: access from cycle %0d completed at %0d, last pin released at %0d", what,
           u_apb.setup_cycle, u_apb.done_cycle, released);
  if (u_apb.done_cycle < released + RESET_SYNC_STAGES ||
      u_apb.done_cycle > released + RESET_SYNC_STAGES + 1) begin
    fail($sformatf(
         "%s completed %0d cycles after the last pin rose, expected the first cycle with both synchronizers released",
         what,
         u_apb.done_cycle - released
         ));
  end
  if (error !== 1'b0 || data !== expected) begin
    fail($sformatf("%s returned 0x%08h pslverr %b, expected 0x%08h", what, data, error, expected));
  end
endtask

// pready through resets, a START in the first cycle after rst_n, and the frames after it
task automatic test_reset_release();
  dof_tb_expect frame;
  // the read data of a write access carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic error;
  longint unsigned released;
  progress_by_apb = 1'b1;
  setup_recovery(1'b1);
  load_source_frame(0);

  access_across_reset(1'b1, 1'b0, 0, DOF_ID_OFFSET[11:0], DOF_ID_RESET, "ID read across rst_n");
  access_across_reset(1'b0, 1'b1, 0, DOF_ID_OFFSET[11:0], DOF_ID_RESET, "ID read across presetn");
  access_across_reset(1'b1, 1'b1, 3, DOF_ID_OFFSET[11:0], DOF_ID_RESET,
                      "ID read across both, presetn released 3 cycles later");
  program_registers(1'b1);

  @(negedge clk);
  rst_n = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_START_MASK, 4'hf, 1'b1, data, error);
  $display("START from cycle %0d completed at %0d, rst_n released at %0d", u_apb.setup_cycle,
           u_apb.done_cycle, released);
  if (u_apb.setup_cycle != released) fail("START did not start in the first cycle after rst_n");
  if (u_apb.done_cycle < released + RESET_SYNC_STAGES ||
      u_apb.done_cycle > released + RESET_SYNC_STAGES + 1) begin
    fail($sformatf("START completed %0d cycles after rst_n rose", u_apb.done_cycle - released));
  end
  if (error !== 1'b0) fail("START after rst_n returned pslverr");

  progress_by_apb = 1'b0;
  frame = expect_end(test_case, layout, -1, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  wait_idle();
  load_source_frame(1);
  frame = expect_end(test_case, layout, -1, 1, 1, DOF_OUTCOME_COMPLETE);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(2, 1, 0, 0, 0, 1, 0, "after the frames that follow the reset");
endtask

// first frame after reset cut short, then a frame without a reference, then a valid one
task automatic test_truncated_first_frame();
  dof_tb_expect frames[$];
  faults_t faults;
  int stream;
  setup_recovery(1'b0);
  if (test_case.cut_frame != 0) begin
    fail($sformatf("case %s has no cut of frame 0", case_name));
    return;
  end

  faults = clean();
  faults.cut_rows = test_case.cut_rows;
  stream = queue_stream(test_case, 0, first_vblank_lines, faults);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_TRUNCATED, 1'b1));
  stream = queue_stream(test_case, 0, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 1, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 2, DOF_OUTCOME_COMPLETE));
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 1, 0, 0, 1, 0, "at the end");
  check_stream_counters(0, 0, 0, 0, "at the end");
endtask

// statistics and median of every frame of a case
task automatic test_statistics();
  dof_tb_expect frames[$];
  int stream;
  setup_recovery(1'b0);
  start_row_irq_check();
  reg_expect(DOF_FLOW_CFG_OFFSET, flow_cfg_value(), "FLOW_CFG with the case's median setting");
  reg_expect(DOF_STATS_FRAME_OFFSET, 32'h0, "STATS_FRAME before the first frame");
  for (int index = 0; index < test_case.frames; index++) begin
    stream =
        queue_stream(test_case, index, (index == 0) ? first_vblank_lines : vblank_lines, clean());
    frames.push_back(expect_end(
                     test_case,
                     layout,
                     stream,
                     index,
                     index,
                     (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE
                     ));
  end
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  check_log_empty();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0, "at the end");
endtask

// One malformed frame between clean ones. +fault=short: a line ended early (the case holds it
// padded). +fault=long: a line with 11 pixels past WIDTH. +fault=midline: s_axis_tuser of the
// next frame inside a line, which truncates the frame with that line padded (the case holds
// the cut frame's words).
task automatic test_stream_fault();
  dof_tb_expect frames[$];
  faults_t faults;
  string fault;
  int stream;
  int short_lines;
  int long_lines;
  fault = "short";
  void'($value$plusargs("fault=%s", fault));
  setup_recovery(1'b0);
  faults = clean();
  short_lines = 0;
  long_lines = 0;
  case (fault)
    "short": begin
      if (test_case.short_frame != 1) begin
        fail($sformatf("case %s has no short line in frame 1", case_name));
        return;
      end
      faults.short_row = test_case.short_row;
      faults.short_length = test_case.short_length;
      short_lines = 1;
    end
    "long": begin
      faults.long_row = test_case.height / 2;
      faults.long_length = test_case.width + 11;
      long_lines = 1;
    end
    "midline": begin
      if (test_case.cut_frame != 1 || test_case.short_frame != 1 ||
          test_case.short_row != test_case.cut_rows - 1) begin
        fail($sformatf("case %s has no frame 1 cut inside its last row", case_name));
        return;
      end
      faults.cut_rows   = test_case.cut_rows - 1;
      faults.cut_pixels = test_case.short_length;
    end
    default: begin
      fail($sformatf("unknown stream fault %s", fault));
      return;
    end
  endcase

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  if (fault == "midline") begin
    stream = queue_stream(test_case, 1, vblank_lines, faults);
    frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_TRUNCATED, 1'b1));
    stream = queue_stream(test_case, 1, 0, clean());
    frames.push_back(expect_end(test_case, layout, stream, 1, 2, DOF_OUTCOME_NO_REFERENCE));
    stream = queue_stream(test_case, 2, vblank_lines, clean());
    frames.push_back(expect_end(test_case, layout, stream, 2, 3, DOF_OUTCOME_COMPLETE));
  end else begin
    stream = queue_stream(test_case, 1, vblank_lines, faults);
    frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
    stream = queue_stream(test_case, 2, vblank_lines, clean());
    frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  end
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  check_log_empty();
  check_stream_counters(short_lines, long_lines, 0, 0, {"after the ", fault, " fault"});
  if (fault == "midline") begin
    check_counters_all(4, 1, 1, 0, 0, 2, 0, "after the frame cut inside a line");
    check_error_bits(DOF_INT_TRUNCATED_MASK, "after the frame cut inside a line");
  end else begin
    check_counters_all(3, 2, 0, 0, 0, 1, 0, {"after the ", fault, " line"});
    check_error_bits(DOF_INT_LINE_MASK, {"after the ", fault, " line"});
  end
endtask

// Every frame of the case from DRAM, each START written while the frame before it runs.
// +src_pitch sets a source pitch other than the layout's.
task automatic test_memory_source();
  dof_tb_expect frames[$];
  int unsigned pitch;
  int stream;
  setup_case();
  if ($value$plusargs("src_pitch=%d", pitch)) layout.src_pitch = pitch;
  $display("source pitch %0d bytes for rows of %0d bytes", layout.src_pitch, 2 * test_case.width);
  reset_all();
  program_registers(1'b1);
  expect_no_error_irq = 1'b1;
  start_row_irq_check();

  for (int index = 0; index < test_case.frames; index++) begin
    start_frame(index, 0, 1'b1, index, stream);
    frames.push_back(expect_end(
                     test_case,
                     layout,
                     stream,
                     index,
                     index,
                     (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE
                     ));
    if (s_axis_tready !== 1'b0) fail("s_axis_tready high in memory-source mode");
    if (index > 0) check_end(frames[index-1]);
  end
  check_end(frames[test_case.frames-1]);
  wait_idle();
  check_log_empty();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0, "at the end");
  check_stream_counters(0, 0, 0, 0, "at the end");
  check_error_bits(32'h0, "at the end");
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'h0, "BP_CYCLES of a memory-source frame");
endtask

// presetn alone while frame 1 is in the back end and frame 2 in the front end; both finish on
// their own copies and are recorded in the reset registers, and frame 3 is not started
task automatic test_register_reset_running();
  dof_tb_expect frames[$];
  logic [31:0] data;
  logic [31:0] status;
  logic error;
  int stream;
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  stream = queue_stream(test_case, 2, 0, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  void'(queue_stream(test_case, 0, vblank_lines, clean()));
  check_end(frames[0]);

  wait_row_accepted(stream, test_case.height / 2);
  reg_read(DOF_STATUS_OFFSET, status);
  $display("register reset at cycle %0d, STATUS 0x%08h", cycle, status);
  if ((status & DOF_STATUS_FRONT_BUSY_MASK) == 0 || (status & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
    fail($sformatf(
         "frames 1 and 2 are not both in flight at the register reset, STATUS 0x%08h", status));
  end
  // the read is set up after the second pin sample, which closes the port
  @(negedge clk);
  fork
    begin
      @(negedge clk);
      u_apb.access(DOF_LAST_FRAME_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
    end
    begin
      presetn = 1'b0;
      repeat (reset_low_cycles) @(negedge clk);
      presetn = 1'b1;
    end
  join
  if (error !== 1'b0 || data !== 32'h0) begin
    fail($sformatf("LAST_FRAME read across presetn returned 0x%08h pslverr %0b", data, error));
  end
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_FRAME_MASK);

  check_end(frames[1]);
  check_end(frames[2]);
  wait_stream_done();
  repeat (4 * line_period) @(posedge clk);
  wait_idle();
  check_log_empty();
  check_counters_all(0, 2, 0, 0, 0, 0, 0, "after presetn with two frames in flight");
  check_stream_counters(0, 0, 0, 0, "after the frame streamed with ENABLE 0");
  reg_expect(DOF_CTRL_OFFSET, 32'h0, "CTRL after presetn");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(2, DOF_OUTCOME_COMPLETE),
             "LAST_FRAME after the frame streamed with ENABLE 0");
endtask
