// frame-end abort, back-to-back memory-source frames, mixed sources and presetn inside an access

bit expect_tready_low = 1'b0;

always @(posedge clk) begin
  if (expect_tready_low && s_axis_tready === 1'b1) begin
    fail($sformatf("s_axis_tready high at cycle %0d in memory-source mode", cycle));
    expect_tready_low <= 1'b0;
  end
end

function automatic addr_t burst_end(addr_t address, logic [7:0] len);
  return address + (addr_t'(len) + 1) * addr_t'(16);
endfunction

// index in the flow response queue of the burst that holds the address, or -1
function automatic int flow_response_index(addr_t address);
  int id;
  id = int'(DOF_AXI_ID_FLOW);
  for (int index = 0; index < u_dram.write_responses[id].size(); index++) begin
    if (address >= u_dram.write_responses[id][index].addr && address < burst_end(
            u_dram.write_responses[id][index].addr, u_dram.write_responses[id][index].len
        )) begin
      return index;
    end
  end
  return -1;
endfunction

task automatic wait_front_idle(string what);
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("front end still busy %s, STATUS 0x%08h", what, status));
      finish_test();
    end
    repeat (8) @(posedge clk);
  end
endtask

// ABORT completes +abort_offset cycles after the last write response of frame 1 (negative when
// the response comes later), with frame 2 in the front end. Frame 1 ends complete when its last
// response is accepted in or before the abort's cycle and aborted otherwise, and every other
// frame in flight ends aborted.
task automatic test_abort_at_frame_end();
  dof_tb_expect frame;
  dof_tb_expect middle;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] started;
  logic error;
  addr_t last_address;
  longint unsigned limit;
  longint unsigned abort_cycle;
  longint unsigned response_cycle;
  longint unsigned setup_at;
  longint unsigned release_at;
  int unsigned wait_states;
  int unsigned saved_gap;
  int offset;
  int index;
  int complete;
  int stream;
  int id;
  offset = 0;
  void'($value$plusargs("abort_offset=%d", offset));
  id = int'(DOF_AXI_ID_FLOW);
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  middle = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE);
  scoreboard.expect_rows(queue_stream(test_case, 2, 0, clean()), 2, test_case.width,
                         test_case.height);
  check_end(frame);

  // Catch the burst with frame 1's last flow word as soon as its data are in. Its response is
  // then at least latency_min cycles from due, and it and every later flow response are kept
  // back while the earlier ones go out.
  wait_row_accepted(middle.stream, test_case.height - 1);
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
  for (int later = index; later < u_dram.write_responses[id].size(); later++) begin
    u_dram.write_responses[id][later].due = 64'hffff_ffff_ffff_ffff;
  end
  while (flow_response_index(last_address) != 0) @(negedge clk);
  saved_gap = u_dram.gap_percent;
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b1;
  u_dram.gap_percent = 0;
  while (u_dram.b_active) @(negedge clk);
  repeat (4) @(posedge clk);
  reg_read(DOF_STATUS_OFFSET, status);
  $display("frame 1 waits on its last flow burst at cycle %0d, STATUS 0x%08h", cycle, status);

  // wait states of a CMD write, measured with a write of 0
  @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, data, error);
  wait_states = int'(u_apb.done_cycle - u_apb.setup_cycle) - 1;

  // the ABORT's setup phase and the release of the response, each at its own falling edge
  @(negedge clk);
  setup_at   = cycle + 4;
  release_at = longint'(setup_at) + longint'(wait_states) + longint'(offset);
  fork
    begin
      while (cycle < setup_at) @(negedge clk);
      u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, data, error);
      abort_cycle = u_apb.done_cycle;
    end
    begin
      while (cycle < release_at) @(negedge clk);
      u_dram.write_responses[id][0].due = 0;
      do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && m_axi_bid == 2'(id)));
      response_cycle = cycle;
    end
  join
  repeat (2) @(posedge clk);
  rows_paused = 1'b1;
  u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b0;
  u_dram.gap_percent = saved_gap;
  for (int later = 0; later < u_dram.write_responses[id].size(); later++) begin
    u_dram.write_responses[id][later].due = 0;
  end
  $display("ABORT completed at cycle %0d, frame 1's last flow response accepted at cycle %0d",
           abort_cycle, response_cycle);
  if (error !== 1'b0) fail("ABORT write returned pslverr");
  if (longint'(response_cycle) - longint'(abort_cycle) != longint'(offset)) begin
    fail($sformatf(
         "the last flow response came %0d cycles after the ABORT, the test asked for %0d",
         longint'(response_cycle) - longint'(abort_cycle),
         offset
         ));
  end

  // one outcome per frame, frame 1 complete only if its response was not later than the abort
  complete = (response_cycle <= abort_cycle) ? 1 : 0;
  wait_idle();
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  if (started != 3) fail($sformatf("%0d frames started at the abort, expected 3", started));
  check_counters_all(int'(started), complete, 0, int'(started) - 1 - complete, 0, 1, 0,
                     "after the abort at the frame end");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(int'(started) - 1, DOF_OUTCOME_ABORTED),
             "LAST_FRAME after the abort at the frame end");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO after the abort");
  if (complete != 0) begin
    check_words(middle);
    check_frame_statistics(middle);
    check_frame_pyramid(middle);
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);

  // partial rows of the aborted frames are not checked
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, int'(started), DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, int'(started) + 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(int'(started) + 2, complete + 1, 0, int'(started) - 1 - complete, 0, 2, 0,
                     "at the end");
endtask

// Every frame of the case from DRAM, each START written as soon as the one before it has been
// taken, so that it is held while the front end is busy. No frame may be dropped.
task automatic test_memory_source_back_to_back();
  dof_tb_expect frames[$];
  logic [31:0] status;
  int held;
  int stream;
  setup_case();
  reset_all();
  program_registers(1'b1);
  expect_no_error_irq = 1'b1;
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;
  start_row_irq_check();

  held = 0;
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
    reg_read(DOF_STATUS_OFFSET, status);
    $display("START of frame %0d written at cycle %0d, STATUS 0x%08h", index, u_apb.done_cycle,
             status);
    if ((status & DOF_STATUS_START_HELD_MASK) != 0) held++;
  end
  if (held == 0) fail("no START was held: the frames did not run back to back");
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0, "at the end");
  check_stream_counters(0, 0, 0, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// The reference of a frame comes from the other source. +first=stream runs stream, memory,
// stream and +first=memory the reverse. SOURCE_MEMORY is switched as soon as the front end of
// the frame before is idle, with that frame still in the back end.
task automatic test_source_reference();
  dof_tb_expect frames[$];
  string first;
  bit memory_source;
  int stream;
  first = "stream";
  void'($value$plusargs("first=%s", first));
  memory_source = first == "memory";
  setup_recovery(memory_source);
  expect_no_error_irq = 1'b1;

  for (int index = 0; index < test_case.frames; index++) begin
    if (index > 0) begin
      if (memory_source) wait_front_idle($sformatf("after frame %0d", index - 1));
      else wait_stream_done();
      memory_source = !memory_source;
      reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory_source));
      $display("SOURCE_MEMORY %0d at cycle %0d for frame %0d", memory_source, cycle, index);
    end
    start_frame(index, (index == 0) ? first_vblank_lines : 2, memory_source, index, stream);
    frames.push_back(expect_end(
                     test_case,
                     layout,
                     stream,
                     index,
                     index,
                     (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE
                     ));
    if (index > 0) check_end(frames[index-1]);
  end
  check_end(frames[test_case.frames-1]);
  wait_idle();
  check_log_empty();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// presetn falls in the access phase of a CTRL read and then of an INT_ENABLE write while
// frame 1 is in the back end and frame 2 in the front end
task automatic test_register_reset_in_access();
  dof_tb_expect frames[$];
  logic [31:0] data;
  logic error;
  int stream;
  build_register_map();
  setup_recovery(1'b0);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  stream = queue_stream(test_case, 2, 0, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  check_end(frames[0]);
  wait_row_accepted(stream, 0);

  // the read samples the registers after the reset
  register_reset_in_access(DOF_CTRL_OFFSET, 1'b0, '0, data, error);
  if (data !== 32'h0) fail($sformatf("CTRL read across presetn returned 0x%08h, expected 0", data));

  register_reset_in_access(DOF_INT_ENABLE_OFFSET, 1'b1, DOF_INT_FRAME_MASK, data, error);
  expect_register_file_reset(1'b1, DOF_INT_ENABLE_OFFSET, DOF_INT_FRAME_MASK,
                             "after presetn in an access");

  // frames in flight finish on their own copies, and irq_frame follows the new enable
  check_end(frames[1]);
  check_end(frames[2]);
  wait_stream_done();
  wait_idle();
  check_counters_all(0, 2, 0, 0, 0, 0, 0, "after presetn with two frames in flight");

  // ENABLE was 0, so the next frame has no reference
  program_registers(1'b0);
  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 3, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 4, DOF_OUTCOME_COMPLETE));
  check_end(frames[3]);
  check_end(frames[4]);
  wait_idle();
  check_log_empty();
  check_counters_all(2, 3, 0, 0, 0, 1, 0, "at the end");
endtask
