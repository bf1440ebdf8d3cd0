// ABORT at each cycle of a frame start

typedef struct {
  longint unsigned cycle;
  bit quiet;
} axi_edge_t;

// the AXI port is quiet while no burst is outstanding and no request or write beat is presented
int unsigned sweep_outstanding = 0;
bit sweep_quiet = 1'b1;
axi_edge_t sweep_edges[$];

always @(posedge clk) begin
  int unsigned outstanding;
  bit quiet;
  outstanding = sweep_outstanding;
  if (!rst_n) begin
    outstanding = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) outstanding++;
    if (m_axi_arvalid && m_axi_arready) outstanding++;
    if (m_axi_bvalid && m_axi_bready && outstanding != 0) outstanding--;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && outstanding != 0) outstanding--;
  end
  quiet = outstanding == 0 && !m_axi_awvalid && !m_axi_arvalid && !m_axi_wvalid;
  if (quiet != sweep_quiet) sweep_edges.push_back('{cycle: cycle, quiet: quiet});
  sweep_outstanding = outstanding;
  sweep_quiet = quiet;
end

// first cycle at or after the given one in which the AXI port was quiet
function automatic longint unsigned first_quiet(longint unsigned from);
  bit quiet;
  quiet = 1'b1;
  foreach (sweep_edges[index]) begin
    if (sweep_edges[index].cycle <= from) quiet = sweep_edges[index].quiet;
    else if (quiet) return from;
    else if (sweep_edges[index].quiet) return sweep_edges[index].cycle;
  end
  return quiet ? from : 64'hffff_ffff_ffff_ffff;
endfunction

// AXI requests first presented in a window of cycles, reported with the first of them
function automatic void check_no_requests(longint unsigned abort_cycle, longint unsigned last,
                                          string when);
  int unsigned count;
  longint unsigned first;
  count = 0;
  foreach (request_cycles[index]) begin
    if (request_cycles[index] >= abort_cycle + 2 && request_cycles[index] <= last) begin
      if (count == 0) first = request_cycles[index];
      count++;
    end
  end
  if (count != 0) begin
    fail($sformatf("%0d AXI requests after the abort %s, the first %0d cycles after it", count,
                   when, first - abort_cycle));
  end
endfunction

// expected register file, kept from the specification as the sweep goes
typedef struct {
  int started;
  int complete;
  int truncated;
  int aborted;
  int dropped;
  int no_reference;
  int rejected;
  int unsigned stray;
  logic [31:0] last_frame;
} sweep_counts_t;

sweep_counts_t sweep;

// Beats accepted from the abort on are stray. Beats of the aborted frame that were accepted
// before it may be counted too, because the front end can still hold them.
task automatic sweep_stray(int unsigned least, int unsigned most, string when,
                           output int unsigned stray);
  logic [31:0] value;
  reg_read(DOF_STRAY_PIXELS_OFFSET, value);
  stray = value - sweep.stray;
  if (stray < least || stray > most) begin
    fail($sformatf("STRAY_PIXELS grew by %0d %s, expected %0d to %0d", stray, when, least, most));
  end
  sweep.stray = value;
endtask

// A register that differs is reported and then taken as read, so that every later abort is
// checked on its own.
task automatic sweep_expect(logic [31:0] offset, string name, string when,
                            inout logic [31:0] expected);
  logic [31:0] value;
  reg_read(offset, value);
  if (value !== expected) begin
    fail($sformatf("%s %s: register 0x%03h reads 0x%08h, expected 0x%08h", name, when, offset,
                   value, expected));
    expected = value;
  end
endtask

task automatic sweep_count(logic [31:0] offset, string name, string when, inout int count);
  logic [31:0] value;
  value = 32'(count);
  sweep_expect(offset, name, when, value);
  count = int'(value);
endtask

task automatic sweep_check(string when);
  logic [31:0] stray;
  sweep_count(DOF_FRAMES_STARTED_OFFSET, "FRAMES_STARTED", when, sweep.started);
  sweep_count(DOF_FRAMES_COMPLETE_OFFSET, "FRAMES_COMPLETE", when, sweep.complete);
  sweep_count(DOF_FRAMES_TRUNCATED_OFFSET, "FRAMES_TRUNCATED", when, sweep.truncated);
  sweep_count(DOF_FRAMES_ABORTED_OFFSET, "FRAMES_ABORTED", when, sweep.aborted);
  sweep_count(DOF_FRAMES_DROPPED_OFFSET, "FRAMES_DROPPED", when, sweep.dropped);
  sweep_count(DOF_FRAMES_NO_REF_OFFSET, "FRAMES_NO_REF", when, sweep.no_reference);
  sweep_count(DOF_FRAMES_REJECTED_OFFSET, "FRAMES_REJECTED", when, sweep.rejected);
  stray = sweep.stray;
  sweep_expect(DOF_STRAY_PIXELS_OFFSET, "STRAY_PIXELS", when, stray);
  sweep.stray = stray;
  sweep_expect(DOF_LAST_FRAME_OFFSET, "LAST_FRAME", when, sweep.last_frame);
endtask

// The front end may hold the beats of an aborted frame for a while before it drops and counts
// them, so the counters are read once STATUS shows every bit of the mask clear.
task automatic wait_drain_end(logic [31:0] mask, string when);
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & mask) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the abort %s", status, when));
      finish_test();
    end
    repeat (8) @(posedge clk);
  end
