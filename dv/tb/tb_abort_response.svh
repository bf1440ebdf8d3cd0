// An ABORT write placed a few cycles before or after one AXI write response or read beat, at a
// fixed memory latency, then the records of the abort and two frames after the drain

localparam int RESPONSE_LIMIT = 40000;

// reads of ROW_PROGRESS go on back to back this long after the ABORT
localparam int RESPONSE_POLL_CYCLES = 800;

// the marked transaction: its kind, the frame, level and row that issue it, and the beat of a
// read
string response_kind = "flow";
int response_frame = 18;
int response_row = 3;
int response_level = 0;
int response_beat = 0;
int response_latency = 200;
int response_next_vblank = 2;
string response_where = "";

// the marked transaction as found, and the edges of its acceptance and of the ABORT write
int response_id = 0;
int response_beats = 1;
addr_t response_address = '0;
longint unsigned response_accepted = 0;
longint unsigned response_abort = 0;

function automatic void response_fail(string message);
  fail($sformatf(
       "abort_response kind=%s, case %s, MAX_WIDTH %0d build, seed %0d, %s: %s",
       response_kind,
       case_name,
       dof_pkg::MAX_WIDTH,
       seed,
       response_where,
       message
       ));
endfunction

// flow write bursts of one row, cut at every 256-byte boundary
function automatic int response_row_bursts(int y);
  addr_t first;
  addr_t last;
  first = layout.flow_addr(0, y);
  last  = layout.flow_addr(test_case.width - 1, y) + 3;
  return int'(last >> 8) - int'(first >> 8) + 1;
endfunction

// Rows of a frame whose every flow write response was accepted at or before an edge. Frames
// write their rows in turn from reset, and rows complete in order.
function automatic int response_rows_done(int number, longint unsigned limit);
  int index;
  int rows;
  int bursts;
  bit row_done;
  index = 0;
  for (int frame = 0; frame < number; frame++) begin
    for (int y = 0; y < test_case.height; y++) index += response_row_bursts(y);
  end
  rows = 0;
  for (int y = 0; y < test_case.height; y++) begin
    bursts = response_row_bursts(y);
    row_done = 1'b1;
    for (int burst = 0; burst < bursts; burst++) begin
      if (index + burst >= take_flow_cycles.size() || take_flow_cycles[index+burst] > limit) begin
        row_done = 1'b0;
      end
    end
    if (!row_done) break;
    rows++;
    index += bursts;
  end
  return rows;
endfunction

function automatic bit response_is_read();
  return response_kind == "band";
endfunction

// the marked transaction heads its queue in the memory model, held back
function automatic bit response_at_head();
  if (response_is_read()) begin
    return u_dram.read_beats[response_id].size() != 0 &&
        u_dram.read_beats[response_id][0].due == '1;
  end
  return u_dram.write_responses[response_id].size() != 0 &&
      u_dram.write_responses[response_id][0].due == '1 &&
      u_dram.write_responses[response_id][0].addr == response_address;
endfunction

