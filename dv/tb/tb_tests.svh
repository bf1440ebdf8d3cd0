// three frames of a case, first without a reference
task automatic test_flow();
  int stream;
  int last_stream;
  int unsigned blank;
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);

  last_stream = -1;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    blank = (frame == 0) ? first_vblank_lines :
        (frame == test_case.frames - 1) ? vblank_last_lines : vblank_lines;
    stream = queue_case_frame(frame, blank);
    expect_frame(stream, frame, frame, frame == 0);
    last_stream = stream;
  end
  if (stall_lines != 0) begin
    fork
      stall_band_reads(last_stream, test_case.height / 3, stall_lines);
    join_none
  end

  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  check_prior_end();
  check_rate_registers(last_stream);
endtask

// the same frames twice at a fixed memory latency, the second time with inverted pixels;
// every row must complete at the same cycle after its frame start
task automatic test_schedule();
  longint unsigned offsets[$];
  longint unsigned offset;
  int stream;
  int mismatches;
  int image;
  u_dram.latency_min = (u_dram.latency_min == u_dram.latency_max) ? u_dram.latency_min : 200;
  u_dram.latency_max = u_dram.latency_min;
  u_dram.ready_percent = 100;
  u_dram.gap_percent = 0;
  u_dram.reorder = 1'b0;
  u_apb.gap_percent = 0;
  setup_case();
  expect_no_error_irq = 1'b1;

  // +image=N runs one pass and prints its row completion cycles, so that the two images of a
  // long case can run as two processes and be compared afterwards
  image = -1;
  void'($value$plusargs("image=%d", image));

  for (int pass = 0; pass < 2; pass++) begin
    if (image >= 0 && pass != image) continue;
    check_row_irq = 1'b0;
    reset_all();
    u_dram.memory.clear_log();
    scoreboard.reset_rows();
    scoreboard.finished.delete();
    scoreboard.reset_prior();
    expected_frames.delete();
    ended_frames.delete();
    program_registers(1'b0);
    start_row_irq_check();
    for (int frame = 0; frame < test_case.frames; frame++) begin
      stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines, pass == 1);
      expect_frame(stream, frame, frame, frame == 0);
      expected_frames[frame].check_words = (pass == 0) || (frame == 0);
    end
    foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
    wait_idle();
    if (pass == 0) check_pyramids_and_log();
    if (test_case.prior_enable != 0) prior_check_reads();

    mismatches = 0;
    foreach (scoreboard.finished[index]) begin
      stream = scoreboard.finished[index].stream;
      for (int row = 0; row < scoreboard.finished[index].height; row++) begin
        offset = scoreboard.finished[index].done[row] - u_stream.first_accept[stream];
        if (image >= 0) begin
          $display("row done: frame %0d row %0d cycle %0d", scoreboard.finished[index].number,
                   row, offset);
        end else if (pass == 0) begin
          offsets.push_back(offset);
        end else if (offsets.size() != 0) begin
          if (offsets[0] != offset) begin
            mismatches++;
            if (mismatches == 1) begin
              $display(
                  "schedule: frame %0d row %0d completes %0d cycles after its start, %0d before",
                  scoreboard.finished[index].number, row, offset, offsets[0]);
            end
          end
          void'(offsets.pop_front());
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d rows complete at a different cycle", mismatches));
  end
endtask

// register
typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WO
} access_e;

typedef struct {
  logic [31:0] offset;
  access_e access;
  logic [31:0] reset;
  logic [31:0] mask;
  bit engine;
  string name;
} register_t;

register_t registers[$];

function automatic void add_register(logic [31:0] offset, access_e access, logic [31:0] reset,
                                     logic [31:0] mask, bit engine, string name);
  register_t entry;
  entry.offset = offset;
  entry.access = access;
  entry.reset  = reset;
  entry.mask   = mask;
  entry.engine = engine;
  entry.name   = name;
  registers.push_back(entry);
endfunction

