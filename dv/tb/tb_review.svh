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

// A prior run of case frames 0 to 2, a fault in frame 3, which uses the map of frame 2, and the
// case again from frame 0. +fault=abort: ABORT in the middle of frame 3. abort_pending: frame 4
// pending behind frame 3 at the ABORT, so that both end aborted. drop: frame 4 cut to two rows
// while frame 3 holds the back end, then dropped by the start of frame 5. write: SLVERR on a
// prior row that frame 3 writes. read: DECERR on a prior row that frame 3 reads. The first frame
// after the fault has no reference, the second runs without the map and the third uses it.
task automatic test_prior_recovery();
  dof_tb_expect frames[$];
  dof_tb_expect frame;
  dof_tb_expect faulty;
  dof_tb_expect dropped;
  logic [31:0] status;
  logic [31:0] info;
  logic [31:0] last_frame;
  logic [31:0] started;
  logic [31:0] known;
  logic [1:0] resp;
  addr_t error_addr;
  faults_t faults;
  string fault;
  longint unsigned limit;
  int client;
  int stream;
  int faulty_stream;
  int first;
  int prior_rows;
  int complete;
  int used;
  bit by_error;
  fault = "abort";
  void'($value$plusargs("fault=%s", fault));
  by_error = fault == "write" || fault == "read";
  setup_recovery(1'b0);
  if (test_case.prior_enable == 0 || test_case.frames < 4) begin
    fail($sformatf("case %s has no prior map or fewer than four frames", case_name));
    finish_test();
  end
  prior_rows = layout.prior_height;
  known = DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK | DOF_STATUS_NEXT_FRAME_MASK;

  // frames 0 to 2 leave the map of frame 2 in use
  for (int index = 0; index < 3; index++) begin
    stream = queue_stream(test_case, index, (index == 0) ? first_vblank_lines : vblank_lines,
                          clean());
    frame = expect_end(test_case, layout, stream, index, index,
                       (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE);
    expect_prior(frame, index, index == 2);
    frames.push_back(frame);
  end
  foreach (frames[index]) check_end(frames[index]);
  frames.delete();
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK |
             field(3, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS after three frames", known);

  // the fault in frame 3
  client = (fault == "read") ? int'(DOF_AXI_ID_BAND) : int'(DOF_AXI_ID_FLOW);
  resp = (fault == "read") ? 2'b11 : 2'b10;
  error_addr = layout.prior_addr((fault == "read") ? 0 : 1, 0, prior_rows / 2);
  if (by_error) begin
    u_dram.error_addr = error_addr;
    u_dram.error_id = client;
    u_dram.error_resp = resp;
    u_dram.error_addr_once = 1'b1;
    u_dram.error_addr_armed = 1'b1;
    $display("%s placed on the prior row %0d at 0x%010h", (fault == "read") ? "DECERR" : "SLVERR",
             prior_rows / 2, error_addr);
  end
  faulty_stream = queue_stream(test_case, 3, vblank_lines, clean());
  faulty = expect_end(test_case, layout, faulty_stream, 3, 3,
                      (fault == "drop") ? DOF_OUTCOME_COMPLETE : DOF_OUTCOME_ABORTED);
  expect_prior(faulty, 3, 1'b1);
  if (fault != "drop") scoreboard.expect_rows(faulty_stream, 3, test_case.width, test_case.height);

  case (fault)
    "abort": begin
      wait_row_accepted(faulty_stream, test_case.height / 2);
      rows_paused = 1'b1;
      reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
      $display("ABORT written at cycle %0d", u_apb.done_cycle);
    end
    "abort_pending": begin
      void'(queue_stream(test_case, 0, 1, clean()));
      prior_used_expected[4] = 1'b1;
      hold_flow_from_last_row(faulty_stream);
      wait_stream_done();
      poll_status(DOF_STATUS_PENDING_MASK, "frame 4 pending", status);
      rows_paused = 1'b1;
      reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
      $display("ABORT written at cycle %0d with STATUS 0x%08h", u_apb.done_cycle, status);
      release_flow_responses(u_dram.gap_percent);
    end
    "drop": begin
      hold_flow_from_last_row(faulty_stream);
      faults = clean();
      faults.cut_rows = 2;
      stream = queue_stream(test_case, 0, 1, faults);
      dropped = new(test_case, layout, 0, 4, int'(DOF_OUTCOME_DROPPED), 1'b1);
      dropped.rows = 2;
      dropped.stream = stream;
      prior_used_expected[4] = 1'b1;

      // the start of frame 5 ends frame 4, which is then pending, and drops it
      stream = queue_stream(test_case, 0, 0, clean());
      frame = expect_end(test_case, layout, stream, 0, 5, DOF_OUTCOME_NO_REFERENCE);
      expect_prior(frame, 0, 1'b0);
      frames.push_back(frame);

      // frame 3 is held in the back end, so the drop is the only record meanwhile
      limit = cycle + 4 * line_period;
      do begin
        reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
      end while (last_frame !== prior_record(4, DOF_OUTCOME_DROPPED) && cycle < limit);
      if (last_frame !== prior_record(4, DOF_OUTCOME_DROPPED)) begin
        fail($sformatf("LAST_FRAME 0x%08h after the start of frame 5, expected 0x%08h", last_frame,
                       prior_record(4, DOF_OUTCOME_DROPPED)));
      end
      reg_read(DOF_INT_STATUS_OFFSET, status);
      if ((status & DOF_INT_DROPPED_MASK) == 0) fail("INT_STATUS.DROPPED not set by the drop");
      reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
      release_flow_responses(u_dram.gap_percent);
      check_end(faulty);
      check_frame_pyramid(dropped);
    end
    default: begin
      limit = cycle + frame_limit(2 * test_case.height);
      while (!error_response_seen && cycle < limit) @(posedge clk);
      if (!error_response_seen) begin
        fail($sformatf("the prior burst at 0x%010h never returned its error", error_addr));
        finish_test();
      end
      $display("error on the prior burst returned at cycle %0d", error_response_cycle);
    end
  endcase

  if (fault == "drop") begin
    first = 5;
  end else begin
    wait_abort_interrupt("frame 3 after the fault");
    wait_frame_interrupt(last_frame, status);
    wait_stream_done();
    wait_idle();
    reg_read(DOF_FRAMES_STARTED_OFFSET, started);
    first = int'(started);
    $display("after the fault: LAST_FRAME 0x%08h, %0d frames started", last_frame, started);
    if (first != ((fault == "abort_pending") ? 5 : 4)) begin
      fail($sformatf("%0d frames started before the drain ended, expected %0d", first,
                     (fault == "abort_pending") ? 5 : 4));
    end
    if (last_frame !== prior_record(first - 1, DOF_OUTCOME_ABORTED)) begin
      fail($sformatf("LAST_FRAME 0x%08h after the fault, expected 0x%08h", last_frame,
                     prior_record(first - 1, DOF_OUTCOME_ABORTED)));
    end
    check_counters_all(first, 2, 0, first - 3, 0, 1, 0, "after the fault");
    reg_expect(DOF_FRAMES_PRIOR_OFFSET, 1, "FRAMES_PRIOR after the fault (frame 2 only)");
    reg_expect(DOF_STATUS_OFFSET, field(first, DOF_STATUS_NEXT_FRAME_SHIFT),
               "STATUS after the drain (reference and prior flags cleared)", known);
    if (by_error) begin
      if (u_dram.errors_injected != 1) begin
        fail($sformatf("%0d error responses returned, expected one", u_dram.errors_injected));
      end
      reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
      if (info !== (DOF_AXI_ERR_INFO_VALID_MASK | field(client, DOF_AXI_ERR_INFO_CLIENT_SHIFT) |
                    field(resp, DOF_AXI_ERR_INFO_RESP_SHIFT) |
                    field(1, DOF_AXI_ERR_INFO_COUNT_SHIFT))) begin
        fail($sformatf("AXI_ERR_INFO 0x%08h, expected valid, client %0d, response %0d, count 1",
                       info, client, resp));
      end
      reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, error_addr[31:0], "AXI_ERR_ADDR_LO of the prior row");
      reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, 32'(error_addr[39:32]),
                 "AXI_ERR_ADDR_HI of the prior row");
      reg_read(DOF_INT_STATUS_OFFSET, status);
      if ((status & DOF_INT_AXI_ERROR_MASK) == 0) fail("INT_STATUS.AXI_ERROR not set by the error");
    end else begin
      reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO after ABORT");
    end
    reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
    u_dram.memory.clear_log();
    scoreboard.reset_rows();
    scoreboard.reset_prior();
    rows_paused = 1'b0;
  end

  // the case again: no reference, no map, then the map of the frame before
  for (int index = (fault == "drop") ? 1 : 0; index < 4; index++) begin
    stream = queue_stream(test_case, index, (index == 0) ? 2 : vblank_lines, clean());
    frame = expect_end(test_case, layout, stream, index, first + index,
                       (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE);
    expect_prior(frame, index, index >= 2);
    frames.push_back(frame);
  end
  foreach (frames[index]) check_end(frames[index]);
  wait_idle();
  check_log_empty();

  complete = (fault == "drop") ? 6 : 5;
  used = (fault == "drop") ? 4 : 3;
  check_counters_all(first + 4, complete, 0, (fault == "drop") ? 0 : first - 3,
                     (fault == "drop") ? 1 : 0, 2, 0, "at the end");
  reg_expect(DOF_FRAMES_PRIOR_OFFSET, used, "FRAMES_PRIOR at the end");
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK |
             field(first + 4, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS at the end", known);
endtask

// Memory-source frames of a prior case. Once the back end has taken frame +stall_frame, the
// ready of the flow-write ID is held low for +stall_cycles, so that level 0 cannot write while
// the coarsest rows of that frame are ready and their prior rows wait for a free row buffer.
task automatic test_prior_write_stall();
  dof_tb_expect frames[$];
  dof_tb_expect frame;
  logic [31:0] progress;
  longint unsigned limit;
  longint unsigned stall_start;
  int unsigned stall_frame;
  int unsigned stall_length;
  int unsigned prior_reads;
  int unsigned flow_writes;
  int stream;
  stall_frame  = 2;
  stall_length = 23000;
  void'($value$plusargs("stall_frame=%d", stall_frame));
  void'($value$plusargs("stall_cycles=%d", stall_length));
  setup_recovery(1'b1);
  if (test_case.prior_enable == 0 || int'(stall_frame) >= test_case.frames) begin
    fail($sformatf("case %s has no prior map or no frame %0d", case_name, stall_frame));
    finish_test();
  end
  u_dram.class_rates = 1'b1;
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;

  // the stall, from the cycle in which ROW_PROGRESS first shows the frame
  fork
    begin
      limit = cycle + frame_limit(4 * test_case.height);
      do begin
        reg_read(DOF_ROW_PROGRESS_OFFSET, progress);
      end while (progress[31:16] != 16'(stall_frame) && cycle < limit);
      if (progress[31:16] != 16'(stall_frame)) begin
        fail($sformatf("the back end never took frame %0d", stall_frame));
        finish_test();
      end
      u_dram.class_ready_percent[int'(DOF_AXI_ID_FLOW)] = 0;
      stall_start = cycle;
      prior_reads = 0;
      flow_writes = 0;
      repeat (stall_length) begin
        @(posedge clk);
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'(DOF_AXI_ID_BAND) &&
            m_axi_araddr >= layout.prior_addr((stall_frame + 1) % 2, 0, 0) &&
            m_axi_araddr < layout.prior_addr((stall_frame + 1) % 2, 0, layout.prior_height)) begin
          prior_reads++;
        end
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == 2'(DOF_AXI_ID_FLOW)) flow_writes++;
      end
      u_dram.class_ready_percent[int'(DOF_AXI_ID_FLOW)] = u_dram.ready_percent;
      reg_read(DOF_ROW_PROGRESS_OFFSET, progress);
      $display(
          "flow-write ready low from cycle %0d for %0d cycles: %0d prior reads, %0d flow-write bursts accepted, ROW_PROGRESS 0x%08h at its end",
          stall_start, stall_length, prior_reads, flow_writes, progress);
      if (progress[31:16] != 16'(stall_frame)) begin
        fail($sformatf("frame %0d left the back end while its writes were stalled", stall_frame));
      end
    end
  join_none

  for (int index = 0; index < test_case.frames; index++) begin
    start_frame(index, 0, 1'b1, index, stream);
    frame = expect_end(test_case, layout, -1, index, index,
                       (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE);
    expect_prior(frame, index, test_case.prior_used.exists(index) && test_case.prior_used[index]);
    frames.push_back(frame);
    if (index > 0) check_end(frames[index-1]);
  end
  check_end(frames[test_case.frames-1]);
  wait_idle();
  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0, "at the end");
  reg_expect(DOF_FRAMES_PRIOR_OFFSET, test_case.frames - 2, "FRAMES_PRIOR at the end");
  check_error_bits(32'h0, "at the end");
endtask

// One memory-source START per candidate, engine idle. An accepted start is aborted before any
// source data return and must not use the map. A rejected one must count in FRAMES_REJECTED and
// set INT_STATUS.INVALID_CONFIG.
task automatic prior_candidate(string what, int width, int levels, bit enable,
                               int unsigned pitch, bit accept);
  logic [31:0] started_before;
  logic [31:0] rejected_before;
  logic [31:0] started;
  logic [31:0] rejected;
  logic [31:0] status;
  logic [31:0] flags;
  logic [31:0] last_frame;
  longint unsigned limit;
  string verdict;
  program_check_base(width, 8, levels);
  reg_write(DOF_FLOW_CFG_OFFSET, field(levels, DOF_FLOW_CFG_LEVELS_SHIFT) |
            field(1, DOF_FLOW_CFG_ITERATIONS_SHIFT) |
            (enable ? DOF_FLOW_CFG_PRIOR_ENABLE_MASK : 32'h0));
  reg_write(DOF_PRIOR_PITCH_OFFSET, pitch);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_read(DOF_FRAMES_STARTED_OFFSET, started_before);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, rejected_before);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  limit = cycle + 20000;
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the start of %s", status, what));
      finish_test();
    end
    repeat (8) @(posedge clk);
  end
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, rejected);
  reg_read(DOF_INT_STATUS_OFFSET, flags);
  reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
  verdict = (started != started_before) ? "accepted" :
      (rejected != rejected_before) ? "rejected" : "neither accepted nor rejected";
  $display("%s: %s, INT_STATUS 0x%08h, LAST_FRAME 0x%08h", what, verdict, flags, last_frame);
  if (accept && !(started == started_before + 1 && rejected == rejected_before &&
                  (flags & DOF_INT_INVALID_CONFIG_MASK) == 0)) begin
    fail($sformatf(
         "%s must be accepted: FRAMES_STARTED %0d to %0d, FRAMES_REJECTED %0d to %0d, INT_STATUS 0x%08h",
         what, started_before, started, rejected_before, rejected, flags));
  end
  if (accept && (last_frame & DOF_LAST_FRAME_PRIOR_MASK) != 0) begin
    fail($sformatf("%s: LAST_FRAME 0x%08h shows the map used by a frame without a reference",
                   what, last_frame));
  end
  if (!accept && !(started == started_before && rejected == rejected_before + 1 &&
                   (flags & DOF_INT_INVALID_CONFIG_MASK) != 0)) begin
    fail($sformatf(
         "%s must be rejected: FRAMES_STARTED %0d to %0d, FRAMES_REJECTED %0d to %0d, INT_STATUS 0x%08h",
         what, started_before, started, rejected_before, rejected, flags));
  end
endtask

task automatic test_prior_config();
  logic [31:0] status;
  int max_width;
  int max_levels;
  int prior_max;
  int wide;
  max_width  = int'(dof_pkg::MAX_WIDTH);
  max_levels = int'(dof_pkg::MAX_LEVELS);
  prior_max  = (max_width + (1 << (max_levels - 1)) - 1) >> (max_levels - 1);
  $display("PRIOR_MAX_WIDTH %0d at MAX_WIDTH %0d, MAX_LEVELS %0d", prior_max, max_width,
           max_levels);
  setup_recovery(1'b1);
  u_apb.gap_percent = 0;
  u_dram.latency_min = 400;
  u_dram.latency_max = 600;
  reg_write(DOF_INT_ENABLE_OFFSET, 32'h0);

  // every level count at MAX_WIDTH, with and without the map
  for (int levels = 1; levels <= max_levels; levels++) begin
    wide = int'(level_size(max_width, levels - 1));
    prior_candidate($sformatf("PRIOR_ENABLE, WIDTH %0d, LEVELS %0d", max_width, levels),
                        max_width, levels, 1'b1, WIDE_PITCH, wide <= prior_max);
    prior_candidate($sformatf("WIDTH %0d, LEVELS %0d without the map", max_width, levels),
                        max_width, levels, 1'b0, WIDE_PITCH, 1'b1);
  end

  // the widest coarsest level one level up
  if (max_levels > 1) begin
    wide = prior_max << (max_levels - 2);
    if (wide + 1 <= max_width) begin
      prior_candidate($sformatf("PRIOR_ENABLE, WIDTH %0d, LEVELS %0d", wide, max_levels - 1),
                          wide, max_levels - 1, 1'b1, WIDE_PITCH, 1'b1);
      prior_candidate($sformatf("PRIOR_ENABLE, WIDTH %0d, LEVELS %0d", wide + 1,
                                    max_levels - 1), wide + 1, max_levels - 1, 1'b1, WIDE_PITCH,
                          1'b0);
    end
  end

  // PRIOR_PITCH at and one 64-byte step below 4 x W(L-1)
  wide = int'(level_size(max_width, max_levels - 1));
  prior_candidate($sformatf("PRIOR_PITCH %0d at WIDTH %0d, LEVELS %0d", round_up64(4 * wide),
                                max_width, max_levels), max_width, max_levels, 1'b1,
                      round_up64(4 * wide), 1'b1);
  prior_candidate($sformatf("PRIOR_PITCH %0d at WIDTH %0d, LEVELS %0d",
                                round_up64(4 * wide) - 64, max_width, max_levels), max_width,
                      max_levels, 1'b1, round_up64(4 * wide) - 64, 1'b0);
  prior_candidate($sformatf("PRIOR_PITCH %0d without the map", round_up64(4 * wide) - 64),
                      max_width, max_levels, 1'b0, round_up64(4 * wide) - 64, 1'b1);
  reg_read(DOF_STATUS_OFFSET, status);
  if ((status & DOF_STATUS_PRIOR_VALID_MASK) != 0) fail("STATUS.PRIOR_VALID set after aborted starts");
  check_log_empty();
endtask
