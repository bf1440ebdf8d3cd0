// directed sequences for cover points and review cases that the other tests leave open

int unsigned band_reads = 0;

always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid == 2'(DOF_AXI_ID_BAND)) band_reads++;
end

// Frame 0 after rst_n and the first frame after ENABLE rises must issue no band reads. Case
// frames 0 and 1 run, ENABLE falls and rises while idle, then case frames 1 and 2 follow.
task automatic test_enable_restart();
  dof_tb_expect frame;
  int unsigned reads_before;
  int stream;
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;

  // first frame after rst_n
  reads_before = band_reads;
  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  if (band_reads != reads_before) begin
    fail($sformatf("%0d band reads in the first frame after rst_n", band_reads - reads_before));
  end

  reads_before = band_reads;
  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  if (band_reads == reads_before) fail("frame 1 has a reference but issued no band reads");
  wait_idle();

  // ENABLE low for the two cycles of one access, then high again
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  $display("ENABLE cleared and set again at cycle %0d", u_apb.done_cycle);

  reads_before = band_reads;
  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, 2, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  if (band_reads != reads_before) begin
    fail($sformatf("%0d band reads in the first frame after ENABLE rose", band_reads - reads_before
         ));
  end

  reads_before = band_reads;
  stream = queue_stream(test_case, 2, 2, clean());
  frame = expect_end(test_case, layout, stream, 2, 3, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  if (band_reads == reads_before) fail("frame 3 has a reference but issued no band reads");
  wait_idle();
  check_log_empty();
  check_counters_all(4, 2, 0, 0, 0, 2, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// Every AXI ready is held low from frame 1's first row until the stream has stalled for
// +stall_cycles cycles, so pyramid write data back up and the I stores fill. The hold also
// stops band reads and flow writes, because the memory model has one ready rate for all IDs.
task automatic test_slow_pyramid_writes();
  dof_tb_expect frames[$];
  longint unsigned stalls_before;
  longint unsigned limit;
  longint unsigned held_from;
  longint unsigned wanted;
  int unsigned saved_ready;
  int stream;
  wanted = 2000;
  void'($value$plusargs("stall_cycles=%d", wanted));
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  check_end(frames[0]);

  wait_row_accepted(frames[1].stream, 0);
  saved_ready = u_dram.ready_percent;
  u_dram.ready_percent = 0;
  held_from = cycle;
  stalls_before = stall_cycles;
  limit = cycle + watchdog_cycles / 2;
  while (stall_cycles - stalls_before < wanted && cycle < limit) @(posedge clk);
  u_dram.ready_percent = saved_ready;
  $display("AXI ready held low from cycle %0d to %0d, stream stalled %0d cycles", held_from, cycle,
           stall_cycles - stalls_before);
  if (stall_cycles - stalls_before < wanted) begin
    fail($sformatf(
         "the stream stalled only %0d cycles in %0d cycles without write acceptance",
         stall_cycles - stalls_before,
         cycle - held_from
         ));
  end

  check_end(frames[1]);
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 2, 0, 0, 0, 1, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// Complete an APB write in the cycle in which the next queued s_axis_tuser beat is accepted,
// which holds only while s_axis_tready stays high.
task automatic write_at_frame_start(logic [11:0] offset, logic [31:0] data);
  logic [31:0] unused;
  logic error;
  longint unsigned accepted;
  longint unsigned target;
  longint unsigned wait_states;
  int unsigned starts_before;

  // wait states of this register, measured with a read
  @(negedge clk);
  u_apb.access(offset, 1'b0, '0, 4'h0, 1'b1, unused, error);
  if (error) fail($sformatf("read of 0x%03h returned pslverr", offset));
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  // The beat is presented at the edge after its gap runs out and accepted at the next, so
  // from gap_left at a falling edge its acceptance is gap_left + 1 cycles away.
  forever begin
    @(negedge clk);
    if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
        64'(u_stream.gap_left) > wait_states + 4) begin
      break;
    end
  end
  target = cycle + 64'(u_stream.gap_left) + 1;
  starts_before = tuser_cycles.size();
  while (cycle + 1 + wait_states < target) @(negedge clk);
  u_apb.access(offset, 1'b1, data, 4'hf, 1'b1, unused, error);
  if (error) fail($sformatf("write of 0x%03h returned pslverr", offset));
  while (tuser_cycles.size() == starts_before) @(posedge clk);
  accepted = tuser_cycles[starts_before];
  $display("write of 0x%08h to 0x%03h completed at cycle %0d, frame start accepted at %0d", data,
           offset, u_apb.done_cycle, accepted);
  if (u_apb.done_cycle != accepted) begin
    fail($sformatf(
         "the write to 0x%03h completed at cycle %0d, the frame start was accepted at %0d",
         offset,
         u_apb.done_cycle,
         accepted
         ));
  end
endtask

// A CTRL write that clears ENABLE in frame 1's start cycle, where the start must see ENABLE
// still set, and a FLOW_BASE_LO write in frame 2's start cycle, where the copy must keep the
// old base. Frame 2 follows a period with ENABLE at 0, so it has no reference.
task automatic test_copy_same_cycle();
  dof_tb_expect frames[$];
  int stream;
  row_irq = 0;
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[0]);

  stream = queue_stream(test_case, 1, 4, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  write_at_frame_start(DOF_CTRL_OFFSET[11:0], ctrl_value(1'b0, 1'b0));
  check_end(frames[1]);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));

  stream = queue_stream(test_case, 2, 4, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_NO_REFERENCE));
  write_at_frame_start(DOF_FLOW_BASE_LO_OFFSET[11:0], layout.flow_base[31:0] + 32'h0010_0000);
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 0, 0, 0, 2, 0, "at the end");
  check_error_bits(32'h0, "at the end");
  if (cover_count[CP_COPY_CONFIG] == 0 || cover_count[CP_COPY_CTRL] == 0) begin
    fail("a write did not meet a frame start");
  end
endtask

// frame starts accepted before a cycle, from the port
function automatic int starts_before(longint unsigned limit);
  int count;
  count = 0;
  foreach (tuser_cycles[index]) if (tuser_cycles[index] < limit) count++;
  return count;
endfunction

// Poll STATUS until every bit of want is set and every bit of refuse is clear, then write
// ABORT at once, so that the abort is classified by that read. Returns 0 if the state was
// not seen before the limit.
task automatic abort_in_state(logic [31:0] want, logic [31:0] refuse, string what,
                              longint unsigned limit, output bit placed);
  logic [31:0] status;
  placed = 1'b0;
  while (cycle < limit) begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & want) == want && (status & refuse) == 0) begin
      reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
      $display("ABORT %s at cycle %0d after STATUS 0x%08h", what, u_apb.done_cycle, status);
      placed = 1'b1;
      return;
    end
  end