endtask

// INT_STATUS and the three lines after an abort, then every bit cleared
task automatic sweep_interrupts(logic [31:0] expected, string when);
  logic [31:0] status;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if (status !== expected) begin
    fail($sformatf("INT_STATUS 0x%08h %s, expected 0x%08h", status, when, expected));
  end
  repeat (2) @(posedge clk);
  if (irq_frame !== ((expected & DOF_INT_FRAME_MASK) != 0) ||
      irq_error !== ((expected & DOF_INT_ERROR_MASK) != 0) || irq_row !== 1'b0) begin
    fail($sformatf("irq_frame %b irq_row %b irq_error %b %s with INT_STATUS 0x%08h", irq_frame,
                   irq_row, irq_error, when, expected));
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);
endtask

// a frame without a reference after the abort and, when asked, one against it; a fresh frame
// that has already started is counted by the caller
task automatic sweep_recover(int fresh_stream, bit with_reference, string when);
  dof_tb_expect fresh;
  dof_tb_expect next;
  int stream;
  if (fresh_stream < 0) begin
    fresh_stream = queue_stream(test_case, 1, 1, clean());
    sweep.started++;
  end
  fresh = expect_end(test_case, layout, fresh_stream, 1, sweep.started - 1,
                     DOF_OUTCOME_NO_REFERENCE);
  if (with_reference) begin
    stream = queue_stream(test_case, 2, 1, clean());
    next = expect_end(test_case, layout, stream, 2, sweep.started, DOF_OUTCOME_COMPLETE);
    sweep.started++;
  end
  check_end(fresh);
  sweep.no_reference++;
  sweep.last_frame = record(fresh.number, DOF_OUTCOME_NO_REFERENCE);
  if (with_reference) begin
    check_end(next);
    sweep.complete++;
    sweep.last_frame = record(next.number, DOF_OUTCOME_COMPLETE);
  end
  sweep_check({"after the frames that follow the abort ", when});
  check_error_bits(32'h0, {"after the frames that follow the abort ", when});
endtask

// ABORT offset cycles after the frame's first beat is accepted. At offset 0 the start beat is
// dropped as stray input and no frame starts. The rest of the frame is cut from the stream
// once the abort has landed.
task automatic sweep_after_start(int offset, bit with_reference);
  logic [31:0] expected;
  longint unsigned abort_cycle;
  int unsigned stray;
  string when;
  int stream;
  when = $sformatf("%0d cycles after the first beat", offset);

  // ENABLE low for a moment clears the reference flag, because an abort with nothing in flight
  // may leave it set
  if (offset == 0) begin
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  end

  rows_paused = 1'b1;
  stream = queue_stream(test_case, 0, 1, clean());
  write_near_frame_start(DOF_CMD_OFFSET[11:0], DOF_CMD_ABORT_MASK, offset);
  abort_cycle = u_apb.done_cycle;
  repeat (16) @(posedge clk);
  u_stream.flush();
  repeat (4) @(posedge clk);
  if (offset > 0) wait_abort_interrupt(when);
  wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK, when);
  repeat (8) @(posedge clk);

  sweep_stray(beats_since(abort_cycle), beats_since(u_stream.first_accept[stream]), {
              "after the abort ", when}, stray);
  if (offset > 0) begin
    sweep.last_frame = record(sweep.started, DOF_OUTCOME_ABORTED);
    sweep.started++;
    sweep.aborted++;
  end
  $display("ABORT %s at cycle %0d: %0d beats from it on, %0d stray, AXI quiet from cycle %0d",
           when, abort_cycle, beats_since(abort_cycle), stray, first_quiet(abort_cycle));
  sweep_check({"after the abort ", when});
  reg_expect(DOF_STATUS_OFFSET, field(sweep.started, DOF_STATUS_NEXT_FRAME_SHIFT), {
             "STATUS after the abort ", when});
  check_no_requests(abort_cycle, cycle, when);
  expected = (offset > 0 ? DOF_INT_FRAME_MASK : 32'h0) | (stray != 0 ? DOF_INT_STRAY_MASK : 32'h0);
  sweep_interrupts(expected, {"after the abort ", when});

  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  sweep_recover(-1, with_reference, when);
