// reset pins against the ports, with the clock running and stopped

// rising edge, counted from the first one after the pin rises, from which the APB and AXI
// ports take transfers again
localparam longint RESET_OPEN_EDGE = longint'(RESET_SYNC_STAGES) + 1;

// the stream port takes the source select at the opening edge and opens one edge later
localparam longint STREAM_OPEN_EDGE = RESET_OPEN_EDGE + 1;

bit reset_checks_on = 1'b0;
bit reset_engine_pin = 1'b1;
bit reset_pin_low = 1'b0;
bit reset_release_watch = 1'b0;
bit reset_axi_quiet = 1'b0;
int unsigned reset_port_errors = 0;
longint unsigned reset_released = 0;

function automatic string reset_pin_name(bit engine);
  return engine ? "rst_n" : "presetn";
endfunction

function automatic void read_reset_pin();
  string pin;
  pin = "engine";
  void'($value$plusargs("pin=%s", pin));
  if (pin != "engine" && pin != "register") fail($sformatf("unknown +pin=%s", pin));
  reset_engine_pin = (pin == "engine");
endfunction

function automatic void drive_reset_pin(bit engine, logic value);
  if (engine) rst_n = value;
  else presetn = value;
  reset_pin_low = !value;
  if (value) begin
    reset_released = cycle;
    reset_release_watch = 1'b1;
  end
endfunction

// rising edge, counted from the release, at which a transfer seen with cycle completed
function automatic longint reset_edge(longint unsigned seen);
  return longint'(seen) - longint'(reset_released) + 1;
endfunction

