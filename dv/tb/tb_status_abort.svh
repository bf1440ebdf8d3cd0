// STATUS and ROW_PROGRESS read back to back after an ABORT write or an error response that ends
// a pending frame

// Frames of a pass from reset. Frame A runs without a reference, and frame B follows it with a
// short blanking, so that B's front end ends while A still waits for its flow write responses.
localparam int ABORT_FRAME_A = 0;
localparam int ABORT_FRAME_B = 1;
localparam int ABORT_FRAME_C = 2;
localparam int ABORT_GAP = 8;
localparam int ABORT_LATENCY = 600;
localparam int ABORT_LIMIT = 20000;
localparam int ABORT_QUIET = 64;

// STATUS of the directed drain case: BUSY, BACK_BUSY, PENDING and REF_VALID with frame B counted
localparam logic [31:0] ABORT_BEFORE = 32'h0002_002d;
localparam logic [31:0] ABORT_AFTER = 32'h0002_0045;

// every STATUS flag that an ABORT or an error drain clears for good here
localparam logic [31:0] ABORT_CLEARED = DOF_STATUS_PENDING_MASK | DOF_STATUS_REF_VALID_MASK |
    DOF_STATUS_PRIOR_VALID_MASK | DOF_STATUS_START_HELD_MASK;

string abort_part = "drain";
string abort_where = "";
bit abort_polling = 1'b0;
bit abort_running = 1'b0;
logic [11:0] abort_round[$];
logic [11:0] abort_round_after[$];

// the ABORT write, at an exact setup cycle or at once after a STATUS read of abort_value, and
// the idle cycles after it
bit abort_armed = 1'b0;
bit abort_on_value = 1'b0;
logic [31:0] abort_value = '0;
longint unsigned abort_setup = 0;
longint unsigned abort_done = 0;
longint unsigned abort_trigger_done = 0;
int unsigned abort_outstanding = 0;
int abort_phase = 0;

// the reads restart at the first register of the round at an exact cycle
bit abort_sync_armed = 1'b0;
longint unsigned abort_sync = 0;

// flow write responses and the first error response of the pass
longint unsigned abort_flow_cycles[$];
longint unsigned abort_error_cycle = 0;