endtask

// ABORT offset cycles before the first beat of a frame that follows one still in the back end.
// The new frame starts only if its first beat is accepted after the drain has ended, which
// STATUS.DRAINING shows. STATUS is read back to back from the abort until DRAINING reads 0:
// the drain was still running at the setup cycle of the last read that showed it, and had
// ended by the completion of the first read that did not. A first beat between the two may
// go either way and is judged by FRAMES_STARTED.

// the timed write of write_near_frame_start, without waiting for the frame start
task automatic sweep_timed_abort(int offset, output longint unsigned abort_cycle);
  logic [31:0] unused;
  logic error;
  longint unsigned target;
  longint unsigned wait_states;
  @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;
  forever begin
    @(negedge clk);
    if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
        64'(u_stream.gap_left) > wait_states + 6) begin
      break;
    end
  end
  target = longint'(cycle) + longint'(u_stream.gap_left) + 1 - longint'(offset);
  while (cycle + 1 + wait_states < target) @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  if (error) fail("ABORT write returned pslverr");
  abort_cycle = u_apb.done_cycle;
endtask

task automatic sweep_poll_drain(longint unsigned abort_cycle, string when,
                                output longint unsigned draining_at,
                                output longint unsigned ended_by);
  logic [31:0] status;
  longint unsigned limit;
  int unsigned reads;
  draining_at = abort_cycle;
  reads = 0;
  limit = cycle + frame_limit(test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    reads++;
    if ((status & DOF_STATUS_DRAINING_MASK) == 0) break;
    draining_at = u_apb.setup_cycle;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h still shows DRAINING long after the abort %s", status, when));
      finish_test();
    end
  end
  ended_by = u_apb.done_cycle;
  $display("DRAINING after the abort %s: running at cycle %0d, ended by cycle %0d (%0d reads)",
           when, draining_at, ended_by, reads);
endtask

task automatic sweep_before_start(int offset, bit with_reference);
  logic [31:0] status;
  logic [31:0] expected;
  logic [31:0] started;
  longint unsigned abort_cycle;
  longint unsigned quiet;
  longint unsigned beat;
  longint unsigned draining_at;
  longint unsigned ended_by;
  longint unsigned limit;
  int unsigned stray;
  int unsigned starts_before;
  string when;
  string judged;
  int before_stream;
  int after_stream;
  bit after_started;
  when = $sformatf("%0d cycles before the next frame's first beat", offset);

  rows_paused = 1'b1;
  before_stream = queue_stream(test_case, 0, 1, clean());
  after_stream = queue_stream(test_case, 1, 4, clean());
  wait_row_accepted(before_stream, test_case.height - 1);
  limit = cycle + 2 * line_period;
  do begin
    reg_read(DOF_STATUS_OFFSET, status);
  end while ((status & DOF_STATUS_FRONT_BUSY_MASK) != 0 && cycle < limit);
  if ((status & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
    fail($sformatf("STATUS 0x%08h shows no frame in the back end before the abort %s", status,
                   when));
  end
  starts_before = tuser_cycles.size();
  sweep_timed_abort(offset, abort_cycle);
  sweep_poll_drain(abort_cycle, when, draining_at, ended_by);

  // the first beat of the next frame
  limit = cycle + 4 * line_period;
  while (tuser_cycles.size() == starts_before && cycle < limit) @(posedge clk);
  if (tuser_cycles.size() == starts_before) begin
    fail($sformatf("the next frame's first beat was never accepted after the abort %s", when));
    finish_test();
  end
  beat = tuser_cycles[starts_before];
  if (longint'(beat) - longint'(abort_cycle) != longint'(offset)) begin
    fail($sformatf("the first beat came %0d cycles after the ABORT, wanted %0d",
                   longint'(beat) - longint'(abort_cycle), offset));
  end
  wait_abort_interrupt(when);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  sweep.last_frame = record(sweep.started, DOF_OUTCOME_ABORTED);
  sweep.started++;
  sweep.aborted++;

  // the drain cannot end while a burst is outstanding or a request or write beat is offered
  quiet = first_quiet(abort_cycle);
  if (quiet > ended_by) begin
    fail($sformatf("STATUS read 0 for DRAINING by cycle %0d, but the AXI port was quiet only from cycle %0d",
                   ended_by, quiet));
  end
  if (beat <= draining_at) begin
    after_started = 1'b0;
    judged = "during the drain";
  end else if (beat > ended_by) begin
    after_started = 1'b1;
    judged = "after the drain";
  end else begin
    repeat (4) @(posedge clk);
    reg_read(DOF_FRAMES_STARTED_OFFSET, started);
    after_started = started == 32'(sweep.started + 1);
    judged = "near the end of the drain, judged by FRAMES_STARTED";
  end
  $display("first beat at cycle %0d %s, frame %sexpected to start", beat, judged,
           after_started ? "" : "not ");
  if (after_started) begin
    sweep.started++;
  end else begin
    repeat (16) @(posedge clk);
    u_stream.flush();
    repeat (4) @(posedge clk);
  end
  wait_drain_end(after_started ? DOF_STATUS_DRAINING_MASK :
                     DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK,
                 when);
  repeat (8) @(posedge clk);

  if (after_started) begin
    sweep_stray(0, test_case.width * test_case.height, {"after the abort ", when}, stray);
  end else begin
    sweep_stray(beats_since(abort_cycle), beats_since(u_stream.first_accept[before_stream]), {
                "after the abort ", when}, stray);
  end
  $display("ABORT %s at cycle %0d after STATUS 0x%08h: AXI quiet from cycle %0d, next frame %s",
           when, abort_cycle, status, quiet, after_started ? "started" : "dropped");
  sweep_check({"after the abort ", when});
  check_no_requests(abort_cycle, after_started ? beat : cycle, when);
  expected = DOF_INT_FRAME_MASK | (stray != 0 ? DOF_INT_STRAY_MASK : 32'h0);
  sweep_interrupts(expected, {"after the abort ", when});
  sweep_recover(after_started ? after_stream : -1, with_reference, when);
endtask

// +first_offset to +last_offset after the first beat, then +before_first to +before_last in
// steps of +before_step before the next frame, with a frame against the model every
// +reference_every offsets
task automatic test_abort_sweep();
  int first_offset;
  int last_offset;
  int reference_every;
  int before_first;
  int before_last;
  int before_step;
  int stream;
  first_offset = 0;
  last_offset = 40;
  reference_every = 10;
  before_first = 1;
  before_last = 40;
  before_step = 1;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  void'($value$plusargs("reference_every=%d", reference_every));
  void'($value$plusargs("before_first=%d", before_first));
  void'($value$plusargs("before_last=%d", before_last));
  void'($value$plusargs("before_step=%d", before_step));
  row_irq = 0;
  setup_recovery(1'b0);
  sweep = '{default: 0};

  // frames 0 and 1 leave a reference for the first aborted frame
  stream = queue_stream(test_case, 1, first_vblank_lines, clean());
  sweep.started++;
  sweep_recover(stream, 1'b1, "before the sweep");

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    sweep_after_start(offset, offset % reference_every == 0 || offset == last_offset);
  end
  // A short memory latency lets the drain end before some of the first beats, so that both
  // outcomes of the next frame are seen.
  u_dram.latency_min = 20;
  u_dram.latency_max = 60;
  for (int offset = before_first; offset <= before_last; offset += before_step) begin
    sweep_before_start(offset, offset % reference_every == 0 || offset == before_last);
  end
  wait_idle();
  check_log_empty();
endtask