// Finds the marked transaction and holds it back. Once it heads its queue with its channel
// idle, and the other write ID held for a write, it may go at its own due cycle, or 8 cycles
// later if that has passed, so that the ABORT can be set up ahead of it.
task automatic response_hold(int stream, output longint unsigned release_at);
  longint unsigned natural;
  longint unsigned deadline;
  addr_t address;
  int index;
  int first;
  int other;
  deadline = cycle + RESPONSE_LIMIT;
  natural = 0;
  case (response_kind)
    "flow": begin
      response_id = int'(DOF_AXI_ID_FLOW);
      address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
      wait_row_accepted(stream, test_case.height - 1);
    end
    "pyramid", "error": begin
      response_id = int'(DOF_AXI_ID_PYRAMID);
      address = layout.pyr_addr(response_frame % 2, response_level, 0, response_row);
      wait_row_accepted(stream, response_row << response_level);
    end
    default: begin
      response_id = int'(DOF_AXI_ID_BAND);
      if (response_row < 0) begin
        while (!u_stream.first_accept.exists(stream)) @(posedge clk);
      end else begin
        wait_row_accepted(stream, response_row);
      end
    end
  endcase
  other = (response_id == int'(DOF_AXI_ID_FLOW)) ? int'(DOF_AXI_ID_PYRAMID) :
      int'(DOF_AXI_ID_FLOW);

  // the transaction, as soon as the memory model holds it
  if (response_is_read()) begin
    do begin
      @(posedge clk);
    end while (!(m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == response_id) &&
               cycle < deadline);
    response_address = m_axi_araddr;
    response_beats = int'(m_axi_arlen) + 1;
    @(negedge clk);
    first = u_dram.read_beats[response_id].size() - response_beats;
    if (cycle < deadline && first >= 0) begin
      natural = u_dram.read_beats[response_id][first].due;
      for (int beat = first; beat < u_dram.read_beats[response_id].size(); beat++) begin
        u_dram.read_beats[response_id][beat].due = '1;
      end
    end
  end else begin
    while (natural == 0 && cycle < deadline) begin
      @(negedge clk);
      index = take_response_index(response_id, address);
      if (index >= 0) begin
        natural = u_dram.write_responses[response_id][index].due;
        response_address = u_dram.write_responses[response_id][index].addr;
        u_dram.write_responses[response_id][index].due = '1;
        if (response_kind == "error") u_dram.write_responses[response_id][index].resp = 2'b10;
      end
    end
  end
  if (natural == 0) begin
    response_fail("the marked transaction was never issued");
    finish_test();
  end

  // at the head of its queue, with nothing else on its channel
  forever begin
    if (cycle + 8 >= natural) begin
      if (!response_is_read()) u_dram.hold[other] = 1'b1;
      if (response_at_head() && (response_is_read() ? !u_dram.r_active && !u_dram.r_locked :
                                 !u_dram.b_active)) begin
        break;
      end
    end
    if (cycle > deadline) begin
      response_fail("the marked transaction never reached the head of its queue");
      finish_test();
    end
    @(negedge clk);
  end
  release_at = (natural > cycle + 8) ? natural : cycle + 8;
  $display("%s: %s burst at 0x%010h due at cycle %0d, released at %0d", response_where,
           response_kind, response_address, natural, release_at);
endtask

// lets the marked transaction go at the falling edge of a cycle, and returns the edge that
// accepts its marked beat
task automatic response_release(longint unsigned release_at);
  int count;
  while (cycle < release_at) @(negedge clk);
  if (response_is_read()) begin
    for (int beat = 0; beat < response_beats; beat++) u_dram.read_beats[response_id][beat].due = 0;
  end else begin
    u_dram.write_responses[response_id][0].due = 0;
  end
  count = 0;
  forever begin
    @(posedge clk);
    if (response_is_read() ? m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == response_id :
        m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == response_id) begin
      if (count == (response_is_read() ? response_beat : 0)) break;
      count++;
    end
  end
  response_accepted = cycle;
  @(negedge clk);
  foreach (u_dram.hold[id]) u_dram.hold[id] = 1'b0;
endtask

// Every ROW_PROGRESS read after the ABORT shows no row whose response came after it, and the
// reads never go back. The last read, after the drain, shows every row of its frame that had
// its responses by the ABORT. With the flow response marked, that frame is the marked one, or
// the frame behind it with no rows if the back end took it between the two.
function automatic void response_check_progress();
  logic [31:0] data;
  logic [31:0] previous;
  logic [31:0] expected;
  int number;
  int done;
  int broken;
  bit seen;
  broken = 0;
  seen = 1'b0;
  previous = '0;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
    if (events_reads[index].cycle <= response_abort) continue;
    data = events_reads[index].data;
    number = int'(data[31:16]);
    done = response_rows_done(number, response_abort);
    if (number > response_frame + 1 || number + 1 < response_frame || int'(data[11:0]) > done ||
        (seen && (data[31:16] < previous[31:16] ||
                  (data[31:16] == previous[31:16] && data[11:0] < previous[11:0])))) begin
      if (broken++ == 0) begin
        response_fail($sformatf(
                      "ROW_PROGRESS read at edge N+%0d returned 0x%08h, after 0x%08h, with %0d rows of frame %0d complete by the ABORT at edge N",
                      events_reads[index].cycle - response_abort,
                      data,
                      previous,
                      done,
                      number
                      ));
      end
    end
    if (response_kind == "flow") begin
      expected = field(response_frame, DOF_ROW_PROGRESS_FRAME_SHIFT) | 32'(response_rows_done(
          response_frame, response_abort));
      if (data !== expected && !(response_accepted < response_abort && number == response_frame + 1
          && data[11:0] == 0) && !(response_accepted <= response_abort &&
          data == expected - 1)) begin
        if (broken++ == 0) begin
          response_fail($sformatf(
                        "ROW_PROGRESS read at edge N+%0d returned 0x%08h, expected 0x%08h, with the last flow response at edge N%s%0d",
                        events_reads[index].cycle - response_abort,
                        data,
                        expected,
                        (response_accepted >= response_abort) ? "+" : "-",
                        (response_accepted >= response_abort) ?
                            response_accepted - response_abort : response_abort - response_accepted
                        ));
        end
      end
    end
    previous = data;
    seen = 1'b1;
  end
  if (!seen) begin
    response_fail("no ROW_PROGRESS read after the ABORT");
    return;
  end
  number = int'(previous[31:16]);
  if (int'(previous[11:0]) != response_rows_done(number, response_abort)) begin
    response_fail($sformatf(
                  "ROW_PROGRESS after the drain reads 0x%08h, expected %0d rows of frame %0d",
                  previous,
                  response_rows_done(
                      number, response_abort
                  ),
                  number
                  ));
  end
  if (broken > 1) response_fail($sformatf("%0d ROW_PROGRESS reads broke the rules", broken));
endfunction

// the records of the abort, from the frames started and ended by the ABORT's edge
task automatic response_check_records(int started);
  logic [31:0] data;
  int done;
  int aborted;
  done = 0;
  while (done < started && response_rows_done(done, response_abort) == test_case.height) done++;
  aborted = started - done;
  $display("%s: %0d frames started, %0d ended by the ABORT, %0d aborted", response_where, started,
           done, aborted);
  check_counters_all(started, done - 1, 0, aborted, 0, 1, 0, "after the drain");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(started - 1, (aborted != 0) ? DOF_OUTCOME_ABORTED :
                                           DOF_OUTCOME_COMPLETE), "LAST_FRAME after the drain");
  reg_expect(DOF_STATUS_OFFSET, field(started, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the drain");
  if (response_kind == "error") begin
    reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_AXI_ERROR_MASK,
               "INT_STATUS after the drain", DOF_INT_FRAME_MASK | DOF_INT_AXI_ERROR_MASK);
    reg_expect(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK | field(
               response_id, DOF_AXI_ERR_INFO_CLIENT_SHIFT) | field(
               2, DOF_AXI_ERR_INFO_RESP_SHIFT) | field(
               1, DOF_AXI_ERR_INFO_COUNT_SHIFT), "AXI_ERR_INFO after the drain");
    reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, response_address[31:0], "AXI_ERR_ADDR_LO");
    reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, 32'(response_address[39:32]), "AXI_ERR_ADDR_HI");
  end else begin
    reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK, "INT_STATUS after the drain",
               DOF_INT_FRAME_MASK | DOF_INT_AXI_ERROR_MASK);
    reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO after the drain");
  end
  reg_read(DOF_ROW_PROGRESS_OFFSET, data);