endtask

// After an abort the rest of the stream is dropped and the drain is awaited. Every frame
// started so far must be recorded aborted.
task automatic finish_abort(string what, int started);
  logic [31:0] status;
  longint unsigned limit;
  u_stream.flush();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the abort %s", status, what));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  repeat (8) @(posedge clk);
  reg_expect(DOF_FRAMES_STARTED_OFFSET, started, {"FRAMES_STARTED after the abort ", what});
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, started, {"FRAMES_ABORTED after the abort ", what});
  if (started > 0) begin
    reg_expect(DOF_LAST_FRAME_OFFSET, record(started - 1, DOF_OUTCOME_ABORTED), {
               "LAST_FRAME after the abort ", what});
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);
endtask

// ABORT while idle, with the front end only, with the back end only, with both, with a frame
// pending and during a drain, each written right after a STATUS read that shows the state.
// Then a frame without a reference and a valid one.
task automatic test_abort_states();
  dof_tb_expect frame;
  longint unsigned limit;
  bit placed;
  int started;
  int stream;
  setup_recovery(1'b0);
  rows_paused = 1'b1;

  abort_in_state(32'h0, DOF_STATUS_BUSY_MASK, "while idle", cycle + 10000, placed);
  if (!placed) fail("STATUS never showed idle");
  finish_abort("while idle", 0);

  // front end only, which lasts only until the back end takes the frame
  void'(queue_stream(test_case, 0, 2, clean()));
  abort_in_state(DOF_STATUS_FRONT_BUSY_MASK, DOF_STATUS_BACK_BUSY_MASK, "with the front end only",
                 cycle + frame_limit(test_case.height), placed);
  if (!placed) fail("STATUS never showed the front end busy with the back end idle");
  started = starts_before(u_apb.done_cycle + 1);
  finish_abort("with the front end only", started);

  void'(queue_stream(test_case, 0, 2, clean()));
  wait_stream_done();
  abort_in_state(DOF_STATUS_BACK_BUSY_MASK, DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_PENDING_MASK,
                 "with the back end only", cycle + frame_limit(test_case.height), placed);
  if (!placed) fail("STATUS never showed the back end busy with the front end idle");
  started = starts_before(u_apb.done_cycle + 1);
  finish_abort("with the back end only", started);

  void'(queue_stream(test_case, 0, 2, clean()));
  void'(queue_stream(test_case, 1, 0, clean()));
  abort_in_state(DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK, DOF_STATUS_PENDING_MASK,
                 "with the front and back ends", cycle + frame_limit(2 * test_case.height), placed);
  if (!placed) fail("STATUS never showed the front and back ends busy");
  started = starts_before(u_apb.done_cycle + 1);
  finish_abort("with the front and back ends", started);

  // The second frame finishes its front end while the first is still in the back end, which
  // the first frame's held last flow response makes sure of.
  stream = queue_stream(test_case, 0, 2, clean());
  void'(queue_stream(test_case, 1, 0, clean()));
  hold_flow_from_last_row(stream);
  abort_in_state(DOF_STATUS_PENDING_MASK, 32'h0, "with a frame pending", cycle + frame_limit(
                 3 * test_case.height), placed);
  release_flow_responses(u_dram.gap_percent);
  if (!placed) fail("STATUS never showed a frame pending");
  started = starts_before(u_apb.done_cycle + 1);
  finish_abort("with a frame pending", started);

  // every write response is held, so the drain of the first abort lasts until the second
  void'(queue_stream(test_case, 0, 2, clean()));
  wait_row_accepted(next_stream - 1, test_case.height / 2);
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b1;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  started = starts_before(u_apb.done_cycle + 1);
  limit   = cycle + 20000;
  abort_in_state(DOF_STATUS_DRAINING_MASK, 32'h0, "during the drain", limit, placed);
  if (!placed) fail("STATUS never showed DRAINING with write responses held");
  repeat (64) @(posedge clk);
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b0;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  finish_abort("during the drain", started);

  // partial rows of the aborted frames are not checked
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, started, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, started + 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(started + 2, 1, 0, started, 0, 1, 0, "at the end");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO at the end");
endtask

localparam int FLOW_ID = int'(DOF_AXI_ID_FLOW);

// Hold the flow response of a frame's last row, with every later flow response.
task automatic hold_flow_from_last_row(int stream);
  addr_t last_address;
  longint unsigned limit;
  int index;
  wait_row_accepted(stream, test_case.height - 1);
  last_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  limit = cycle + frame_limit(test_case.height);
  index = -1;
  while (index < 0 && cycle < limit) begin
    @(negedge clk);
    index = flow_response_index(last_address);
  end
  if (index < 0) begin
    fail($sformatf("the flow burst at 0x%010h never arrived", last_address));
    finish_test();
  end
  for (int later = index; later < u_dram.write_responses[FLOW_ID].size(); later++) begin
    u_dram.write_responses[FLOW_ID][later].due = 64'hffff_ffff_ffff_ffff;
  end
endtask

// The same hold, once the earlier responses have gone out. Pyramid responses and response
// gaps stay off until release.
task automatic hold_last_flow_response(int stream, output int unsigned saved_gap);
  addr_t last_address;
  hold_flow_from_last_row(stream);
  last_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  while (flow_response_index(last_address) != 0) @(negedge clk);
  saved_gap = u_dram.gap_percent;
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b1;
  u_dram.gap_percent = 0;
  while (u_dram.b_active) @(negedge clk);
  repeat (4) @(negedge clk);
endtask

task automatic release_flow_responses(int unsigned saved_gap);
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b0;
  u_dram.gap_percent = saved_gap;
  for (int index = 0; index < u_dram.write_responses[FLOW_ID].size(); index++) begin
    u_dram.write_responses[FLOW_ID][index].due = 0;
  end
endtask

// words, statistics and pyramid of a frame whose end is seen in LAST_FRAME, INT_STATUS kept
task automatic check_end_kept(dof_tb_expect frame);
  logic [31:0] value;
  longint unsigned limit;
  limit = cycle + frame_limit(frame.rows);
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
    if (value === record(frame.number, frame.outcome)) break;
    if (cycle > limit) begin
      fail($sformatf("%s never ended: LAST_FRAME 0x%08h", frame.name, value));
      finish_test();
    end
  end
  check_words(frame);
  check_frame_statistics(frame);
  check_frame_pyramid(frame);
endtask

// The last response is held long enough that the frame's statistics are done before it, so
// that the response alone sets the time of the FRAME event.
localparam longint unsigned RESPONSE_HOLD = 3000;

// A W1C of FRAME completing in the cycle of the next frame's FRAME event, with FRAME still set
// from the frame before. The event cycle is found from frame 0, whose last flow response is
// released at a chosen cycle, and the later frames try offsets around it from early to late.
// An early W1C leaves FRAME set again by its event, so the sweep can go on. Every frame runs
// without a reference, because ENABLE falls between frames, so its words are all zero.
task automatic test_frame_clear_same_cycle();
  dof_tb_expect frame;
  logic [31:0] unused;
  logic [31:0] status;
  logic error;
  longint unsigned release_at;
  longint unsigned clear_at;
  longint unsigned rise;
  longint unsigned delay;
  longint unsigned hits_before;
  int unsigned saved_gap;
  longint unsigned wait_states;
  int stream;
  int number;
  bit hit;
  row_irq = 0;
  u_apb.gap_percent = 0;
  setup_recovery(1'b0);

  // write wait states of INT_STATUS
  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  // frame 0 sets the delay from the release of its last flow response to irq_frame
  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  hold_last_flow_response(stream, saved_gap);
  release_at = cycle + RESPONSE_HOLD;
  while (cycle < release_at) @(negedge clk);
  u_dram.write_responses[FLOW_ID][0].due = 0;
  while (irq_frame !== 1'b1) @(posedge clk);
  rise = cycle;
  release_flow_responses(saved_gap);
  delay = rise - release_at;
  $display("irq_frame rose %0d cycles after the release of the last flow response", delay);
  check_end_kept(frame);

  hit = 1'b0;
  number = 1;
  for (int offset = -4; offset <= 3 && !hit; offset++) begin
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
    stream = queue_stream(test_case, number % 3, 2, clean());
    frame  = expect_end(test_case, layout, stream, number % 3, number, DOF_OUTCOME_NO_REFERENCE);
    if (irq_frame !== 1'b1) begin
      fail($sformatf("FRAME is not set before frame %0d, offset %0d", number, offset));
      break;
    end
    hold_last_flow_response(stream, saved_gap);

    // irq_frame rises two cycles after the event, one for INT_STATUS and one for the output
    release_at = cycle + RESPONSE_HOLD;
    clear_at = longint'(release_at + delay) - 2 + longint'(offset);
    hits_before = cover_count[CP_CLEAR_FRAME];
    fork
      begin
        while (cycle < release_at) @(negedge clk);
        u_dram.write_responses[FLOW_ID][0].due = 0;
      end
      begin
        while (cycle + 1 + wait_states < clear_at) @(negedge clk);
        u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, DOF_INT_FRAME_MASK, 4'hf, 1'b1, unused,
                     error);
      end
    join
    if (error) fail("W1C of INT_STATUS returned pslverr");
    repeat (6) @(posedge clk);
    release_flow_responses(saved_gap);
    check_end_kept(frame);
    hit = cover_count[CP_CLEAR_FRAME] != hits_before;
    reg_read(DOF_INT_STATUS_OFFSET, status);
    $display("frame %0d: W1C of FRAME at cycle %0d, offset %0d, %s, INT_STATUS 0x%08h", number,
             u_apb.done_cycle, offset, hit ? "met the event" : "missed it", status);
    if (hit && (status & DOF_INT_FRAME_MASK) == 0) begin
      fail($sformatf("FRAME cleared by a W1C in the cycle of frame %0d's event", number));
    end
    if (!hit && (status & DOF_INT_FRAME_MASK) == 0) begin
      fail($sformatf(
           "the W1C at offset %0d came after frame %0d's event, and no earlier offset met it",
           offset,
           number
           ));
      break;
    end
    number++;
  end
  if (!hit) fail("no W1C of FRAME met a FRAME event");
  wait_idle();
  check_log_empty();
  check_counters_all(number, 0, 0, 0, 0, number, 0, "at the end");
endtask

// rst_n or presetn alone (+reset=engine or +reset=register) while an AXI error drains. The
// flow responses are held from frame 1's third row, and the next pyramid write returns SLVERR,
// so the drain lasts until after the reset. Then a frame
// without a reference and a valid one.
task automatic test_reset_in_drain();
  dof_tb_expect frame;
  logic [31:0] status;
  logic [31:0] started;
  logic [31:0] complete;
  logic [31:0] no_reference;
  addr_t error_addr;
  string which;
  bit engine;
  int stream;
  which = "engine";
  void'($value$plusargs("reset=%s", which));
  engine = which == "engine";
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 1, 2, clean());
  wait_row_accepted(stream, 2);
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
  do @(negedge clk); while (!(m_axi_awvalid && m_axi_awid == 2'(DOF_AXI_ID_PYRAMID)));
  error_addr = m_axi_awaddr;
  u_dram.error_addr = error_addr;
  u_dram.error_id = int'(DOF_AXI_ID_PYRAMID);
  u_dram.error_resp = 2'b10;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  $display("SLVERR placed on the pyramid write at 0x%010h, cycle %0d", error_addr, cycle);
  poll_status(DOF_STATUS_DRAINING_MASK, "DRAINING", status);
  u_stream.flush();
  $display("%s reset at cycle %0d, STATUS 0x%08h", which, cycle, status);
  if (engine) engine_reset_pulse();
  else register_reset_pulse();
  repeat (16) @(posedge clk);
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  wait_idle();

  // rst_n keeps the register file, presetn the engine's frame numbers
  if (engine) begin
    reg_expect(DOF_STATUS_OFFSET, 32'h0, "STATUS after rst_n in the drain");
  end else begin
    reg_expect(DOF_FRAMES_ABORTED_OFFSET, 1, "FRAMES_ABORTED after presetn in the drain");
    reg_expect(DOF_LAST_FRAME_OFFSET, record(1, DOF_OUTCOME_ABORTED),
               "LAST_FRAME after presetn in the drain");
    program_registers(1'b0);
  end
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  reg_read(DOF_FRAMES_COMPLETE_OFFSET, complete);
  reg_read(DOF_FRAMES_NO_REF_OFFSET, no_reference);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, engine ? 0 : 2, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, engine ? 1 : 3, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  reg_expect(DOF_FRAMES_STARTED_OFFSET, started + 2, "FRAMES_STARTED at the end");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, complete + 1, "FRAMES_COMPLETE at the end");
  reg_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference + 1, "FRAMES_NO_REF at the end");
  if (cover_count[engine?CP_ENGINE_RESET_DRAIN : CP_REGISTER_RESET_DRAIN] == 0) begin
    fail("the reset did not fall during a drain");
  end
endtask

// A frame start while a frame is pending drops the pending frame. Frame 0 of a four-frame case
// at L = 4 and W = 11 stays in the back end for about 80 line periods after its last row, so
// frame 1, which follows after 2 line periods, finishes its front end and waits, and frame 2,
// 2 line periods later, drops it. Frame 2 runs without a reference and frame 3 against it.
// LAST_FRAME is polled, because the drop and the end of frame 0 can come a few cycles apart.
task automatic wait_record(logic [31:0] value, string what);
  longint unsigned limit;
  limit = cycle + frame_limit(3 * test_case.height);
  while (find_last_frame(value) < 0 && cycle < limit) @(posedge clk);
  if (find_last_frame(value) < 0) begin
    fail($sformatf("LAST_FRAME never showed 0x%08h (%s)", value, what));
    finish_test();
  end
endtask

task automatic test_pending_drop();
  dof_tb_expect frames[$];
  dof_tb_expect dropped;
  logic [31:0] status;
  int stream;
  setup_recovery(1'b0);
  if (test_case.frames < 4) begin
    fail($sformatf("case %s has %0d frames, the test needs 4", case_name, test_case.frames));
    finish_test();
  end

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream  = queue_stream(test_case, 1, 2, clean());
  dropped = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_DROPPED);
  stream  = queue_stream(test_case, 2, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_NO_REFERENCE));

  last_frame_seen.delete();
  watch_last_frame = 1'b1;
  fork
    poll_last_frame();
  join_none
  wait_record(record(0, DOF_OUTCOME_NO_REFERENCE), "frame 0 without a reference");
  check_words(frames[0]);
  check_frame_statistics(frames[0]);
  check_frame_pyramid(frames[0]);
  wait_record(record(2, DOF_OUTCOME_NO_REFERENCE), "frame 2 without a reference");
  watch_last_frame = 1'b0;
  check_words(frames[1]);
  check_frame_statistics(frames[1]);
  check_frame_pyramid(frames[1]);
  $display("LAST_FRAME seen in order:");
  foreach (last_frame_seen[index]) $display("  0x%08h", last_frame_seen[index]);
  if (find_last_frame(record(1, DOF_OUTCOME_DROPPED)) < 0) begin
    $display("the drop record of frame 1 was replaced before a poll saw it");
  end
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_DROPPED_MASK) == 0) fail("INT_STATUS.DROPPED not set by the drop");
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, 1, "FRAMES_DROPPED after the drop");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);

  // frame 1's pyramid was written before the drop and is popped before frame 3 reuses buffer 1
  check_frame_pyramid(dropped);
  stream = queue_stream(test_case, 3, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 3, 3, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(4, 1, 0, 0, 1, 2, 0, "at the end");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO at the end");
endtask

// A start rejected while a frame is pending leaves that frame alone. Frame 1 waits behind
// frame 0 as in test_pending_drop, and frame 2's start is rejected because FRAME_SIZE has
// changed meanwhile. Frame 1 completes, and as the rejection cleared the reference, frame 2
// streamed again runs without one and frame 3 against it.
task automatic test_pending_reject();
  dof_tb_expect frames[$];
  logic [31:0] status;
  logic [31:0] rejected;
  longint unsigned limit;
  int stream;
  setup_recovery(1'b0);
  if (test_case.frames < 4) begin
    fail($sformatf("case %s has %0d frames, the test needs 4", case_name, test_case.frames));
    finish_test();
  end

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  wait_row_accepted(stream, test_case.height - 1);
  poll_status(DOF_STATUS_PENDING_MASK, "a frame pending", status);

  // The start may wait in the input buffer until the front end is idle, so the changed
  // height stays until FRAMES_REJECTED or NEXT_FRAME shows that the start was taken.
  reg_write(DOF_FRAME_SIZE_OFFSET, frame_size_value() - field(1, DOF_FRAME_SIZE_HEIGHT_SHIFT));
  void'(queue_stream(test_case, 2, 0, clean()));
  limit = cycle + frame_limit(test_case.height);
  forever begin
    reg_read(DOF_FRAMES_REJECTED_OFFSET, rejected);
    reg_read(DOF_STATUS_OFFSET, status);
    if (rejected != 0 || status[31:16] != 16'd2 || cycle > limit) break;
  end
  $display("FRAMES_REJECTED %0d at cycle %0d, STATUS 0x%08h", rejected, cycle, status);
  if (rejected != 1 || status[31:16] != 16'd2) begin
    fail($sformatf(
         "a start with a changed height while a frame is pending: FRAMES_REJECTED %0d, STATUS 0x%08h",
         rejected,
         status
         ));
  end
  if ((status & DOF_STATUS_PENDING_MASK) == 0 && (status & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
    fail("frame 1 is neither pending nor in the back end after the rejected start");
  end
  reg_write(DOF_FRAME_SIZE_OFFSET, frame_size_value());

  check_end(frames[0]);
  check_end(frames[1]);
  wait_stream_done();
  wait_idle();
  check_counters_all(2, 1, 0, 0, 0, 1, 1, "after the rejected start");
  check_stream_counters(0, 0, 0, test_case.width * test_case.height,
                        "after the rejected frame (every beat of it dropped)");
  check_error_bits(DOF_INT_INVALID_CONFIG_MASK | DOF_INT_STRAY_MASK, "after the rejected start");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);

  stream = queue_stream(test_case, 2, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[2]);
  stream = queue_stream(test_case, 3, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 3, 3, DOF_OUTCOME_COMPLETE));
  check_end(frames[3]);
  wait_idle();
  check_log_empty();
  check_counters_all(4, 2, 0, 0, 0, 2, 1, "at the end");
endtask