always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready) begin
    if (m_axi_bid == 2'(DOF_AXI_ID_FLOW)) abort_flow_cycles.push_back(cycle);
    if (m_axi_bresp[1] && abort_error_cycle == 0) abort_error_cycle = cycle;
  end
end

function automatic void abort_fail(string message);
  events_fail($sformatf(
              "status_abort part=%s, MAX_WIDTH %0d build, seed %0d, %s: %s",
              abort_part,
              dof_pkg::MAX_WIDTH,
              seed,
              abort_where,
              message
              ));
endfunction

function automatic string abort_signed(int value);
  return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
endfunction

task automatic abort_write();
  logic [31:0] unused;
  logic error;
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  if (error) abort_fail("the ABORT write returned pslverr");
  abort_done = u_apb.done_cycle;
  abort_outstanding = u_dram.outstanding();
  abort_armed = 1'b0;
  repeat (abort_phase) @(negedge clk);
  abort_round = abort_round_after;
endtask

task automatic abort_poll();
  logic [31:0] data;
  logic [11:0] offset;
  logic error;
  int index;
  index = 0;
  abort_running = 1'b1;
  @(negedge clk);
  while (abort_polling) begin
    if (abort_armed && !abort_on_value && cycle >= abort_setup) begin
      if (cycle != abort_setup) abort_fail($sformatf("the ABORT missed its setup cycle %0d", abort_setup));
      abort_write();
      index = 0;
    end else if (abort_armed && !abort_on_value && cycle + 2 > abort_setup) begin
      @(negedge clk);
    end else if (abort_sync_armed && cycle < abort_sync && cycle + 2 > abort_sync) begin
      @(negedge clk);
    end else begin
      if (abort_sync_armed && cycle >= abort_sync) begin
        if (cycle != abort_sync) abort_fail("the reads missed their restart cycle");
        abort_sync_armed = 1'b0;
        index = 0;
      end
      offset = abort_round[index%abort_round.size()];
      u_apb.access(offset, 1'b0, '0, 4'h0, 1'b1, data, error);
      if (error) abort_fail($sformatf("read of 0x%03h returned pslverr", offset));
      index++;
      if (abort_armed && abort_on_value && offset == DOF_STATUS_OFFSET[11:0] &&
          data == abort_value) begin
        abort_trigger_done = u_apb.done_cycle;
        abort_write();
        index = 0;
      end
    end
  end
  abort_running = 1'b0;
endtask

task automatic abort_start_poll(logic [11:0] round[$]);
  abort_round = round;
  abort_round_after = round;
  abort_armed = 1'b0;
  abort_on_value = 1'b0;
  abort_sync_armed = 1'b0;
  abort_polling = 1'b1;
  fork
    abort_poll();
  join_none
endtask

task automatic abort_stop_poll();
  abort_polling = 1'b0;
  while (abort_running) @(posedge clk);
endtask

task automatic abort_give_up();
  abort_stop_poll();
  finish_test();
endtask

// waits for a STATUS read from now on that shows value under mask
task automatic abort_wait_status(logic [31:0] mask, logic [31:0] value, string what);
  int index;
  longint unsigned deadline;
  index = events_reads.size();
  deadline = cycle + ABORT_LIMIT;
  forever begin
    while (index < events_reads.size()) begin
      if (events_reads[index].offset == DOF_STATUS_OFFSET[11:0] &&
          (events_reads[index].data & mask) == (value & mask)) begin
        return;
      end
      index++;
    end
    if (cycle > deadline) begin
      abort_fail($sformatf(
                 "%s: no STATUS read showed 0x%08h under mask 0x%08h within %0d cycles",
                 what,
                 value & mask,
                 mask,
                 ABORT_LIMIT
                 ));
      abort_give_up();
    end
    @(posedge clk);
  end
endtask

task automatic abort_wait_idle();
  abort_wait_status(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, "engine idle");
  repeat (24) @(posedge clk);
  abort_stop_poll();
endtask

// A pass from reset with frames A and B queued. Without reference, ENABLE is cleared and set
// again between the two frames, so that B has no usable reference and reads no band rows.
task automatic abort_begin_pass(int pass, int unsigned latency, logic [11:0] round[$],
                                output int a_stream, output int b_stream, input bit reference = 1);
  events_begin_pass(pass);
  u_dram.latency_min = latency;
  u_dram.latency_max = latency;
  rows_paused = 1'b1;
  abort_flow_cycles.delete();
  abort_error_cycle = 0;
  abort_done = 0;
  abort_start_poll(round);
  @(negedge clk);
  a_stream = queue_case_frame(ABORT_FRAME_A, 2);
  if (!reference) begin
    wait_row_accepted(a_stream, test_case.height - 1);
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
    @(negedge clk);
  end
  b_stream = drop_queue(test_case, ABORT_FRAME_B, ABORT_GAP, line_period - test_case.width,
                        test_case.height);
endtask

// index in the response queue of an ID of the write burst that holds the address, or -1
function automatic int abort_response_index(int id, addr_t address);
  for (int index = 0; index < u_dram.write_responses[id].size(); index++) begin
    if (address >= u_dram.write_responses[id][index].addr && address < burst_end(
            u_dram.write_responses[id][index].addr, u_dram.write_responses[id][index].len
        )) begin
      return index;
    end
  end
  return -1;
endfunction

// Holds the response of A's last flow burst, as an SLVERR with error set, and with hold_pyramid
// the response of B's last pyramid row, until they alone are outstanding and a STATUS read shows
// B pending.
task automatic abort_hold(int a_stream, bit error, bit hold_pyramid);
  addr_t flow_address;
  addr_t pyramid_address;
  longint unsigned deadline;
  int flow_index;
  int pyramid_index;
  int flow;
  int pyramid;
  int quiet;
  flow = int'(DOF_AXI_ID_FLOW);
  pyramid = int'(DOF_AXI_ID_PYRAMID);
  flow_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  pyramid_address = layout.pyr_addr(ABORT_FRAME_B % 2, 0, 0, test_case.height - 1);
  wait_row_accepted(a_stream, test_case.height - 1);
  deadline = cycle + ABORT_LIMIT;
  flow_index = -1;
  pyramid_index = hold_pyramid ? -1 : 0;
  while ((flow_index < 0 || pyramid_index < 0) && cycle < deadline) begin
    @(negedge clk);
    if (flow_index < 0) begin
      flow_index = abort_response_index(flow, flow_address);
      if (flow_index >= 0) begin
        u_dram.write_responses[flow][flow_index].due = '1;
        if (error) u_dram.write_responses[flow][flow_index].resp = 2'b10;
      end
    end
    if (pyramid_index < 0) begin
      pyramid_index = abort_response_index(pyramid, pyramid_address);
      if (pyramid_index >= 0) u_dram.write_responses[pyramid][pyramid_index].due = '1;
    end
  end
  if (flow_index < 0 || pyramid_index < 0) begin
    abort_fail("the last flow burst of A or the last pyramid burst of B never arrived");
    abort_give_up();
  end
  abort_wait_status(DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_PENDING_MASK, field(
                    ABORT_FRAME_B + 1, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_PENDING_MASK,
                    "B pending behind the held response");
  // the pyramid writes of B's last rows follow its last pixel, so the held responses must stay
  // alone for a while
  deadline = cycle + ABORT_LIMIT;
  quiet = 0;
  while (quiet < ABORT_QUIET && cycle < deadline) begin
    @(negedge clk);
    if (u_dram.outstanding() != (hold_pyramid ? 2 : 1) || m_axi_awvalid || m_axi_wvalid ||
        m_axi_arvalid || u_stream.busy()) begin
      quiet = 0;
    end else begin
      quiet++;
    end
  end
  if (cycle >= deadline) begin
    abort_fail($sformatf(
               "%0d transactions still outstanding beside the held responses", u_dram.outstanding()
               ));
    abort_give_up();
  end
endtask

// lets the held response of one ID go at the falling edge of a cycle
task automatic abort_release(int id, longint unsigned at);
  while (cycle < at) @(negedge clk);
  u_dram.write_responses[id][0].due = 0;
endtask

// whether A's last flow write response was accepted at or before a cycle
function automatic bit abort_a_ended(longint unsigned at);
  return abort_flow_cycles.size() >= test_case.height &&
      abort_flow_cycles[test_case.height-1] <= at;
endfunction

function automatic string abort_status_name(logic [31:0] data);
  string text;
  text = $sformatf("0x%08h", data);
  if (data[DOF_STATUS_PENDING_SHIFT]) text = {text, " PENDING"};
  if (data[DOF_STATUS_DRAINING_SHIFT]) text = {text, " DRAINING"};
  if (data[DOF_STATUS_REF_VALID_SHIFT]) text = {text, " REF_VALID"};
  return text;
endfunction

// Every STATUS read from the first one after from shows PENDING, REF_VALID, PRIOR_VALID and
// START_HELD 0, and with numbered set NEXT_FRAME next. With draining set the first one shows
// DRAINING 1. DRAINING never rises again once it has read 0. Only the first read that breaks
// each rule is reported, with the count of such reads.
function automatic void abort_check_status(longint unsigned from, logic [15:0] next,
                                           bit draining, bit numbered_check = 1'b1);
  logic [31:0] data;
  longint unsigned read_cycle;
  bit first;
  bit fallen;
  int cleared;
  int numbered;
  int risen;
  string cleared_message;
  string numbered_message;
  string risen_message;
  first = 1'b1;
  fallen = 1'b0;
  cleared = 0;
  numbered = 0;
  risen = 0;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_STATUS_OFFSET[11:0]) continue;
    events_check_status(events_reads[index]);
    data = events_reads[index].data;
    read_cycle = events_reads[index].cycle;
    if (read_cycle <= from) continue;
    if (first) begin
      $display("%s: first STATUS read after cycle %0d at cycle %0d: %s", abort_where, from,
               read_cycle, abort_status_name(data));
      if (draining && !data[DOF_STATUS_DRAINING_SHIFT]) begin
        abort_fail($sformatf(
                   "STATUS %s at cycle %0d, the first read after cycle %0d, shows DRAINING 0",
                   abort_status_name(data),
                   read_cycle,
                   from
                   ));
      end
    end
    if ((data & ABORT_CLEARED) != 0 && cleared++ == 0) begin
      cleared_message = $sformatf(
          "STATUS %s at cycle %0d (%0d cycles after cycle %0d), expected PENDING, REF_VALID, PRIOR_VALID and START_HELD 0",
          abort_status_name(data),
          read_cycle,
          read_cycle - from,
          from
      );
    end
    if (numbered_check && data[31:16] != next && numbered++ == 0) begin
      numbered_message = $sformatf(
          "STATUS %s at cycle %0d shows NEXT_FRAME %0d, expected %0d",
          abort_status_name(data),
          read_cycle,
          data[31:16],
          next
      );
    end
    if (fallen && data[DOF_STATUS_DRAINING_SHIFT] && risen++ == 0) begin
      risen_message = $sformatf(
          "STATUS %s at cycle %0d shows DRAINING again after a read showed it 0",
          abort_status_name(data),
          read_cycle
      );
    end
    if (!data[DOF_STATUS_DRAINING_SHIFT]) fallen = 1'b1;
    first = 1'b0;
  end
  if (first) abort_fail($sformatf("no STATUS read after cycle %0d", from));
  if (cleared != 0) abort_fail($sformatf("%s (%0d reads)", cleared_message, cleared));
  if (numbered != 0) abort_fail($sformatf("%s (%0d reads)", numbered_message, numbered));
  if (risen != 0) abort_fail($sformatf("%s (%0d reads)", risen_message, risen));
endfunction

// ROW_PROGRESS shows A, or B with 0 rows once the back end may have taken it (A ended before
// the ABORT), and never goes back from B to A. It shows no more rows of A than have their write
// response accepted before the read.
function automatic void abort_check_progress(bit a_ended);
  logic [31:0] data;
  longint unsigned read_cycle;
  bit shown;
  int done;
  int broken;
  string message;
  shown  = 1'b0;
  broken = 0;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
    data = events_reads[index].data;
    read_cycle = events_reads[index].cycle;
    done = 0;
    foreach (abort_flow_cycles[row]) begin
      if (row < test_case.height && abort_flow_cycles[row] < read_cycle) done++;
    end
    if (data[31:16] == 16'(ABORT_FRAME_B) && (!a_ended || data[11:0] != 0)) begin
      if (broken++ == 0) begin
        message = $sformatf(
            "ROW_PROGRESS 0x%08h at cycle %0d shows B, which %s",
            data,
            read_cycle,
            a_ended ? "wrote no row" : "the ABORT ended while pending, before A ended"
        );
      end
    end else if (data[31:16] == 16'(ABORT_FRAME_A) && (shown || int'(data[11:0]) > done)) begin
      if (broken++ == 0) begin
        message = $sformatf(
            "ROW_PROGRESS 0x%08h at cycle %0d shows A %s",
            data,
            read_cycle,
            shown ? "after a read showed B" : $sformatf(
                "with %0d rows acknowledged before it", done)
        );
      end
    end else if (data[31:16] != 16'(ABORT_FRAME_A) && data[31:16] != 16'(ABORT_FRAME_B)) begin
      if (broken++ == 0) begin
        message = $sformatf("ROW_PROGRESS 0x%08h at cycle %0d shows neither A nor B", data,
                            read_cycle);
      end
    end
    if (data[31:16] == 16'(ABORT_FRAME_B)) shown = 1'b1;
  end
  if (broken != 0) abort_fail($sformatf("%s (%0d reads)", message, broken));
endfunction

task automatic abort_expect(logic [31:0] offset, logic [31:0] expected, string what,
                            logic [31:0] mask = 32'hffff_ffff);
  logic [31:0] data;
  reg_read(offset, data);
  if ((data & mask) !== (expected & mask)) begin
    abort_fail(
        $sformatf(
        "%s reads 0x%08h, expected 0x%08h under mask 0x%08h", what, data, expected & mask, mask));
  end
endtask

// records once the engine is idle: A ends with its outcome (no reference) if its last flow
// response was accepted at or before the ABORT, and the other frames end aborted
task automatic abort_expect_records(int started, bit a_ended, int dropped, int last);
  abort_expect(DOF_FRAMES_STARTED_OFFSET, started, "FRAMES_STARTED");
  abort_expect(DOF_FRAMES_COMPLETE_OFFSET, 0, "FRAMES_COMPLETE");
  abort_expect(DOF_FRAMES_NO_REF_OFFSET, a_ended, "FRAMES_NO_REF");
  abort_expect(DOF_FRAMES_ABORTED_OFFSET, started - dropped - int'(a_ended), "FRAMES_ABORTED");
  abort_expect(DOF_FRAMES_DROPPED_OFFSET, dropped, "FRAMES_DROPPED");
  abort_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED");
  abort_expect(DOF_LAST_FRAME_OFFSET, record(last, DOF_OUTCOME_ABORTED), "LAST_FRAME");
  abort_expect(DOF_STATUS_OFFSET, field(started, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS when idle");
endtask

// The ABORT write completes at once after a STATUS read that shows B pending behind A's
// outstanding writes (the read at N-2, the write at N). After phase idle cycles STATUS is read
// back to back, the first read completing at N+2+phase.
task automatic abort_drain_pass(int pass, int phase);
  int a_stream;
  int b_stream;
  longint unsigned first_read;
  abort_where = $sformatf("pass %0d, ABORT after a read of 0x%08h, first read at N+%0d", pass,
                          ABORT_BEFORE, 2 + phase);
  abort_begin_pass(pass, ABORT_LATENCY, '{DOF_STATUS_OFFSET[11:0]}, a_stream, b_stream);
  abort_phase = phase;
  abort_value = ABORT_BEFORE;
  abort_on_value = 1'b1;
  abort_armed = 1'b1;
  abort_wait_status('1, ABORT_BEFORE, "B pending behind A");
  while (abort_armed) @(posedge clk);
  abort_wait_idle();

  if (abort_done != abort_trigger_done + 2) begin
    abort_fail($sformatf("the ABORT completed at cycle %0d, not 2 cycles after the read at %0d",
                         abort_done, abort_trigger_done));
  end
  first_read = 0;
  foreach (events_reads[index]) begin
    if (events_reads[index].cycle <= abort_done) continue;
    first_read = events_reads[index].cycle;
    $display("%s: ABORT at cycle N = %0d with %0d outstanding, first read at N+%0d: %s",
             abort_where, abort_done, abort_outstanding, first_read - abort_done, abort_status_name(
             events_reads[index].data));
    if (first_read != abort_done + 2 + 64'(phase)) begin
      abort_fail($sformatf("the first read after the ABORT completed at N+%0d",
                           first_read - abort_done));
    end
    if (events_reads[index].data !== ABORT_AFTER) begin
      abort_fail($sformatf(
                 "STATUS read at N+%0d returned %s, expected 0x%08h",
                 first_read - abort_done,
                 abort_status_name(events_reads[index].data),
                 ABORT_AFTER
                 ));
    end
    break;
  end
  abort_check_status(abort_done, 16'(ABORT_FRAME_B + 1), 1'b1);
  abort_expect_records(2, abort_a_ended(abort_done), 0, ABORT_FRAME_B);
endtask

// A's last flow response is held, with B pending behind it, and goes so that the master accepts
// it at edge R. The ABORT write completes at R+offset. From R on nothing is outstanding, so an
// ABORT after R ends its drain at once, around the back end ending A and taking B. The reads
// alternate ROW_PROGRESS and STATUS and restart phase cycles after the write.
task automatic abort_take_pass(int pass, int offset, int phase, bit reference);
  int a_stream;
  int b_stream;
  longint unsigned release_at;
  longint unsigned response;
  bit a_ended;
  abort_where = $sformatf("pass %0d, ABORT at R%s, reads phase %0d", pass, abort_signed(offset),
                          phase);
  abort_begin_pass(pass, 40, '{DOF_STATUS_OFFSET[11:0], DOF_ROW_PROGRESS_OFFSET[11:0]}, a_stream,
                   b_stream, reference);
  abort_hold(a_stream, 1'b0, 1'b0);

  @(negedge clk);
  release_at = cycle + 16;
  abort_phase = phase;
  abort_setup = release_at + 64'(offset);
  abort_armed = 1'b1;
  fork
    abort_release(int'(DOF_AXI_ID_FLOW), release_at);
  join_none
  while (abort_armed) @(negedge clk);
  while (abort_flow_cycles.size() < test_case.height && cycle < abort_done + ABORT_LIMIT) begin
    @(posedge clk);
  end
  abort_wait_idle();

  response = (abort_flow_cycles.size() >= test_case.height) ?
      abort_flow_cycles[test_case.height-1] : 0;
  if (longint'(abort_done) - longint'(response) != longint'(offset)) begin
    abort_fail($sformatf("ABORT at cycle %0d and A's last flow response at cycle %0d, not %0d apart",
                         abort_done, response, offset));
  end
  a_ended = abort_a_ended(abort_done);
  if (!reference && a_ended && abort_outstanding != 0) begin
    abort_fail($sformatf("%0d transactions outstanding at the ABORT, where none should be",
                         abort_outstanding));
  end
  $display("%s: last flow response R = %0d, ABORT at %0d with %0d outstanding, A %s", abort_where,
           response, abort_done, abort_outstanding, a_ended ? "ended" : "aborted");
  abort_check_status(abort_done, 16'(ABORT_FRAME_B + 1), 1'b1);
  abort_check_progress(a_ended);
  abort_expect_records(2, a_ended, 0, ABORT_FRAME_B);
endtask

// The ABORT write completes at E+offset, where E is the cycle at which B's last pixel was
// accepted in the first pass, which runs without an ABORT. A's writes are outstanding throughout.
task automatic abort_front_pass(int pass, int offset, int phase, inout longint unsigned anchor);
  int a_stream;
  int b_stream;
  longint unsigned start;
  longint unsigned ended;
  abort_where = (anchor == 0) ? $sformatf("pass %0d, no ABORT", pass) : $sformatf(
      "pass %0d, ABORT at E%s, reads phase %0d", pass, abort_signed(offset), phase);
  abort_begin_pass(pass, ABORT_LATENCY, '{DOF_STATUS_OFFSET[11:0], DOF_ROW_PROGRESS_OFFSET[11:0]},
                   a_stream, b_stream);
  start = cycle;
  abort_phase = phase;
  if (anchor != 0) begin
    abort_setup = start + anchor + 64'(offset) - 1;
    abort_armed = 1'b1;
  end
  wait_row_accepted(b_stream, test_case.height - 1);
  ended = u_stream.row_end[b_stream][test_case.height-1];
  if (anchor == 0) begin
    anchor = ended - start;
    abort_wait_status(DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_BUSY_MASK, field(
                      ABORT_FRAME_B + 1, DOF_STATUS_NEXT_FRAME_SHIFT), "both frames ended");
    repeat (24) @(posedge clk);
    abort_stop_poll();
    $display("%s: B's last pixel at E = start+%0d", abort_where, anchor);
    foreach (events_reads[index]) begin
      if (events_reads[index].offset == DOF_STATUS_OFFSET[11:0]) begin
        events_check_status(events_reads[index]);
      end
    end
    abort_expect(DOF_FRAMES_NO_REF_OFFSET, 1, "FRAMES_NO_REF");
    abort_expect(DOF_FRAMES_COMPLETE_OFFSET, 1, "FRAMES_COMPLETE");
    return;
  end
  if (ended - start != anchor) begin
    abort_fail($sformatf("B's last pixel at start+%0d, not at start+%0d as in the first pass",
                         ended - start, anchor));
  end
  while (abort_armed) @(negedge clk);
  abort_wait_idle();
  if (abort_done != ended + 64'(offset)) begin
    abort_fail($sformatf("ABORT at cycle %0d, not E%s (E = %0d)", abort_done, abort_signed(offset),
                         ended));
  end
  $display("%s: E = %0d, ABORT at %0d, A %s", abort_where, ended, abort_done, abort_a_ended(
           abort_done) ? "ended" : "aborted");
  abort_check_status(abort_done, 16'(ABORT_FRAME_B + 1), 1'b1);
  abort_check_progress(abort_a_ended(abort_done));
  abort_expect_records(2, abort_a_ended(abort_done), 0, ABORT_FRAME_B);
endtask

// A's last flow response is held as an SLVERR with B pending behind it, and B's last pyramid
// response is held so that the drain lasts. The SLVERR goes so that the master accepts it at
// edge N, and a lone start beat is accepted at N+offset. A beat before N starts frame C, which
// drops B. A beat after N meets the drain and starts nothing. From the first read that shows
// the error (INT_STATUS.AXI_ERROR or STATUS.DRAINING) no STATUS read shows PENDING, REF_VALID or
// PRIOR_VALID.
task automatic abort_error_pass(int pass, int offset, int phase);
  int a_stream;
  int b_stream;
  int c_stream;
  longint unsigned release_at;
  longint unsigned accepted;
  longint unsigned shown;
  logic [31:0] started;
  logic [31:0] dropped;
  logic [31:0] data;
  abort_where = $sformatf("pass %0d, SLVERR at N, start beat at N%s, reads phase %0d", pass,
                          abort_signed(offset), phase);
  abort_begin_pass(pass, 40, '{DOF_STATUS_OFFSET[11:0], DOF_INT_STATUS_OFFSET[11:0]}, a_stream,
                   b_stream);
  abort_hold(a_stream, 1'b1, 1'b1);

  // reads restart at STATUS phase cycles after the error's release, one cycle before N
  @(negedge clk);
  release_at = cycle + 16;
  abort_phase = phase;
  abort_sync = release_at - 4 + 64'(phase);
  abort_sync_armed = 1'b1;
  c_stream = -1;
  fork
    abort_release(int'(DOF_AXI_ID_FLOW), release_at);
    begin
      while (cycle < release_at + 64'(offset)) @(negedge clk);
      c_stream = drop_queue(test_case, ABORT_FRAME_A, 0, line_period - test_case.width, 0, 1);
    end
  join
  while (abort_error_cycle == 0 || !u_stream.first_accept.exists(c_stream)) @(posedge clk);
  accepted = u_stream.first_accept[c_stream];
  fork
    abort_release(int'(DOF_AXI_ID_PYRAMID), abort_error_cycle + 64);
  join_none
  abort_wait_idle();

  if (longint'(accepted) - longint'(abort_error_cycle) != longint'(offset)) begin
    abort_fail($sformatf("start beat at cycle %0d and SLVERR at cycle %0d, not %0d apart",
                         accepted, abort_error_cycle, offset));
  end
  shown = 0;
  foreach (events_reads[index]) begin
    data = events_reads[index].data;
    if (events_reads[index].cycle <= abort_error_cycle) continue;
    if ((events_reads[index].offset == DOF_INT_STATUS_OFFSET[11:0] &&
         data[DOF_INT_AXI_ERROR_SHIFT]) || (events_reads[index].offset == DOF_STATUS_OFFSET[11:0] &&
                                            data[DOF_STATUS_DRAINING_SHIFT])) begin
      shown = events_reads[index].cycle;
      break;
    end
  end
  $display("%s: SLVERR at N = %0d, start beat at %0d, error first shown at N%s", abort_where,
           abort_error_cycle, accepted, abort_signed(int'(longint'(shown) - longint'(abort_error_cycle))));
  if (shown == 0) abort_fail("no read shows the error");
  else abort_check_status(shown - 1, '0, 1'b0, 1'b0);
  if (offset <= -2) begin
    abort_expect_records(3, 1'b0, 1, ABORT_FRAME_C);
  end else if (offset >= 1) begin
    abort_expect_records(2, 1'b0, 0, ABORT_FRAME_B);
  end else begin
    reg_read(DOF_FRAMES_STARTED_OFFSET, started);
    reg_read(DOF_FRAMES_DROPPED_OFFSET, dropped);
    $display("%s: FRAMES_STARTED %0d, FRAMES_DROPPED %0d", abort_where, started, dropped);
    abort_expect_records(int'(started), 1'b0, int'(dropped), int'(started) - 1);
  end
  abort_expect(DOF_INT_STATUS_OFFSET, DOF_INT_AXI_ERROR_MASK, "INT_STATUS", DOF_INT_AXI_ERROR_MASK);
endtask

task automatic test_status_abort();
  int phases;
  int first_offset;
  int last_offset;
  int pass;
  longint unsigned anchor;
  void'($value$plusargs("part=%s", abort_part));
  events_trace = $test$plusargs("events_trace");
  phases = (abort_part == "drain") ? 4 : 2;
  void'($value$plusargs("phases=%d", phases));
  case (abort_part)
    "take": begin
      first_offset = -3;
      last_offset  = 6;
    end
    "at_once": begin
      first_offset = 0;
      last_offset  = 3;
    end
    "front": begin
      first_offset = -3;
      last_offset  = 5;
    end
    default: begin
      first_offset = -2;
      last_offset  = 3;
    end
  endcase
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  row_irq = 4;
  setup_case();
  line_period = test_case.width + 32;
  pass = 0;
  anchor = 0;
  case (abort_part)
    "drain": for (int phase = 0; phase < phases; phase++) abort_drain_pass(pass++, phase);
    "front": begin
      abort_front_pass(pass++, 0, 0, anchor);
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        for (int phase = 0; phase < phases; phase++) abort_front_pass(pass++, offset, phase, anchor);
      end
    end
    "take", "at_once", "error": begin
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        for (int phase = 0; phase < phases; phase++) begin
          if (abort_part == "error") abort_error_pass(pass++, offset, phase);
          else abort_take_pass(pass++, offset, phase, abort_part == "take");
        end
      end
    end
    default: fail($sformatf("status_abort has no part %s", abort_part));
  endcase
endtask