function automatic logic [31:0] build_value();
  return field(dof_pkg::MAX_WIDTH, DOF_BUILD_MAX_WIDTH_SHIFT) |
      field(dof_pkg::MAX_LEVELS, DOF_BUILD_MAX_LEVELS_SHIFT) |
      field(dof_pkg::V_RANGE, DOF_BUILD_V_RANGE_SHIFT) |
      field(dof_pkg::WARP_ROWS, DOF_BUILD_WARP_ROWS_SHIFT);
endfunction

function automatic void build_register_map();
  logic [31:0] flow_cfg_mask;
  flow_cfg_mask = DOF_FLOW_CFG_LEVELS_MASK | DOF_FLOW_CFG_WINDOW_MASK |
      DOF_FLOW_CFG_ITERATIONS_MASK | DOF_FLOW_CFG_INPUT_12BIT_MASK |
      DOF_FLOW_CFG_MEDIAN_EN_MASK | DOF_FLOW_CFG_PRIOR_ENABLE_MASK |
      DOF_FLOW_CFG_CONF_THRESHOLD_MASK;
  registers.delete();
  add_register(DOF_ID_OFFSET, ACCESS_RO, DOF_ID_RESET, '0, 1'b0, "ID");
  add_register(DOF_BUILD_OFFSET, ACCESS_RO, build_value(), '0, 1'b0, "BUILD");
  add_register(DOF_CTRL_OFFSET, ACCESS_RW, '0,
               DOF_CTRL_ENABLE_MASK | DOF_CTRL_SOURCE_MEMORY_MASK | DOF_CTRL_CFG_HOLD_MASK, 1'b0,
               "CTRL");
  add_register(DOF_CMD_OFFSET, ACCESS_WO, '0, '0, 1'b0, "CMD");
  add_register(DOF_STATUS_OFFSET, ACCESS_RO, '0, '0, 1'b1, "STATUS");
  add_register(DOF_ROW_PROGRESS_OFFSET, ACCESS_RO, '0, '0, 1'b1, "ROW_PROGRESS");
  add_register(DOF_LINE_CYCLES_OFFSET, ACCESS_RO, '0, '0, 1'b1, "LINE_CYCLES");
  add_register(DOF_BP_CYCLES_OFFSET, ACCESS_RO, '0, '0, 1'b1, "BP_CYCLES");
  add_register(DOF_LAST_FRAME_OFFSET, ACCESS_RO, '0, '0, 1'b0, "LAST_FRAME");
  add_register(DOF_VALID_COUNT_OFFSET, ACCESS_RO, '0, '0, 1'b0, "VALID_COUNT");
  add_register(DOF_STATS_FRAME_OFFSET, ACCESS_RO, '0, '0, 1'b0, "STATS_FRAME");
  add_register(DOF_FRAMES_STARTED_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_STARTED");
  add_register(DOF_FRAMES_COMPLETE_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_COMPLETE");
  add_register(DOF_FRAMES_TRUNCATED_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_TRUNCATED");
  add_register(DOF_FRAMES_ABORTED_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_ABORTED");
  add_register(DOF_FRAMES_DROPPED_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_DROPPED");
  add_register(DOF_FRAMES_NO_REF_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_NO_REF");
  add_register(DOF_FRAMES_REJECTED_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_REJECTED");
  add_register(DOF_FRAMES_PRIOR_OFFSET, ACCESS_RO, '0, '0, 1'b0, "FRAMES_PRIOR");
  add_register(DOF_SHORT_LINES_OFFSET, ACCESS_RO, '0, '0, 1'b0, "SHORT_LINES");
  add_register(DOF_LONG_LINES_OFFSET, ACCESS_RO, '0, '0, 1'b0, "LONG_LINES");
  add_register(DOF_EXTRA_ROWS_OFFSET, ACCESS_RO, '0, '0, 1'b0, "EXTRA_ROWS");
  add_register(DOF_STRAY_PIXELS_OFFSET, ACCESS_RO, '0, '0, 1'b0, "STRAY_PIXELS");
  add_register(DOF_AXI_ERR_INFO_OFFSET, ACCESS_W1C, '0, '0, 1'b0, "AXI_ERR_INFO");
  add_register(DOF_AXI_ERR_ADDR_LO_OFFSET, ACCESS_RO, '0, '0, 1'b0, "AXI_ERR_ADDR_LO");
  add_register(DOF_AXI_ERR_ADDR_HI_OFFSET, ACCESS_RO, '0, '0, 1'b0, "AXI_ERR_ADDR_HI");
  add_register(DOF_INT_STATUS_OFFSET, ACCESS_W1C, '0, '0, 1'b0, "INT_STATUS");
  add_register(DOF_INT_ENABLE_OFFSET, ACCESS_RW, '0, DOF_INT_ALL_MASK, 1'b0, "INT_ENABLE");
  add_register(DOF_FRAME_SIZE_OFFSET, ACCESS_RW, '0,
               DOF_FRAME_SIZE_WIDTH_MASK | DOF_FRAME_SIZE_HEIGHT_MASK, 1'b0, "FRAME_SIZE");
  add_register(DOF_FLOW_CFG_OFFSET, ACCESS_RW, '0, flow_cfg_mask, 1'b0, "FLOW_CFG");
  add_register(DOF_ROW_IRQ_OFFSET, ACCESS_RW, '0, DOF_ROW_IRQ_INTERVAL_MASK, 1'b0, "ROW_IRQ");
  for (int buffer = 0; buffer < 2; buffer++) begin
    add_register(DOF_PYR_BASE_LO_OFFSET(buffer), ACCESS_RW, '0, DOF_BASE_LO_MASK, 1'b0, $sformatf(
                 "PYR_BASE%0d_LO", buffer));
    add_register(DOF_PYR_BASE_HI_OFFSET(buffer), ACCESS_RW, '0, DOF_BASE_HI_MASK, 1'b0, $sformatf(
                 "PYR_BASE%0d_HI", buffer));
  end
  add_register(DOF_FLOW_BASE_LO_OFFSET, ACCESS_RW, '0, DOF_BASE_LO_MASK, 1'b0, "FLOW_BASE_LO");
  add_register(DOF_FLOW_BASE_HI_OFFSET, ACCESS_RW, '0, DOF_BASE_HI_MASK, 1'b0, "FLOW_BASE_HI");
  add_register(DOF_FLOW_PITCH_OFFSET, ACCESS_RW, '0, DOF_PITCH_MASK, 1'b0, "FLOW_PITCH");
  add_register(DOF_SRC_BASE_LO_OFFSET, ACCESS_RW, '0, DOF_BASE_LO_MASK, 1'b0, "SRC_BASE_LO");
  add_register(DOF_SRC_BASE_HI_OFFSET, ACCESS_RW, '0, DOF_BASE_HI_MASK, 1'b0, "SRC_BASE_HI");
  add_register(DOF_SRC_PITCH_OFFSET, ACCESS_RW, '0, DOF_PITCH_MASK, 1'b0, "SRC_PITCH");
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    add_register(DOF_PYR_OFFSET_OFFSET(level), ACCESS_RW, '0, DOF_PYR_OFFSET_MASK, 1'b0, $sformatf(
                 "PYR_OFFSET%0d", level));
    add_register(DOF_PYR_PITCH_OFFSET(level), ACCESS_RW, '0, DOF_PITCH_MASK, 1'b0, $sformatf(
                 "PYR_PITCH%0d", level));
  end
  add_register(DOF_PRIOR_OFFSET_OFFSET, ACCESS_RW, '0, DOF_PRIOR_OFFSET_MASK, 1'b0, "PRIOR_OFFSET");
  add_register(DOF_PRIOR_PITCH_OFFSET, ACCESS_RW, '0, DOF_PITCH_MASK, 1'b0, "PRIOR_PITCH");
  for (int tile = 0; tile < int'(DOF_TILES); tile++) begin
    add_register(DOF_TILE_MEAN_OFFSET(tile), ACCESS_RO, '0, '0, 1'b0, $sformatf("TILE_MEAN%0d", tile
                 ));
  end
endfunction

function automatic int find_register(logic [31:0] offset);
  foreach (registers[index]) if (registers[index].offset == offset) return index;
  return -1;
endfunction

function automatic logic [31:0] strobe_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

task automatic expect_reset_values(string when, bit registers_only);
  foreach (registers[index]) begin
    if (registers_only && registers[index].engine) continue;
    reg_expect(registers[index].offset, registers[index].reset, {registers[index].name, " ", when});
  end
endtask

// reset values, access types, strobes and unmapped offsets
task automatic test_registers();
  logic [31:0] data;
  logic error;
  logic [31:0] expected;
  logic [3:0] strb;
  int unmapped;
  progress_by_apb = 1'b1;
  build_register_map();
  reset_all();
  expect_reset_values("after both resets", 1'b0);

  // unmapped offsets
  unmapped = 0;
  for (int offset = 0; offset < 'h1000; offset += 4) begin
    if (find_register(offset) >= 0) continue;
    unmapped++;
    u_apb.access(12'(offset), 1'b1, 32'hffff_ffff, 4'hf, 1'b0, data, error);
    if (error !== 1'b1) fail($sformatf("write to unmapped 0x%03h without pslverr", offset));
    u_apb.access(12'(offset), 1'b0, '0, 4'h0, 1'b0, data, error);
    if (error !== 1'b1 || data !== 32'h0) begin
      fail($sformatf("read of unmapped 0x%03h returned 0x%08h pslverr %0b", offset, data, error));
    end
  end
  $display("%0d unmapped offsets checked", unmapped);

  // every mapped register: all ones, strobes, zeros
  foreach (registers[index]) begin
    if (registers[index].access == ACCESS_WO || registers[index].offset == DOF_CTRL_OFFSET) begin
      continue;
    end
    u_apb.access(registers[index].offset[11:0], 1'b1, 32'hffff_ffff, 4'hf, 1'b0, data, error);
    if (error !== 1'b0) fail($sformatf("write to %s returned pslverr", registers[index].name));
    expected = (registers[index].access == ACCESS_RW) ? registers[index].mask : registers[index].reset;
    reg_expect(registers[index].offset, expected, {registers[index].name, " after all ones"});
    if (registers[index].access != ACCESS_RW) continue;
    for (int pattern = 0; pattern < 4; pattern++) begin
      strb = 4'b0001 << pattern;
      u_apb.write(registers[index].offset[11:0], 32'h0, strb);
      expected = expected & ~strobe_mask(strb);
      reg_expect(registers[index].offset, expected, $sformatf(
                 "%s after clearing with strobes %04b", registers[index].name, strb));
    end
    u_apb.write(registers[index].offset[11:0], 32'ha5c3_3c5a, 4'b1010);
    expected = 32'ha5c3_3c5a & strobe_mask(4'b1010) & registers[index].mask;
    reg_expect(registers[index].offset, expected, {
               registers[index].name, " after a pattern on strobes 1010"});
  end

  // live control bits alone, then the write-only command register
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK | DOF_CTRL_SOURCE_MEMORY_MASK);
  reg_expect(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK | DOF_CTRL_SOURCE_MEMORY_MASK, "CTRL");
  reg_write(DOF_CTRL_OFFSET, 32'hffff_fff8);
  reg_expect(DOF_CTRL_OFFSET, 32'h0, "CTRL after writing undefined bits only");
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  reg_expect(DOF_CMD_OFFSET, 32'h0, "CMD read");
  reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after an idle abort");

  // an engine reset keeps the register file
  foreach (registers[index]) begin
    if (registers[index].access == ACCESS_RW) begin
      reg_write(registers[index].offset, 32'hffff_ffff);
    end
  end
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK);
  @(posedge clk);
  engine_reset_pulse();
  foreach (registers[index]) begin
    if (registers[index].access != ACCESS_RW) continue;
    reg_expect(registers[index].offset,
               (registers[index].offset == DOF_CTRL_OFFSET) ?
               DOF_CTRL_CFG_HOLD_MASK : registers[index].mask,
               {registers[index].name, " after rst_n alone"});
  end

  // a register-file reset clears it
  @(posedge clk);
  register_reset_pulse();
  expect_reset_values("after presetn alone", 1'b0);
endtask

// rst_n alone in mid-frame with bursts outstanding and an apb read waiting
task automatic test_engine_reset();
  logic [31:0] kept[4];
  logic [31:0] offsets[4];
  logic [31:0] data;
  logic [31:0] started;
  logic [31:0] complete;
  logic [31:0] no_reference;
  logic error;
  longint unsigned limit;
  int stream;
  int reset_row;
  bit busy_all;
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;

  // Rows of both frames are expected, because frame 0 can end before the reset. With
  // +busy_all frame 1 follows after 4 line periods and the reset waits from its first row,
  // where frame 0's last flow writes overlap frame 1's pyramid writes and band reads.
  busy_all = $test$plusargs("busy_all");
  reset_row = busy_all ? 1 : test_case.height / 2;
  stream = queue_case_frame(0, first_vblank_lines);
  scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
  stream = queue_case_frame(1, busy_all ? 4 : vblank_lines);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);

  // with +frame_irq_pending frame 0's FRAME interrupt is pending at the reset
  if ($test$plusargs("frame_irq_pending")) begin
    limit = cycle + frame_limit(test_case.height);
    while (irq_frame !== 1'b1 && cycle < limit) @(posedge clk);
    if (irq_frame !== 1'b1) fail("frame 0 never raised irq_frame before the reset");
  end
  while (!(u_stream.row_end.exists(
      stream
  ) && u_stream.row_end[stream].exists(
      reset_row
  ))) begin
    @(posedge clk);
  end
  limit = cycle + (busy_all ? 20 : 10) * line_period;
  if (busy_all) begin
    // pyramid writes, flow writes and band reads all outstanding at the reset
    while (!(bursts_waiting(
        DOF_AXI_ID_PYRAMID
    ) != 0 && bursts_waiting(
        DOF_AXI_ID_FLOW
    ) != 0 && bursts_waiting(
        DOF_AXI_ID_BAND
    ) != 0) && cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit)
      fail("pyramid writes, flow writes and band reads were never outstanding together");
  end else begin
    while (u_dram.outstanding() == 0 && cycle < limit) @(posedge clk);
  end
  $display(
      "engine reset at cycle %0d with %0d bursts outstanding in the memory (%0d pyramid, %0d flow, %0d band)",
      cycle, u_dram.outstanding(), bursts_waiting(DOF_AXI_ID_PYRAMID), bursts_waiting(
      DOF_AXI_ID_FLOW), bursts_waiting(DOF_AXI_ID_BAND));

  // the read is set up after the second pin sample, which closes the port
  @(negedge clk);
  fork
    begin
      @(negedge clk);
      u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
    end
    begin
      rst_n = 1'b0;
      u_stream.flush();
      repeat (reset_low_cycles) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  if (data !== 32'h0 || error !== 1'b0) begin
    fail($sformatf("STATUS read across the engine reset returned 0x%08h pslverr %0b", data, error));
  end
  scoreboard.reset_rows();
  u_dram.memory.clear_log();
  expected_frames.delete();
  ended_frames.delete();

  offsets = '{DOF_FRAME_SIZE_OFFSET, DOF_FLOW_CFG_OFFSET, DOF_CTRL_OFFSET, DOF_INT_ENABLE_OFFSET};
  kept = '{frame_size_value(), flow_cfg_value(), DOF_CTRL_ENABLE_MASK, DOF_INT_ALL_MASK};
  foreach (offsets[index]) reg_expect(offsets[index], kept[index], "register kept by rst_n");
  reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after rst_n");
  reg_expect(DOF_ROW_PROGRESS_OFFSET, 32'h0, "ROW_PROGRESS after rst_n");
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  reg_read(DOF_FRAMES_COMPLETE_OFFSET, complete);
  reg_read(DOF_FRAMES_NO_REF_OFFSET, no_reference);

  // Frame 0 can have ended before the reset with its interrupt pending, and
  // irq_frame follows the clear one cycle later.
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);
  if (irq_frame !== 1'b0) fail("irq_frame high after INT_STATUS was cleared");

  // three frames again, numbered from 0
  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, frame, frame == 0);
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  reg_expect(DOF_FRAMES_STARTED_OFFSET, started + test_case.frames, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete + test_case.frames - 1, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference + 1, "FRAMES_NO_REF");
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 0, "STRAY_PIXELS");
endtask

// presetn alone while frame 1 streams and frame 0's interrupt is pending
task automatic test_register_reset();
  logic [31:0] data;
  logic [31:0] last_frame;
  logic [31:0] status;
  logic error;
  int stream;
  longint unsigned start;
  setup_case();
  reset_all();
  program_registers(1'b0);

  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, frame, frame == 0);
  end

  // frame 0 checked, its interrupt left pending
  while (irq_frame !== 1'b1) @(posedge clk);
  reg_expect(DOF_LAST_FRAME_OFFSET, DOF_OUTCOME_NO_REFERENCE, "LAST_FRAME of frame 0");
  void'(scoreboard.check_flow(case_name, 0, 0, test_case.frame[0].words, 1'b1));
  report_timing(expected_frames[0].stream, 0);
  ended_frames.push_back(expected_frames[0]);

  stream = expected_frames[1].stream;
  while (!(u_stream.row_end.exists(
      stream
  ) && u_stream.row_end[stream].exists(
      test_case.height / 2
  ))) begin
    @(posedge clk);
  end
  $display("register reset at cycle %0d", cycle);
  // the read is set up after the second pin sample, which closes the port
  @(negedge clk);
  fork
    begin
      @(negedge clk);
      u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
    end
    begin
      presetn = 1'b0;
      repeat (reset_low_cycles) @(negedge clk);
      presetn = 1'b1;
    end
  join
  if (error !== 1'b0) fail("INT_STATUS read across presetn returned pslverr");
  if ((data & DOF_INT_FRAME_MASK) != 0) fail("INT_STATUS.FRAME of frame 0 survived presetn");
  if (irq_frame !== 1'b0) fail("irq_frame high after presetn");
  reg_expect(DOF_CTRL_OFFSET, 32'h0, "CTRL after presetn");
  reg_expect(DOF_FRAME_SIZE_OFFSET, 32'h0, "FRAME_SIZE after presetn");
  reg_expect(DOF_INT_ENABLE_OFFSET, 32'h0, "INT_ENABLE after presetn");
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 32'h0, "FRAMES_STARTED after presetn");

  // frame 1 finishes on its own copy, and its end is recorded in the reset registers
  start = cycle;
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
    if (last_frame != 0) break;
    if (cycle - start > watchdog_cycles) begin
      fail("frame 1 never ended after presetn");
      return;
    end
    repeat (128) @(posedge clk);
  end
  if (last_frame !== (field(1, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_COMPLETE)) begin
    fail($sformatf("LAST_FRAME 0x%08h after presetn, expected frame 1 complete", last_frame));
  end
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_FRAME_MASK) == 0) fail("INT_STATUS.FRAME not set by frame 1");
  if (irq_frame !== 1'b0) fail("irq_frame high with INT_ENABLE at its reset value");
  void'(scoreboard.check_flow(case_name, 1, 1, test_case.frame[1].words, 1'b0));
  report_timing(expected_frames[1].stream, 1);
  check_statistics(expected_frames[1]);
  ended_frames.push_back(expected_frames[1]);
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, 1, "FRAMES_COMPLETE after presetn");

  // frame 2 streams with ENABLE at 0 and is dropped without a count
  while (u_stream.busy()) @(posedge clk);
  repeat (4 * line_period) @(posedge clk);
  wait_idle();
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 0, "FRAMES_STARTED with ENABLE 0");
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 0, "STRAY_PIXELS with ENABLE 0");
  reg_expect(DOF_LAST_FRAME_OFFSET, field(1, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_COMPLETE,
             "LAST_FRAME after the disabled frame");
  check_pyramids_and_log();
endtask

// accesses whose setup phase is the first cycle after rst_n rises
task automatic test_access_after_engine_reset();
  logic [31:0] data;
  logic error;
  longint unsigned released;
  expected_frame_t frame;
  setup_case();
  reset_all();
  program_registers(1'b1);
  load_source_frame(0);

  // STATUS read
  @(negedge clk);
  rst_n = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
  $display("STATUS read started at cycle %0d, completed at %0d, rst_n released at %0d",
           u_apb.setup_cycle, u_apb.done_cycle, released);
  if (u_apb.setup_cycle != released) fail("STATUS read did not start in the first cycle");
  if (u_apb.done_cycle < released + 2) fail("STATUS read completed inside the reset release");
  if (data !== 32'h0 || error !== 1'b0) begin
    fail($sformatf("STATUS read after rst_n returned 0x%08h pslverr %0b", data, error));
  end

  // START write, acted on once the engine is out of reset
  @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_START_MASK, 4'hf, 1'b1, data, error);
  $display("START write started at cycle %0d, completed at %0d, rst_n released at %0d",
           u_apb.setup_cycle, u_apb.done_cycle, released);
  if (u_apb.setup_cycle != released) fail("START write did not start in the first cycle");
  if (u_apb.done_cycle < released + 2) fail("START write completed inside the reset release");
  if (error !== 1'b0) fail("START write returned pslverr");

  expect_no_error_irq = 1'b1;
  expect_frame(-1, 0, 0, 1'b1);
  frame = expected_frames[0];
  check_frame_end(frame);
  wait_idle();
  check_pyramids_and_log();
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, 1, "FRAMES_NO_REF after the memory-source frame");
endtask

// accesses whose setup phase is the first cycle after presetn rises
task automatic test_access_after_register_reset();
  logic [31:0] data;
  logic error;
  longint unsigned released;
  progress_by_apb = 1'b1;
  reset_all();

  @(negedge clk);
  presetn = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  presetn  = 1'b1;
  released = cycle;
  u_apb.access(DOF_ID_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
  $display("ID read started at cycle %0d, completed at %0d, presetn released at %0d",
           u_apb.setup_cycle, u_apb.done_cycle, released);
  if (u_apb.setup_cycle != released) fail("ID read did not start in the first cycle");
  if (u_apb.done_cycle < released + 2) fail("ID read completed inside the reset release");
  if (data !== DOF_ID_RESET || error !== 1'b0) begin
    fail($sformatf("ID read after presetn returned 0x%08h pslverr %0b", data, error));
  end

  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK);
  @(posedge clk);
  @(negedge clk);
  presetn = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  presetn  = 1'b1;
  released = cycle;
  u_apb.access(DOF_CTRL_OFFSET[11:0], 1'b1, DOF_CTRL_ENABLE_MASK, 4'hf, 1'b1, data, error);
  $display("CTRL write started at cycle %0d, completed at %0d, presetn released at %0d",
           u_apb.setup_cycle, u_apb.done_cycle, released);
  if (u_apb.setup_cycle != released) fail("CTRL write did not start in the first cycle");
  if (u_apb.done_cycle < released + 2) fail("CTRL write completed inside the reset release");
  if (error !== 1'b0) fail("CTRL write after presetn returned pslverr");
  reg_expect(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK, "CTRL written in the first cycle");
  reg_write(DOF_CTRL_OFFSET, 32'h0);
endtask

// a frame start presented while rst_n is low and in the first cycle after
task automatic test_stream_after_engine_reset();
  int stream;
  longint unsigned released;
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check();

  @(negedge clk);
  rst_n = 1'b0;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? 0 : vblank_lines);
    expect_frame(stream, frame, frame, frame == 0);
  end
  repeat (reset_low_cycles) @(negedge clk);
  while (s_axis_tvalid !== 1'b1) @(negedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  released = cycle;

  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  stream = expected_frames[0].stream;
  if (!u_stream.first_accept.exists(stream)) begin
    fail("the first frame start was never accepted");
  end else begin
    $display("frame start accepted at cycle %0d, rst_n released at %0d",
             u_stream.first_accept[stream], released);
    if (u_stream.first_accept[stream] < released + 2) begin
      fail("frame start accepted inside the reset release");
    end
  end
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
endtask
`include "tb_schedule.svh"