endtask

// One pass from reset. The marked transaction is accepted late cycles after the ABORT's edge
// (before it for a negative late).
task automatic response_pass(int pass, int late);
  dof_tb_expect frames[$];
  longint unsigned release_at;
  longint unsigned deadline;
  logic [31:0] status;
  logic [31:0] started;
  int streams[$];
  int last;
  int stream;
  response_where = $sformatf("pass %0d, ABORT at edge N, marked %s accepted at N%s%0d", pass,
                             response_is_read() ? "beat" : "response", (late < 0) ? "-" : "+",
                             (late < 0) ? -late : late);
  events_begin_pass(pass);
  u_dram.latency_min = response_latency;
  u_dram.latency_max = response_latency;
  rows_paused = 1'b1;
  if_interlock_check = 1'b1;
  take_flow_cycles.delete();

  // the frames up to the marked one, and with a flow response marked the frame behind it, which
  // follows at a short blanking so that it is in flight at the ABORT
  last = (response_kind == "flow") ? response_frame + 1 : response_frame;
  for (int number = 0; number <= last; number++) begin
    streams.push_back(queue_case_frame(
                      number % test_case.frames,
                      (number == 0) ? first_vblank_lines :
                      (number > response_frame) ? response_next_vblank : vblank_lines
                      ));
  end
  response_hold(streams[response_frame], release_at);

  // the ABORT at its edge, with ROW_PROGRESS read back to back around it
  take_start_poll();
  take_round = '{DOF_ROW_PROGRESS_OFFSET[11:0]};
  take_write_offset = DOF_CMD_OFFSET[11:0];
  take_write_data = DOF_CMD_ABORT_MASK;
  take_write_setup = release_at + 64'(response_is_read() ? response_beat : 0) - 64'(late);
  take_write_armed = 1'b1;
  response_release(release_at);
  while (take_write_armed) @(posedge clk);
  response_abort = take_write_done;
  @(negedge clk);
  u_stream.flush();
  $display("%s: marked beat accepted at edge %0d, ABORT at %0d", response_where,
           response_accepted, response_abort);
  if (longint'(response_accepted) - longint'(response_abort) != longint'(late)) begin
    response_fail($sformatf("the marked beat came %0d cycles after the ABORT, not %0d",
                            longint'(response_accepted) - longint'(response_abort), late));
  end
  repeat (RESPONSE_POLL_CYCLES) @(posedge clk);
  take_stop_poll();

  // the drain, then the records, with ROW_PROGRESS read once more well after it
  deadline = cycle + RESPONSE_LIMIT;
  do begin
    reg_read(DOF_STATUS_OFFSET, status);
    if (cycle > deadline) begin
      response_fail($sformatf("STATUS 0x%08h long after the ABORT", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end while ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) != 0);
  repeat (400) @(posedge clk);
  started = 32'(status[31:16]);
  response_check_records(int'(started));
  response_check_progress();

  // a frame without a reference and a complete one, each against the model
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  error_response_seen = 1'b0;
  rows_paused = 1'b0;
  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, int'(started),
                              DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, int'(started) + 1,
                              DOF_OUTCOME_COMPLETE));
  check_end(frames[0]);
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK, "REF_VALID after the first frame",
             DOF_STATUS_REF_VALID_MASK);
  check_end(frames[1]);
  wait_idle();
  check_log_empty();
  reg_expect(DOF_STATUS_OFFSET, field(int'(started) + 2, DOF_STATUS_NEXT_FRAME_SHIFT) |
             DOF_STATUS_REF_VALID_MASK, "STATUS at the end");
  reg_expect(DOF_INT_STATUS_OFFSET, 32'h0, "INT_STATUS at the end", DOF_INT_ERROR_MASK);
  $display("%s: checked", response_where);
endtask

task automatic test_abort_response();
  int first_late;
  int last_late;
  int pass;
  void'($value$plusargs("kind=%s", response_kind));
  void'($value$plusargs("frame=%d", response_frame));
  void'($value$plusargs("row=%d", response_row));
  void'($value$plusargs("level=%d", response_level));
  void'($value$plusargs("beat=%d", response_beat));
  void'($value$plusargs("latency=%d", response_latency));
  void'($value$plusargs("next_vblank=%d", response_next_vblank));
  first_late = -3;
  last_late = 3;
  void'($value$plusargs("first_late=%d", first_late));
  void'($value$plusargs("last_late=%d", last_late));
  if (!(response_kind inside {"flow", "pyramid", "error", "band"})) begin
    fail($sformatf("abort_response has no kind %s", response_kind));
    return;
  end
  setup_case();
  if (test_case.frames < 3) begin
    fail($sformatf("case %s has fewer than three frames", case_name));
    return;
  end
  pass = 0;
  for (int late = first_late; late <= last_late; late++) begin
    response_pass(pass, late);
    pass++;
  end
endtask
