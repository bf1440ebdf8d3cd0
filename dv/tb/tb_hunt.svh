// burst shapes of the memory interface against the row layout

typedef struct {
  addr_t addr;
  int unsigned beats;
  addr_t row_end;
} hunt_burst_t;

typedef struct {
  logic [15:0] strb;
  logic last;
} hunt_beat_t;

bit hunt_shape_check = 1'b0;
hunt_burst_t hunt_bursts[$];
hunt_beat_t hunt_beats[$];
int unsigned hunt_beat_index = 0;
int hunt_data_owed = 0;
bit hunt_stop = 1'b0;
addr_t hunt_write_cursor[addr_t];
addr_t hunt_read_cursor[addr_t];
int unsigned hunt_checked[4];
int unsigned hunt_early_beats = 0;

// The specification gives no bound for m_axi_rready low against a waiting beat, only that a
// read is issued with room for all its beats; 64 cycles is the testbench's own allowance.
localparam int unsigned HUNT_RREADY_WAIT_LIMIT = 64;
int unsigned hunt_rready_wait = 0;
int unsigned hunt_rready_wait_max = 0;

function automatic addr_t hunt_round_up(addr_t value, int unsigned unit);
  return ((value + addr_t'(unit) - 1) / addr_t'(unit)) * addr_t'(unit);
endfunction

// row of a client that holds the address, as its first byte and the byte after its last
function automatic bit hunt_find_row(int id, addr_t addr, output addr_t row_start,
                                     output addr_t row_end);
  addr_t base;
  addr_t start;
  int unsigned rows;
  int unsigned bytes;
  int unsigned pitch;
  row_start = '0;
  row_end   = '0;
  if (id == int'(DOF_AXI_ID_FLOW)) begin
    if (addr < layout.flow_base) return 1'b0;
    rows = 32'((addr - layout.flow_base) / addr_t'(layout.flow_pitch));
    if (rows >= 32'(layout.height)) return 1'b0;
    row_start = layout.flow_addr(0, rows);
    row_end   = layout.flow_addr(layout.width, rows);
    return 1'b1;
  end
  if (id == int'(DOF_AXI_ID_SOURCE)) begin
    for (int slot = 0; slot < 2; slot++) begin
      base = source_slot(slot);
      if (addr < base) continue;
      rows = 32'((addr - base) / addr_t'(layout.src_pitch));
      if (rows >= 32'(layout.height)) continue;
      row_start = base + addr_t'(rows) * addr_t'(layout.src_pitch);
      row_end   = row_start + addr_t'(2 * layout.width);
      return 1'b1;
    end
    return 1'b0;
  end
  for (int buffer = 0; buffer < 2; buffer++) begin
    for (int level = 0; level < layout.levels; level++) begin
      start = layout.pyr_addr(buffer, level, 0, 0);
      pitch = layout.pyr_pitch[level];
      if (addr < start) continue;
      rows = 32'((addr - start) / addr_t'(pitch));
      if (rows >= level_size(layout.height, level)) continue;
      bytes = 2 * level_size(layout.width, level);
      row_start = start + addr_t'(rows) * addr_t'(pitch);
      row_end = row_start + addr_t'(bytes);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// the first mismatch ends the test
function automatic void hunt_shape_fail(string message);
  fail(message);
  hunt_shape_check = 1'b0;
  hunt_stop = 1'b1;
endfunction

// A row is written, and a source row read, from its first byte in bursts that end at every
// 256-byte boundary and at the row end (for reads, the end of its last 64-byte block).
function automatic void hunt_check_burst(int id, addr_t addr, logic [7:0] len);
  addr_t row_start;
  addr_t row_end;
  addr_t span_end;
  addr_t limit;
  addr_t expected_addr;
  addr_t next;
  int unsigned beats;
  bit is_read;
  string kind;
  is_read = id == int'(DOF_AXI_ID_BAND) || id == int'(DOF_AXI_ID_SOURCE);
  kind = is_read ? "read" : "write";
  if (!hunt_find_row(id, addr, row_start, row_end)) begin
    hunt_shape_fail($sformatf("%s burst id %0d at 0x%010h lies in no row of its client", kind, id,
                              addr));
    return;
  end
  span_end = is_read ? hunt_round_up(row_end, 64) : hunt_round_up(row_end, 16);
  if (id == int'(DOF_AXI_ID_BAND)) begin
    if (addr + 64 > span_end) begin
      hunt_shape_fail($sformatf(
                      "band read at 0x%010h passes the last block of the row 0x%010h to 0x%010h",
                      addr, row_start, row_end));
    end
    hunt_checked[id]++;
    return;
  end
  if (is_read) begin
    expected_addr = hunt_read_cursor.exists(row_start) ? hunt_read_cursor[row_start] : row_start;
  end else begin
    expected_addr = hunt_write_cursor.exists(row_start) ? hunt_write_cursor[row_start] : row_start;
  end
  if (addr != expected_addr) begin
    hunt_shape_fail($sformatf(
                    "%s burst id %0d at 0x%010h, expected 0x%010h next in the row at 0x%010h",
                    kind, id, addr, expected_addr, row_start));
    return;
  end
  limit = ((addr >> 8) + 1) << 8;
  if (limit > span_end) limit = span_end;
  beats = 32'((limit - addr) >> 4);
  if (32'(len) + 1 != beats) begin
    hunt_shape_fail($sformatf(
                    "%s burst id %0d at 0x%010h has %0d beats, expected %0d (row 0x%010h to 0x%010h)",
                    kind, id, addr, 32'(len) + 1, beats, row_start, row_end));
    return;
  end
  next = addr + addr_t'(beats * 16);
  if (next >= span_end) next = row_start;
  if (is_read) hunt_read_cursor[row_start] = next;
  else hunt_write_cursor[row_start] = next;
  if (!is_read) hunt_bursts.push_back('{addr, beats, row_end});
  hunt_checked[id]++;
endfunction

// Every strobe is high except those of bytes past the row end in its last beat.
function automatic void hunt_match_beats();
  hunt_beat_t beat;
  addr_t beat_addr;
  logic [15:0] expected;
  logic expected_last;
  while (hunt_bursts.size() != 0 && hunt_beats.size() != 0) begin
    beat = hunt_beats.pop_front();
    beat_addr = hunt_bursts[0].addr + addr_t'(16 * hunt_beat_index);
    for (int lane = 0; lane < 16; lane++) begin
      expected[lane] = beat_addr + addr_t'(lane) < hunt_bursts[0].row_end;
    end
    expected_last = hunt_beat_index + 1 == hunt_bursts[0].beats;
    if (beat.strb !== expected || beat.last !== expected_last) begin
      hunt_shape_fail($sformatf(
                      "write beat at 0x%010h has strobes 0x%04h last %0b, expected 0x%04h last %0b",
                      beat_addr, beat.strb, beat.last, expected, expected_last));
      return;
    end
    hunt_beat_index++;
    if (hunt_beat_index == hunt_bursts[0].beats) begin
      hunt_beat_index = 0;
      void'(hunt_bursts.pop_front());
    end
  end
endfunction

function automatic void hunt_clear_shapes();
  hunt_bursts.delete();
  hunt_beats.delete();
  hunt_beat_index = 0;
  hunt_data_owed = 0;
  hunt_write_cursor.delete();
  hunt_read_cursor.delete();
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    hunt_clear_shapes();
  end else if (hunt_shape_check && layout != null) begin
    // write data is never presented ahead of its address
    if (m_axi_wvalid && hunt_data_owed <= 0 && !m_axi_awvalid) begin
      hunt_shape_fail("write data presented with no write address accepted or presented");
    end
    if (m_axi_wvalid && m_axi_wready && hunt_data_owed <= 0 && !(m_axi_awvalid && m_axi_awready)) begin
      hunt_early_beats++;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      hunt_data_owed += int'(m_axi_awlen) + 1;
      hunt_check_burst(int'(m_axi_awid), m_axi_awaddr, m_axi_awlen);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      hunt_data_owed--;
      hunt_beats.push_back('{m_axi_wstrb, m_axi_wlast});
    end
    if (m_axi_arvalid && m_axi_arready) begin
      hunt_check_burst(int'(m_axi_arid), m_axi_araddr, m_axi_arlen);
    end
    hunt_match_beats();
    hunt_rready_wait = (m_axi_rvalid && !m_axi_rready) ? hunt_rready_wait + 1 : 0;
    if (hunt_rready_wait > hunt_rready_wait_max) hunt_rready_wait_max = hunt_rready_wait;
    if (hunt_rready_wait > HUNT_RREADY_WAIT_LIMIT) begin
      hunt_shape_fail($sformatf("m_axi_rready low for %0d cycles against a read beat of id %0d",
                                hunt_rready_wait, m_axi_rid));
    end
  end
  if (hunt_stop) finish_test();
end

// every row that was begun was finished
task automatic hunt_shape_final();
  int unfinished;
  unfinished = 0;
  foreach (hunt_write_cursor[start]) if (hunt_write_cursor[start] != start) unfinished++;
  foreach (hunt_read_cursor[start]) if (hunt_read_cursor[start] != start) unfinished++;
  if (hunt_shape_check && unfinished != 0) fail($sformatf("%0d rows left partly written or read",
                                                          unfinished));
  if (hunt_shape_check && hunt_bursts.size() != 0) begin
    fail($sformatf("%0d write bursts still wait for data", hunt_bursts.size()));
  end
  $display(
      "burst shapes checked: %0d pyramid writes, %0d flow writes, %0d band reads, %0d source reads, %0d beats accepted before their address, rready low for at most %0d cycles against a beat",
      hunt_checked[0], hunt_checked[1], hunt_checked[2], hunt_checked[3], hunt_early_beats,
      hunt_rready_wait_max);
  if (hunt_checked[DOF_AXI_ID_PYRAMID] == 0 || hunt_checked[DOF_AXI_ID_FLOW] == 0 ||
      hunt_checked[DOF_AXI_ID_BAND] == 0) begin
    fail("no pyramid write, flow write or band read was checked");
  end
  if ($test$plusargs("memory_source") && hunt_checked[DOF_AXI_ID_SOURCE] == 0) begin
    fail("no source read was checked");
  end
endtask

// apb rules outside reset: no wait state, and pslverr only in a completing cycle
bit hunt_apb_check = 1'b0;
longint unsigned hunt_reset_cycle = 0;

always @(posedge clk) begin
  if (!rst_n || !presetn) hunt_reset_cycle = cycle;
  if (hunt_apb_check && cycle > hunt_reset_cycle + 8) begin
    if (psel && penable && pready !== 1'b1) begin
      fail($sformatf("apb access to 0x%03h waits outside reset", paddr));
      hunt_apb_check = 1'b0;
    end
    if (pslverr === 1'b1 && !(psel && penable && pready)) begin
      fail($sformatf("pslverr high outside a completing cycle (paddr 0x%03h)", paddr));
      hunt_apb_check = 1'b0;
    end
  end
end

task automatic hunt_expect_access(logic [11:0] addr, bit write, logic [31:0] data,
                                  logic [3:0] strb, logic [31:0] expected, bit expected_error,
                                  string what);
  logic [31:0] read_data;
  logic error;
  u_apb.access(addr, write, data, strb, 1'b0, read_data, error);
  if (error !== expected_error || (!write && read_data !== expected)) begin
    fail($sformatf("%s at 0x%03h: data 0x%08h pslverr %0b, expected 0x%08h pslverr %0b", what,
                   addr, write ? data : read_data, error, expected, expected_error));
    finish_test();
  end
endtask

task automatic hunt_wait_stream();
  while (!u_stream.idle()) @(posedge clk);
  repeat (16) @(posedge clk);
endtask

localparam logic [31:0] HUNT_UNMAPPED[8] = '{
    32'h02c, 32'h06c, 32'h078, 32'h08c, 32'h0ac, 32'h0bc, 32'h208, 32'hffc
};

// byte address bits, pprot and strobes of the command and write-one-to-clear registers
task automatic test_hunt_apb_decode();
  logic [31:0] pattern;
  logic [31:0] aligned;
  logic [31:0] unmapped[$];
  logic [31:0] snapshot[$];
  logic [11:0] addr;
  progress_by_apb = 1'b1;
  build_register_map();
  reset_all();
  hunt_apb_check = 1'b1;
  force pprot = 3'b111;

  foreach (registers[index]) begin
    if (registers[index].access != ACCESS_RW || registers[index].offset == DOF_CTRL_OFFSET) continue;
    pattern = 32'h9e37_79b9 * 32'(index + 1);
    reg_write(registers[index].offset, pattern);
  end

  if (pprot !== 3'b111) fail($sformatf("pprot reads %b under the force", pprot));

  // reads at every byte address of a register
  foreach (registers[index]) begin
    reg_read(registers[index].offset, aligned);
    for (int low = 1; low < 4; low++) begin
      addr = registers[index].offset[11:0] | 12'(low);
      hunt_expect_access(addr, 1'b0, '0, 4'h0, aligned, 1'b0, {registers[index].name, " read"});
    end
  end

  // writes at every byte address of a register
  foreach (registers[index]) begin
    if (registers[index].access != ACCESS_RW || registers[index].offset == DOF_CTRL_OFFSET) continue;
    for (int low = 1; low < 4; low++) begin
      pattern = ~(32'h9e37_79b9 * 32'(index + 1 + 100 * low));
      addr = registers[index].offset[11:0] | 12'(low);
      hunt_expect_access(addr, 1'b1, pattern, 4'hf, '0, 1'b0, {registers[index].name, " write"});
      hunt_expect_access(registers[index].offset[11:0], 1'b0, '0, 4'h0,
                         pattern & registers[index].mask, 1'b0, {
                         registers[index].name, " after a write at a byte address"});
    end
  end

  // writes to every unmapped word change no register, so that no offset aliases a register
  foreach (registers[index]) begin
    reg_read(registers[index].offset, aligned);
    snapshot.push_back(aligned);
  end
  for (int offset = 0; offset < 'h1000; offset += 4) begin
    if (find_register(offset) >= 0) continue;
    hunt_expect_access(12'(offset), 1'b1, 32'hffff_ffff, 4'hf, '0, 1'b1, "unmapped write");
  end
  foreach (registers[index]) begin
    reg_expect(registers[index].offset, snapshot[index], {
               registers[index].name, " after writes of all ones to every unmapped word"});
  end

  // unmapped words at every byte address, the per-level registers past MAX_LEVELS among them
  foreach (HUNT_UNMAPPED[index]) unmapped.push_back(HUNT_UNMAPPED[index]);
  for (int level = int'(dof_pkg::MAX_LEVELS); level < 8; level++) begin
    unmapped.push_back(DOF_PYR_OFFSET_OFFSET(0) + 32'(4 * level));
    unmapped.push_back(DOF_PYR_PITCH_OFFSET(0) + 32'(4 * level));
  end
  foreach (unmapped[index]) begin
    for (int low = 0; low < 4; low++) begin
      addr = unmapped[index][11:0] | 12'(low);
      hunt_expect_access(addr, 1'b0, '0, 4'h0, '0, 1'b1, "unmapped read");
      hunt_expect_access(addr, 1'b1, 32'hffff_ffff, 4'hf, '0, 1'b1, "unmapped write");
    end
  end
  release pprot;

  // CTRL bits behind a low strobe stay clear
  u_apb.write(DOF_CTRL_OFFSET[11:0], 32'h7, 4'b1110);
  reg_expect(DOF_CTRL_OFFSET, 32'h0, "CTRL after a write with strobe 0 low");

  // INT_STATUS bits clear only through their own byte's strobe
  reg_write(DOF_FRAME_SIZE_OFFSET, 32'h0);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK);
  for (int index = 0; index < 5; index++) u_stream.push(16'(index), 1'b0, 1'b0, 0, next_stream, -1);
  next_stream++;
  hunt_wait_stream();
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 5, "STRAY_PIXELS after five beats before any frame");
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_STRAY_MASK, "INT_STATUS after stray beats");
  u_apb.write(DOF_INT_STATUS_OFFSET[11:0], 32'hffff_ffff, 4'b1101);
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_STRAY_MASK, "INT_STATUS after a W1C with strobe 1 low");
  u_apb.write(DOF_INT_STATUS_OFFSET[11:0], 32'hffff_ffff, 4'b0010);
  reg_expect(DOF_INT_STATUS_OFFSET, 32'h0, "INT_STATUS after a W1C with strobe 1 high");

  // a START behind a low strobe is not seen, one with strobe 0 is taken and rejected
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK | DOF_CTRL_SOURCE_MEMORY_MASK);
  u_apb.write(DOF_CMD_OFFSET[11:0], DOF_CMD_START_MASK, 4'b1110);
  repeat (32) @(posedge clk);
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED after a START with strobe 0 low");
  reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after a START with strobe 0 low");
  u_apb.write(DOF_CMD_OFFSET[11:0], DOF_CMD_START_MASK, 4'b0001);
  repeat (32) @(posedge clk);
  reg_expect(DOF_FRAMES_REJECTED_OFFSET, 1, "FRAMES_REJECTED after a START with strobe 0 high");
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_INVALID_CONFIG_MASK, "INT_STATUS after the rejection");
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 0, "FRAMES_STARTED after the rejection");
endtask

// register file and engine state each kept by the other reset
task automatic hunt_expect_engine_state(logic [31:0] expected[4], string when);
  logic [31:0] offsets[4];
  string names[4];
  offsets = '{DOF_STATUS_OFFSET, DOF_ROW_PROGRESS_OFFSET, DOF_LINE_CYCLES_OFFSET,
              DOF_BP_CYCLES_OFFSET};
  names = '{"STATUS", "ROW_PROGRESS", "LINE_CYCLES", "BP_CYCLES"};
  foreach (offsets[index]) reg_expect(offsets[index], expected[index], {names[index], " ", when});
endtask

task automatic hunt_two_frames(int first_number);
  int stream;
  scoreboard.reset_rows();
  u_dram.memory.clear_log();
  expected_frames.delete();
  ended_frames.delete();
  for (int frame = 0; frame < 2; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, first_number + frame, frame == 0);
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
endtask

task automatic test_hunt_reset_domains();
  logic [31:0] kept[$];
  logic [31:0] engine[4];
  logic [31:0] value;
  build_register_map();
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  hunt_apb_check = 1'b1;

  // the stream outruns the back end, so that BP_CYCLES is not zero
  hunt_two_frames(0);
  reg_read(DOF_LINE_CYCLES_OFFSET, value);
  if (value == 0) fail("LINE_CYCLES reads 0 after two frames");
  reg_read(DOF_BP_CYCLES_OFFSET, value);
  if (value == 0) fail("BP_CYCLES reads 0 after two frames with a short line period");

  // rst_n alone clears the engine state and keeps every register of the register file
  foreach (registers[index]) begin
    reg_read(registers[index].offset, value);
    kept.push_back(value);
  end
  engine_reset_pulse();
  engine = '{32'h0, 32'h0, 32'h0, 32'h0};
  hunt_expect_engine_state(engine, "after rst_n alone");
  foreach (registers[index]) begin
    if (registers[index].engine) continue;
    reg_expect(registers[index].offset, kept[index], {registers[index].name, " after rst_n alone"});
  end

  // presetn alone keeps the engine state; the reference flag follows ENABLE to 0
  hunt_two_frames(0);
  reg_read(DOF_STATUS_OFFSET, engine[0]);
  reg_read(DOF_ROW_PROGRESS_OFFSET, engine[1]);
  reg_read(DOF_LINE_CYCLES_OFFSET, engine[2]);
  reg_read(DOF_BP_CYCLES_OFFSET, engine[3]);
  if (engine[0] !== (DOF_STATUS_REF_VALID_MASK | field(2, DOF_STATUS_NEXT_FRAME_SHIFT))) begin
    fail($sformatf("STATUS 0x%08h after the second pair of frames", engine[0]));
  end
  register_reset_pulse();
  engine[0] = field(2, DOF_STATUS_NEXT_FRAME_SHIFT);
  hunt_expect_engine_state(engine, "after presetn alone");
  expect_reset_values("after presetn alone", 1'b1);
endtask

// STRAY_PIXELS counts past 16 bits, EXTRA_ROWS wraps at 16 bits, beats are not counted while
// ENABLE is 0
task automatic test_hunt_counter_width();
  int stream;
  int extra;
  setup_case();
  reset_all();
  hunt_apb_check = 1'b1;
  for (int index = 0; index < 100; index++) u_stream.push(16'(index), 1'b0, 1'b0, 0, next_stream, -1);
  next_stream++;
  hunt_wait_stream();
  program_registers(1'b0);
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 0, "STRAY_PIXELS after beats while ENABLE is 0");
  reg_expect(DOF_INT_STATUS_OFFSET, 0, "INT_STATUS after beats while ENABLE is 0");

  for (int index = 0; index < 70000; index++) begin
    u_stream.push(16'(index), 1'b0, index % 97 == 0, 0, next_stream, -1);
  end
  next_stream++;
  hunt_wait_stream();
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 70000, "STRAY_PIXELS after 70,000 stray beats");
  reg_expect(DOF_EXTRA_ROWS_OFFSET, 0, "EXTRA_ROWS after stray beats before any frame");
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_STRAY_MASK, "INT_STATUS after stray beats");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);

  // frame 0, 65,540 one-beat extra rows, then frame 1 against frame 0
  stream = queue_case_frame(0, first_vblank_lines);
  expect_frame(stream, 0, 0, 1'b1);
  extra = next_stream++;
  for (int index = 0; index < 65540; index++) u_stream.push(16'(index), 1'b0, 1'b1, 0, extra, -1);
  stream = queue_case_frame(1, vblank_lines);
  expect_frame(stream, 1, 1, 1'b0);
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  reg_expect(DOF_EXTRA_ROWS_OFFSET, 65540 % 65536, "EXTRA_ROWS after 65,540 extra rows");
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 70000, "STRAY_PIXELS after the extra rows");
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_EXTRA_ROWS_MASK, "INT_STATUS error bits",
             DOF_INT_ERROR_MASK);
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 2, "FRAMES_STARTED");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, 1, "FRAMES_COMPLETE");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, 1, "FRAMES_NO_REF");
endtask

// the ignored bits of s_axis_tdata carry random values
function automatic int hunt_queue_noisy_frame(int case_frame, int unsigned blank_lines);
  int stream;
  logic [15:0] used;
  logic [15:0] pixels[$];
  stream = next_stream++;
  used = test_case.input_12bit ? 16'h0fff : 16'h00ff;
  pixels = test_case.frame[case_frame].pixels;
  foreach (pixels[index]) pixels[index] = (pixels[index] & used) | (16'($urandom) & ~used);
  u_stream.queue_frame(stream, pixels, test_case.width, test_case.height,
                       line_period - test_case.width, blank_lines * line_period,
                       u_stream.no_faults());
  return stream;
endfunction

// With +tight every pitch is the smallest that the configuration check accepts, so rows of a
// region follow one another without a gap.
task automatic test_hunt_flow();
  int stream;
  int unsigned blank;
  bit noisy;
  noisy = $test$plusargs("noisy");
  setup_case();
  if ($test$plusargs("tight")) begin
    layout.flow_pitch = round_up64(4 * test_case.width);
    for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
      layout.pyr_pitch[level] = round_up64(2 * level_size(test_case.width, level));
    end
    layout.add_regions(u_dram.memory);
    $display("flow pitch %0d, level 0 pitch %0d", layout.flow_pitch, layout.pyr_pitch[0]);
  end
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;

  // With +keep_row ROW is cleared only with FRAME, so every FRAME interrupt must find the ROW
  // event of its frame's last multiple already set.
  start_row_irq_check(!$test$plusargs("keep_row"));
  for (int frame = 0; frame < test_case.frames; frame++) begin
    blank = (frame == 0) ? first_vblank_lines :
        (frame == test_case.frames - 1) ? vblank_last_lines : vblank_lines;
    stream = noisy ? hunt_queue_noisy_frame(frame, blank) : queue_case_frame(frame, blank);
    expect_frame(stream, frame, frame, frame == 0);
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  check_rate_registers(stream);
endtask

task automatic test_hunt_shapes();
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;
  if ($test$plusargs("memory_source")) test_memory_source();
  else if ($test$plusargs("noisy") || $test$plusargs("tight") || $test$plusargs("keep_row")) begin
    test_hunt_flow();
  end
  else test_flow();
  hunt_shape_final();
endtask

// rst_n alone clears the front copy, so a start under CFG_HOLD is then rejected even though
// the registers still hold a valid configuration
task automatic test_hunt_hold_after_reset();
  dof_tb_expect frame;
  int stream;
  setup_recovery(1'b0);
  hunt_apb_check = 1'b1;
  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  wait_idle();
  check_log_empty();

  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK | DOF_CTRL_CFG_HOLD_MASK);
  engine_reset_pulse();
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  stream = queue_stream(test_case, 1, 2, clean());
  wait_stream_done();
  repeat (4 * line_period) @(posedge clk);
  check_counters_all(1, 0, 0, 0, 0, 1, 1, "after a start under CFG_HOLD after rst_n");
  check_stream_counters(0, 0, 0, test_case.width * test_case.height,
                        "after the rejected frame (every beat of it dropped)");
  check_error_bits(DOF_INT_INVALID_CONFIG_MASK | DOF_INT_STRAY_MASK,
                   "after a start under CFG_HOLD after rst_n");
  reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after the rejected start");
  check_log_empty();

  // without CFG_HOLD the registers are copied, numbering restarts at 0
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  stream = queue_stream(test_case, 1, 2, clean());
  frame  = expect_end(test_case, layout, stream, 1, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 0, 0, 0, 2, 1, "at the end");
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(2, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS at the end");
endtask

// FLOW_CFG fields outside the geometry rewritten while the frame before is in flight
function automatic logic [31:0] hunt_frame_flow_cfg(int frame);
  return field(test_case.levels, DOF_FLOW_CFG_LEVELS_SHIFT) |
      field(random_setting($sformatf("window_sel%0d", frame)), DOF_FLOW_CFG_WINDOW_SHIFT) |
      field(random_setting($sformatf("iterations%0d", frame)), DOF_FLOW_CFG_ITERATIONS_SHIFT) |
      field(random_setting($sformatf("input_12bit%0d", frame)), DOF_FLOW_CFG_INPUT_12BIT_SHIFT) |
      field(random_setting($sformatf("median_en%0d", frame)), DOF_FLOW_CFG_MEDIAN_EN_SHIFT) |
      field(random_setting($sformatf("conf_threshold%0d", frame)),
            DOF_FLOW_CFG_CONF_THRESHOLD_SHIFT);
endfunction

task automatic hunt_feed_switched_frames();
  int stream;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, frame, frame == 0);
    if (frame + 1 == test_case.frames) break;
    while (!(u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(0))) begin
      @(posedge clk);
    end
    reg_write(DOF_FLOW_CFG_OFFSET, hunt_frame_flow_cfg(frame + 1));
  end
endtask

task automatic test_hunt_config_switch();
  int unsigned cycles;
  setup_case();
  if (!read_random_settings({case_root, "/", case_name, "/cfg"})) begin
    fail($sformatf("case %s has no cfg in %s", case_name, case_root));
    finish_test();
  end
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;

  // the line period follows the slowest configuration, so that no frame waits long enough
  // as pending to be dropped
  if (!$test$plusargs("line_period")) begin
    for (int frame = 0; frame < test_case.frames; frame++) begin
      cycles = line_cycles(test_case.width, test_case.levels,
                           random_setting($sformatf("window_sel%0d", frame)),
                           random_setting($sformatf("iterations%0d", frame)),
                           dof_pkg::WARP_ROWS, 32);
      if (cycles + cycles / 4 + 16 > line_period) line_period = cycles + cycles / 4 + 16;
    end
    $display("line period %0d cycles for the slowest configuration", line_period);
  end

  reset_all();
  program_registers(1'b0);
  reg_write(DOF_FLOW_CFG_OFFSET, hunt_frame_flow_cfg(0));
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  fork
    hunt_feed_switched_frames();
  join_none
  for (int index = 0; index < test_case.frames; index++) begin
    while (expected_frames.size() <= index) @(posedge clk);
    check_frame_end(expected_frames[index]);
  end
  wait_idle();
  foreach (ended_frames[index]) begin
    void'(scoreboard.check_pyramid(
        case_name,
        ended_frames[index].case_frame,
        ended_frames[index].number,
        test_case.frame[ended_frames[index].case_frame].pixels,
        random_setting($sformatf("input_12bit%0d", ended_frames[index].case_frame)) != 0
    ));
  end
  check_log_empty();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  check_rate_registers(-1);
  hunt_shape_final();
endtask

// +frames frames (260 by default) of a case whose frame 2 repeats frame 0: frame numbers past
// 8 bits and both pyramid buffers many times over
task automatic test_hunt_many_frames();
  int count;
  int case_frame;
  int stream;
  count = 260;
  void'($value$plusargs("frames=%d", count));
  setup_case();
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  for (int number = 0; number < count; number++) begin
    case_frame = (number == 0) ? 0 : 2 - number % 2;
    stream = queue_case_frame(case_frame, (number == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, case_frame, number, number == 0);
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(count, count - 1, 1);
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(count, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the last frame");
  reg_expect(DOF_ROW_PROGRESS_OFFSET, field(count - 1, DOF_ROW_PROGRESS_FRAME_SHIFT) | 32'(
             test_case.height), "ROW_PROGRESS after the last frame");
  check_rate_registers(stream);
  hunt_shape_final();
endtask

// the random test with the burst shape and apb monitors on
task automatic test_hunt_random();
  hunt_shape_check = 1'b1;
  hunt_apb_check = 1'b1;
  test_random();
  hunt_shape_final();
endtask

// the abort sequence, then every frame started must have exactly one outcome once idle
task automatic test_hunt_abort_states();
  logic [31:0] counts[6];
  logic [31:0] offsets[6];
  logic [31:0] value;
  offsets = '{DOF_FRAMES_STARTED_OFFSET, DOF_FRAMES_COMPLETE_OFFSET, DOF_FRAMES_TRUNCATED_OFFSET,
              DOF_FRAMES_ABORTED_OFFSET, DOF_FRAMES_DROPPED_OFFSET, DOF_FRAMES_NO_REF_OFFSET};
  test_abort_states();
  foreach (offsets[index]) reg_read(offsets[index], counts[index]);
  reg_read(DOF_STRAY_PIXELS_OFFSET, value);
  $display(
      "started %0d, complete %0d, truncated %0d, aborted %0d, dropped %0d, no reference %0d, stray pixels %0d",
      counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], value);
  foreach (tuser_cycles[index]) $display("s_axis_tuser beat %0d accepted at cycle %0d", index,
                                         tuser_cycles[index]);
  if (counts[0] != counts[1] + counts[2] + counts[3] + counts[4] + counts[5]) begin
    fail($sformatf("FRAMES_STARTED %0d against %0d recorded outcomes with the engine idle",
                   counts[0], counts[1] + counts[2] + counts[3] + counts[4] + counts[5]));
  end
endtask