// outputs that must be low while the pin is low, listed when they are not
function automatic string reset_open_ports(bit engine);
  string open;
  open = "";
  if (pready !== 1'b0) open = {open, $sformatf(" pready=%b", pready)};
  if (pslverr !== 1'b0) open = {open, $sformatf(" pslverr=%b", pslverr)};
  if (prdata !== 32'h0) open = {open, $sformatf(" prdata=0x%08h", prdata)};
  if (engine) begin
    if (s_axis_tready !== 1'b0) open = {open, $sformatf(" s_axis_tready=%b", s_axis_tready)};
    if (m_axi_awvalid !== 1'b0) open = {open, $sformatf(" m_axi_awvalid=%b", m_axi_awvalid)};
    if (m_axi_wvalid !== 1'b0) open = {open, $sformatf(" m_axi_wvalid=%b", m_axi_wvalid)};
    if (m_axi_arvalid !== 1'b0) open = {open, $sformatf(" m_axi_arvalid=%b", m_axi_arvalid)};
    if (m_axi_bready !== 1'b0) open = {open, $sformatf(" m_axi_bready=%b", m_axi_bready)};
    if (m_axi_rready !== 1'b0) open = {open, $sformatf(" m_axi_rready=%b", m_axi_rready)};
  end else begin
    if (irq_frame !== 1'b0) open = {open, $sformatf(" irq_frame=%b", irq_frame)};
    if (irq_row !== 1'b0) open = {open, $sformatf(" irq_row=%b", irq_row)};
    if (irq_error !== 1'b0) open = {open, $sformatf(" irq_error=%b", irq_error)};
  end
  return open;
endfunction

function automatic void check_ports_closed(bit engine, string when);
  string open;
  open = reset_open_ports(engine);
  if (open == "") return;
  reset_port_errors++;
  if (reset_port_errors <= 8) begin
    fail($sformatf("%s, %s: expected 0, actual%s", reset_pin_name(engine), when, open));
  end
endfunction

// Ports stay closed at every edge while the pin is low and up to the opening edge. From the
// fall of rst_n to the next frame start no AXI request may appear, because every burst and
// frame in flight is lost.
always @(posedge clk) begin
  if (reset_checks_on && pready === 1'b0 && (prdata !== 32'h0 || pslverr !== 1'b0)) begin
    reset_port_errors++;
    if (reset_port_errors <= 8) begin
      fail($sformatf(
           "prdata 0x%08h pslverr %b with pready low at the edge after cycle %0d",
           prdata,
           pslverr,
           cycle
           ));
    end
  end
  if (reset_pin_low) begin
    check_ports_closed(reset_engine_pin, $sformatf("low at the edge after cycle %0d", cycle));
  end else if (reset_release_watch) begin
    if (reset_edge(cycle) < RESET_OPEN_EDGE) begin
      check_ports_closed(reset_engine_pin, $sformatf(
                         "released, at edge %0d after the release", reset_edge(cycle)));
    end else if (reset_engine_pin && reset_edge(
            cycle
        ) < STREAM_OPEN_EDGE && s_axis_tready !== 1'b0) begin
      fail($sformatf(
           "rst_n, released, at edge %0d after the release: expected s_axis_tready=0, actual %b",
           reset_edge(
               cycle
           ),
           s_axis_tready
           ));
    end
    if (reset_edge(cycle) >= STREAM_OPEN_EDGE) reset_release_watch <= 1'b0;
  end
  if (reset_axi_quiet && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
                          m_axi_arvalid !== 1'b0)) begin
    reset_port_errors++;
    if (reset_port_errors <= 8) begin
      fail($sformatf(
           "AXI request at the edge after cycle %0d, after rst_n fell and before a frame start: awvalid %b awaddr 0x%010h wvalid %b arvalid %b araddr 0x%010h",
           cycle,
           m_axi_awvalid,
           m_axi_awaddr,
           m_axi_wvalid,
           m_axi_arvalid,
           m_axi_araddr
           ));
    end
  end
  if (s_axis_tvalid && s_axis_tready === 1'b1 && s_axis_tuser) reset_axi_quiet <= 1'b0;
  if (psel && penable && pready === 1'b1 && pwrite && paddr == DOF_CMD_OFFSET[11:0] &&
      pstrb[0] && (pwdata & DOF_CMD_START_MASK) != 0) begin
    reset_axi_quiet <= 1'b0;
  end
end

// The testbench resolves one half period, so the clock is held at its level for two time
// units to place the pin edge and the first check strictly between two edges. The caller is
// at the edge after which the clock is held.
task automatic drop_pin_held_clock(bit engine);
  logic [2:0] interrupts;
  reset_checks_on = 1'b1;
  clock_stopped   = 1'b1;
  #1;
  interrupts = {irq_error, irq_row, irq_frame};
  drive_reset_pin(engine, 1'b0);
  // The bursts are lost with the pin, and the outstanding count of tb_recovery.svh sees no
  // edge with the pin low when the clock stays stopped.
  if (engine) begin
    reset_axi_quiet = 1'b1;
    u_stream.flush();
    writes_outstanding = 0;
    band_outstanding   = 0;
    source_outstanding = 0;
  end
  #1;
  check_ports_closed(engine, "one time unit after the fall, before any clock edge");
  if (engine && {irq_error, irq_row, irq_frame} !== interrupts) begin
    fail($sformatf(
         "interrupts {error, row, frame} changed from %b to %b at the fall of rst_n",
         interrupts,
         {
           irq_error, irq_row, irq_frame
         }
         ));
  end
endtask

// interrupt outputs against INT_STATUS and INT_ENABLE, with no event arriving meanwhile
task automatic expect_interrupts_follow(string when);
  logic [31:0] status;
  logic [31:0] enable;
  logic [ 2:0] expected;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  reg_read(DOF_INT_ENABLE_OFFSET, enable);
  repeat (2) @(posedge clk);
  expected = {
    (status & enable & DOF_INT_ERROR_MASK) != 0,
    (status & enable & DOF_INT_ROW_MASK) != 0,
    (status & enable & DOF_INT_FRAME_MASK) != 0
  };
  if ({irq_error, irq_row, irq_frame} !== expected) begin
    fail($sformatf(
         "interrupts {error, row, frame} %b %s, expected %b from INT_STATUS 0x%08h and INT_ENABLE 0x%08h",
         {
           irq_error, irq_row, irq_frame
         },
         when,
         expected,
         status,
         enable
         ));
  end
endtask

// pin low between two edges of a running clock, released at a falling edge
task automatic reset_pulse_between_edges(bit engine);
  @(negedge clk);
  drop_pin_held_clock(engine);
  clock_stopped = 1'b0;
  repeat (reset_low_cycles) @(negedge clk);
  drive_reset_pin(engine, 1'b1);
endtask

// frame 1 in mid-frame with bursts outstanding on the write and the read side, and with
// awvalid high if asked
task automatic wait_mid_traffic(int stream, bit need_valid);
  longint unsigned limit;
  while (!(u_stream.row_end.exists(
      stream
  ) && u_stream.row_end[stream].exists(
      test_case.height / 2
  ))) begin
    @(negedge clk);
  end
  limit = cycle + 20 * line_period;
  forever begin
    @(negedge clk);
    if (bursts_waiting(
            DOF_AXI_ID_PYRAMID
        ) + bursts_waiting(
            DOF_AXI_ID_FLOW
        ) != 0 && bursts_waiting(
            DOF_AXI_ID_BAND
        ) != 0 && (!need_valid || valid_at_fall())) begin
      break;
    end
    if (cycle >= limit) begin
      fail("frame 1 never had reads and writes outstanding together");
      break;
    end
  end
  if (scoreboard.find_finished(stream, 1) >= 0) fail("frame 1 ended before the reset");
  $display(
      "reset at cycle %0d: %0d pyramid, %0d flow and %0d band bursts outstanding, awvalid %b wvalid %b arvalid %b",
      cycle, bursts_waiting(DOF_AXI_ID_PYRAMID), bursts_waiting(DOF_AXI_ID_FLOW), bursts_waiting(
      DOF_AXI_ID_BAND), m_axi_awvalid, m_axi_wvalid, m_axi_arvalid);
endtask

// register file as read before a reset
logic [31:0] reset_snapshot[$];

task automatic take_register_snapshot();
  logic [31:0] value;
  reset_snapshot.delete();
  foreach (registers[index]) begin
    reg_read(registers[index].offset, value);
    reset_snapshot.push_back(value);
  end
endtask

// Row events of frame 1 may set INT_STATUS.ROW after the snapshot. The engine state is
// checked on its own.
task automatic expect_register_file_kept(string when);
  logic [31:0] mask;
  foreach (registers[index]) begin
    if (registers[index].engine || registers[index].access == ACCESS_WO) continue;
    mask = (registers[index].offset == DOF_INT_STATUS_OFFSET) ? ~DOF_INT_ROW_MASK : 32'hffff_ffff;
    reg_expect(registers[index].offset, reset_snapshot[index], {registers[index].name, " ", when},
               mask);
  end
endtask

task automatic expect_engine_state_cleared(string when);
  reg_expect(DOF_STATUS_OFFSET, 32'h0, {"STATUS ", when});
  reg_expect(DOF_ROW_PROGRESS_OFFSET, 32'h0, {"ROW_PROGRESS ", when});
  reg_expect(DOF_LINE_CYCLES_OFFSET, 32'h0, {"LINE_CYCLES ", when});
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'h0, {"BP_CYCLES ", when});
endtask

task automatic forget_frames();
  scoreboard.reset_rows();
  u_dram.memory.clear_log();
  expected_frames.delete();
  ended_frames.delete();
endtask

// a frame without a reference and a valid one, numbered from first_number
task automatic run_clean_frames(int first_number);
  int stream;
  forget_frames();
  for (int frame = 0; frame < 2; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, first_number + frame, frame == 0);
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
endtask

// access in progress at a fall: a read of the register that the reset clears, or a write
// that must be applied after the release
int reset_frame_stream = 0;
bit reset_access_write = 1'b0;
logic [31:0] reset_access_offset = '0;
logic [31:0] reset_access_value = '0;

function automatic void choose_reset_access(bit engine);
  string access;
  access = "read";
  void'($value$plusargs("access=%s", access));
  if (access != "read" && access != "write") fail($sformatf("unknown +access=%s", access));
  reset_access_write = (access == "write");
  if (reset_access_write) begin
    reset_access_offset = engine ? DOF_ROW_IRQ_OFFSET : DOF_FRAME_SIZE_OFFSET;
    reset_access_value  = engine ? 32'(row_irq * 2) : frame_size_value();
  end else begin
    reset_access_offset = engine ? DOF_STATUS_OFFSET : DOF_INT_ENABLE_OFFSET;
    reset_access_value  = 32'h0;
  end
endfunction

// Frame 0 ends and frame 1 is in mid-frame with bursts outstanding and an APB access in
// progress when one pin falls. With clock_mode "running" the pin falls between two edges,
// with "stopped" it falls and rises while the clock is stopped, and with "restart" the clock
// restarts before the release. The clock is held low in the access phase, or high in the
// setup phase. With need_valid the pin falls at the edge at which valid_at_fall holds.
task automatic reset_in_traffic(bit engine, string clock_mode, bit high, bit need_valid);
  logic [31:0] data;
  logic error;
  int stream;
  build_register_map();
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  choose_reset_access(engine);

  stream = queue_case_frame(0, first_vblank_lines);
  expect_frame(stream, 0, 0, 1'b1);
  stream = queue_case_frame(1, vblank_lines);
  reset_frame_stream = stream;
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  check_frame_end(expected_frames[0]);
  while (!u_stream.first_accept.exists(stream)) @(posedge clk);
  if (!engine && $test$plusargs("clear_ctrl")) reg_write(DOF_CTRL_OFFSET, 32'h0);
  take_register_snapshot();
  wait_mid_traffic(stream, need_valid);

  fork
    u_apb.access(reset_access_offset[11:0], reset_access_write, reset_access_value, 4'hf, 1'b1,
                 data, error);
    begin
      if (!need_valid) begin
        if (high) @(posedge clk);
        else @(negedge clk);
      end
      drop_pin_held_clock(engine);
      if (clock_mode == "running") begin
        clock_stopped = 1'b0;
        repeat (reset_low_cycles) @(negedge clk);
        drive_reset_pin(engine, 1'b1);
      end else begin
        repeat (8) #1;
        check_ports_closed(engine, "low with the clock stopped");
        if (clock_mode == "stopped") begin
          drive_reset_pin(engine, 1'b1);
          #2;
          check_ports_closed(engine, "released with the clock still stopped");
          // The pin was never sampled low, so the check of m_axi_bready outside reset in
          // tb_top.sv would take the synchronizer edges after the restart as outside reset.
          $assertoff(1, tb);
          clock_stopped = 1'b0;
          repeat (RESET_OPEN_EDGE - 1) @(posedge clk);
          @(negedge clk);
          $asserton(1, tb);
        end else begin
          clock_stopped = 1'b0;
          repeat (reset_low_cycles) @(negedge clk);
          drive_reset_pin(engine, 1'b1);
        end
      end
    end
  join
  $display("%s %s from cycle %0d completed at cycle %0d (edge %0d after the release at %0d)",
           reset_access_write ? "write" : "read", reg_name(reset_access_offset), u_apb.setup_cycle,
           u_apb.done_cycle, reset_edge(u_apb.done_cycle), reset_released);
  if (reset_edge(u_apb.done_cycle) != RESET_OPEN_EDGE) begin
    fail($sformatf(
         "access in progress at the fall of %s completed at edge %0d after the release, expected %0d",
         reset_pin_name(
             engine
         ),
         reset_edge(
             u_apb.done_cycle
         ),
         RESET_OPEN_EDGE
         ));
  end
  if (error !== 1'b0 || (!reset_access_write && data !== 32'h0)) begin
    fail($sformatf(
         "%s %s across %s returned 0x%08h pslverr %b, expected 0x00000000 pslverr 0",
         reset_access_write ? "write" : "read",
         reg_name(
             reset_access_offset
         ),
         reset_pin_name(
             engine
         ),
         data,
         error
         ));
  end
endtask

function automatic string reg_name(logic [31:0] offset);
  int index;
  index = find_register(offset);
  return (index >= 0) ? registers[index].name : $sformatf("0x%03h", offset);
endfunction

// after rst_n: register file kept, engine state cleared, the next frame numbered 0 without
// a reference, then a valid frame
task automatic after_engine_reset();
  if (reset_access_write) reset_snapshot[find_register(reset_access_offset)] = reset_access_value;
  forget_frames();
  expect_register_file_kept("after rst_n alone");
  expect_engine_state_cleared("after rst_n alone");
  expect_interrupts_follow("after rst_n alone");
  run_clean_frames(0);
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(2, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the frames that follow rst_n");
  check_counters(4, 1, 2);
endtask

// Register file at its reset values, apart from a write completed after the reset and the
// records that frames still in flight may set meanwhile
task automatic expect_register_file_reset(bit write, logic [31:0] offset, logic [31:0] value,
                                          string when);
  logic [31:0] expected;
  foreach (registers[index]) begin
    if (registers[index].engine || registers[index].access == ACCESS_WO) continue;
    if (registers[index].offset inside {DOF_LAST_FRAME_OFFSET, DOF_VALID_COUNT_OFFSET,
                                        DOF_STATS_FRAME_OFFSET, DOF_FRAMES_COMPLETE_OFFSET,
                                        DOF_INT_STATUS_OFFSET}) begin
      continue;
    end
    if (registers[index].offset >= DOF_TILE_MEAN_OFFSET(
            0
        ) && registers[index].offset <= DOF_TILE_MEAN_OFFSET(
            DOF_TILES - 1
        )) begin
      continue;
    end
    expected = (write && registers[index].offset == offset) ? value : registers[index].reset;
    reg_expect(registers[index].offset, expected, {registers[index].name, " ", when});
  end
endtask

// after presetn: register file at its reset values, frame 1 completes on its own copy, with
// its stream input, and is recorded in the reset registers, then a frame without a reference
// and a valid one
task automatic after_register_reset();
  logic [31:0] last_frame;
  logic [31:0] status;
  longint unsigned start;
  int stream;
  expected_frame_t frame;
  stream = reset_frame_stream;
  expect_register_file_reset(reset_access_write, reset_access_offset, reset_access_value,
                             "after presetn alone");
  reg_expect(DOF_STATUS_OFFSET, field(2, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS.NEXT_FRAME kept by presetn", DOF_STATUS_NEXT_FRAME_MASK);

  start = cycle;
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
    if (last_frame != 0) break;
    if (cycle - start > watchdog_cycles) begin
      fail("frame 1 never ended after presetn");
      return;
    end
    repeat (64) @(posedge clk);
  end
  if (last_frame !== (field(1, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_COMPLETE)) begin
    fail($sformatf(
         "LAST_FRAME 0x%08h after presetn, expected 0x%08h (frame 1 complete)",
         last_frame,
         field(
             1, DOF_LAST_FRAME_FRAME_SHIFT
         ) | DOF_OUTCOME_COMPLETE
         ));
  end
  void'(scoreboard.check_flow(case_name, 1, 1, test_case.frame[1].words, 1'b0));
  if (u_stream.backpressure.exists(stream) && u_stream.backpressure[stream] != 0) begin
    fail($sformatf(
         "frame 1 saw %0d stream backpressure cycles across presetn, expected 0",
         u_stream.backpressure[stream]
         ));
  end
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_FRAME_MASK) == 0) fail("INT_STATUS.FRAME not set by frame 1 after presetn");
  if (irq_frame !== 1'b0) fail("irq_frame high with INT_ENABLE at its reset value");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, 1, "FRAMES_COMPLETE after presetn and frame 1");
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 0, "FRAMES_STARTED after presetn");
  wait_idle();
  frame = expected_frames[0];
  frame.stream = stream;
  frame.case_frame = 1;
  frame.number = 1;
  frame.expect_zero = 1'b0;
  ended_frames.push_back(frame);
  check_pyramids_and_log();

  program_registers(1'b0);
  run_clean_frames(2);
  check_counters(2, 2, 1);
endtask

task automatic test_reset_mid_traffic();
  read_reset_pin();
  reset_in_traffic(reset_engine_pin, "running", 1'b0, 1'b0);
  if (reset_engine_pin) after_engine_reset();
  else after_register_reset();
endtask

task automatic test_reset_clock_stopped();
  string release_mode;
  string level;
  read_reset_pin();
  release_mode = "stopped";
  level = "low";
  void'($value$plusargs("release=%s", release_mode));
  void'($value$plusargs("stop_level=%s", level));
  if (release_mode != "stopped" && release_mode != "restart") begin
    fail($sformatf("unknown +release=%s", release_mode));
  end
  reset_in_traffic(reset_engine_pin, release_mode, level == "high", 1'b0);
  if (reset_engine_pin) after_engine_reset();
  else after_register_reset();
endtask

// With +valid=w the pin falls with wvalid high inside a burst whose first beats the memory
// has taken, otherwise with awvalid high.
bit reset_fall_in_burst = 1'b0;

function automatic bit valid_at_fall();
  if (reset_fall_in_burst) return m_axi_wvalid === 1'b1 && u_dram.write_beats.size() != 0;
  return m_axi_awvalid === 1'b1;
endfunction

// rst_n falls while awvalid or wvalid is high, and the memory drops its state at once
task automatic test_reset_interconnect();
  int unsigned accepted;
  string valid;
  valid = "aw";
  void'($value$plusargs("valid=%s", valid));
  if (valid != "aw" && valid != "w") fail($sformatf("unknown +valid=%s", valid));
  reset_fall_in_burst = (valid == "w");
  reset_engine_pin = 1'b1;
  reset_in_traffic(1'b1, "running", 1'b0, 1'b1);
  if (u_dram.outstanding() != 0 || u_dram.write_beats.size() != 0) begin
    fail($sformatf(
         "the memory kept %0d requests and %0d write beats across rst_n",
         u_dram.outstanding(),
         u_dram.write_beats.size()
         ));
  end
  accepted = u_dram.writes_accepted;
  after_engine_reset();
  $display("%0d write bursts accepted after rst_n", u_dram.writes_accepted - accepted);
endtask

// a case frame whose start beat is presented at the next edge, without blanking before it
function automatic int queue_frame_at_once(int case_frame);
  int first;
  int stream;
  first = u_stream.beats.size();
  stream = queue_case_frame(case_frame, 0);
  u_stream.beats[first].gap = 0;
  return stream;
endfunction

// An APB access set up in the first cycle after the release, and a stream frame start
// presented from before it, complete at their opening edge exactly.
task automatic expect_open_edge(longint unsigned seen, longint open_edge, string what);
  $display("%s at edge %0d after the release at cycle %0d", what, reset_edge(seen), reset_released);
  if (reset_edge(seen) != open_edge) begin
    fail($sformatf(
         "%s at edge %0d after the release, expected edge %0d", what, reset_edge(seen), open_edge));
  end
endtask

task automatic first_cycle_access(logic [11:0] offset, logic write, logic [31:0] value,
                                  output logic [31:0] data, input string what);
  logic error;
  u_apb.access(offset, write, value, 4'hf, 1'b1, data, error);
  if (u_apb.setup_cycle != reset_released)
    fail($sformatf("%s not set up in the first cycle", what));
  expect_open_edge(u_apb.done_cycle, RESET_OPEN_EDGE, what);
  if (error !== 1'b0) fail($sformatf("%s returned pslverr", what));
endtask

// rst_n: a frame start waiting at the stream port and a ROW_IRQ write, a STATUS read, and a
// memory-source START, each in the first cycle after a release
task automatic first_access_engine();
  logic [31:0] data;
  int stream;
  build_register_map();
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;

  @(negedge clk);
  drop_pin_held_clock(1'b1);
  clock_stopped = 1'b0;
  @(negedge clk);
  forget_frames();
  stream = queue_frame_at_once(0);
  expect_frame(stream, 0, 0, 1'b1);
  stream = queue_case_frame(1, vblank_lines);
  expect_frame(stream, 1, 1, 1'b0);
  repeat (reset_low_cycles) @(negedge clk);
  drive_reset_pin(1'b1, 1'b1);
  first_cycle_access(DOF_ROW_IRQ_OFFSET[11:0], 1'b1, 32'(row_irq * 2), data,
                     "ROW_IRQ write after rst_n");
  stream = expected_frames[0].stream;
  repeat (64) begin
    if (u_stream.first_accept.exists(stream)) break;
    @(posedge clk);
  end
  if (!u_stream.first_accept.exists(stream)) begin
    fail("the frame start waiting at the release was not accepted within 64 cycles");
  end else begin
    expect_open_edge(u_stream.first_accept[stream], STREAM_OPEN_EDGE, "frame start after rst_n");
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  reg_expect(DOF_ROW_IRQ_OFFSET, row_irq * 2, "ROW_IRQ written in the first cycle");
  reg_write(DOF_ROW_IRQ_OFFSET, row_irq);
  check_counters(2, 1, 1);

  reset_pulse_between_edges(1'b1);
  first_cycle_access(DOF_STATUS_OFFSET[11:0], 1'b0, '0, data, "STATUS read after rst_n");
  if (data !== 32'h0) fail($sformatf("STATUS 0x%08h after rst_n, expected 0x00000000", data));

  forget_frames();
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  load_source_frame(0);
  reset_pulse_between_edges(1'b1);
  first_cycle_access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_START_MASK, data,
                     "START write after rst_n");
  expect_frame(-1, 0, 0, 1'b1);
  check_frame_end(expected_frames[0]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(3, 1, 2);
endtask

// presetn: a frame presented across the reset is taken and dropped with CTRL at 0, then a
// FRAME_SIZE write and after a second reset a FRAME_SIZE read, each in the first cycle
task automatic first_access_register();
  logic [31:0] data;
  int stream;
  int unsigned beats;
  build_register_map();
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;

  // CTRL is cleared first, so the frame start presented before the fall starts no frame
  reg_write(DOF_CTRL_OFFSET, 32'h0);
  @(negedge clk);
  stream = queue_frame_at_once(0);
  @(negedge clk);
  drop_pin_held_clock(1'b0);
  clock_stopped = 1'b0;
  beats = u_stream.beats_accepted;
  repeat (reset_low_cycles) @(negedge clk);
  if (u_stream.beats_accepted == beats) fail("no stream beat taken while presetn was low");
  drive_reset_pin(1'b0, 1'b1);
  first_cycle_access(DOF_FRAME_SIZE_OFFSET[11:0], 1'b1, frame_size_value(), data,
                     "FRAME_SIZE write after presetn");
  while (u_stream.busy()) @(posedge clk);
  repeat (4 * line_period) @(posedge clk);
  reg_expect(DOF_FRAME_SIZE_OFFSET, frame_size_value(), "FRAME_SIZE written in the first cycle");
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 0, "FRAMES_STARTED after a frame with ENABLE at 0");
  reg_expect(DOF_STRAY_PIXELS_OFFSET, 0, "STRAY_PIXELS after a frame with ENABLE at 0");
  reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after a frame with ENABLE at 0");
  if (!u_stream.first_accept.exists(stream)) begin
    fail("the frame start presented across presetn was never accepted");
  end

  reset_pulse_between_edges(1'b0);
  first_cycle_access(DOF_FRAME_SIZE_OFFSET[11:0], 1'b0, '0, data, "FRAME_SIZE read after presetn");
  if (data !== 32'h0) fail($sformatf("FRAME_SIZE 0x%08h after presetn, expected 0x00000000", data));
  expect_reset_values("after presetn alone", 1'b1);

  program_registers(1'b0);
  run_clean_frames(0);
  check_counters(2, 1, 1);
endtask

task automatic test_reset_first_access();
  read_reset_pin();
  if (reset_engine_pin) first_access_engine();
  else first_access_register();
endtask

// The access is set up at the next falling edge and presetn falls between the edges of its
// first access cycle, with the clock held for two time units.
task automatic register_reset_in_access(logic [31:0] offset, logic write, logic [31:0] value,
                                        output logic [31:0] data, output logic error);
  string what;
  what = $sformatf("%s %s", reg_name(offset), write ? "write" : "read");
  reset_engine_pin = 1'b0;
  @(negedge clk);
  fork
    u_apb.access(offset[11:0], write, value, 4'hf, 1'b1, data, error);
    begin
      @(negedge clk);
      drop_pin_held_clock(1'b0);
      if (!(psel && penable)) begin
        fail($sformatf("presetn fell outside the access phase of the %s", what));
      end
      clock_stopped = 1'b0;
      repeat (reset_low_cycles) @(negedge clk);
      drive_reset_pin(1'b0, 1'b1);
    end
  join
  $display("%s set up at cycle %0d, presetn low from cycle %0d to %0d, completed at cycle %0d",
           what, u_apb.setup_cycle, u_apb.setup_cycle + 1, reset_released, u_apb.done_cycle);
  expect_open_edge(u_apb.done_cycle, RESET_OPEN_EDGE, {what, " across presetn"});
  if (error !== 1'b0) fail($sformatf("%s across presetn returned pslverr", what));
endtask
