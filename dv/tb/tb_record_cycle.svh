// records of frame starts and frame ends against the cycle of their event

typedef struct {
  longint unsigned cycle;
  logic [11:0] offset;
  logic [31:0] data;
} record_read_t;

// offsets from the event of the reads that showed the old and the new value
typedef struct {
  bit old_seen;
  bit new_seen;
  longint old_last;
  longint new_first;
} record_window_t;

localparam int RECORD_LIMIT = 20000;

record_read_t record_reads[$];
bit record_logging = 1'b0;
bit record_irq_before = 1'b0;
longint unsigned record_start_beat = 0;
longint unsigned record_frame_rise = 0;
string record_what = "";
bit record_trace = 1'b0;

always @(posedge clk) begin
  if (record_logging && rst_n && presetn) begin
    if (psel && penable && pready === 1'b1 && !pwrite) begin
      record_reads.push_back('{cycle: cycle, offset: paddr, data: prdata});
    end
    if (s_axis_tvalid && s_axis_tready && s_axis_tuser && record_start_beat == 0) begin
      record_start_beat = cycle;
    end
    if (irq_frame === 1'b1 && record_irq_before !== 1'b1 && record_frame_rise == 0) begin
      record_frame_rise = cycle;
    end
  end
  record_irq_before = irq_frame;
end

function automatic void record_fail(string message);
  fail($sformatf("%s, MAX_WIDTH %0d build, seed %0d: %s", record_what, dof_pkg::MAX_WIDTH, seed,
                 message));
endfunction

function automatic string record_register(logic [11:0] offset);
  case (32'(offset))
    DOF_FRAMES_STARTED_OFFSET: return "FRAMES_STARTED";
    DOF_FRAMES_REJECTED_OFFSET: return "FRAMES_REJECTED";
    DOF_FRAMES_ABORTED_OFFSET: return "FRAMES_ABORTED";
    DOF_LAST_FRAME_OFFSET: return "LAST_FRAME";
    default: return $sformatf("register 0x%03h", offset);
  endcase
endfunction

task automatic record_read_now(logic [31:0] offset, output logic [31:0] data);
  logic error;
  u_apb.access(offset[11:0], 1'b0, '0, 4'h0, 1'b1, data, error);
  if (error) record_fail($sformatf("read of %s returned pslverr", record_register(offset[11:0])));
endtask

task automatic record_write_now(logic [31:0] offset, logic [31:0] value);
  logic [31:0] unused;
  logic error;
  u_apb.access(offset[11:0], 1'b1, value, 4'hf, 1'b1, unused, error);
  if (error) record_fail($sformatf("write of 0x%03h returned pslverr", offset));
endtask

task automatic record_fixed_memory();
  u_dram.latency_min = 20;
  u_dram.latency_max = 20;
  u_dram.ready_percent = 100;
  u_dram.gap_percent = 0;
  u_dram.reorder = 1'b0;
  foreach (u_dram.hold[index]) u_dram.hold[index] = 1'b0;
endtask

// Frame start. A stream start is taken in the cycle in which its beat is accepted, and a
// memory-source START at the earliest in the cycle after its CMD write, and both are recorded
// through the same path. The first read that shows a START counted therefore lies one cycle
// further from the write's completing edge than the first read that shows a stream start
// counted lies from the edge that accepts its beat.

// one start from a fresh reset, with the count read back to back around it
task automatic record_start_round(bit memory, bit accept, int unsigned phase,
                                  inout record_window_t window);
  logic [31:0] offset;
  logic [31:0] data;
  longint unsigned event_cycle;
  longint unsigned deadline;
  longint relative;
  int reads_new;
  bit new_seen;
  string mode;
  mode = memory ? "memory START" : "stream start";
  offset = accept ? DOF_FRAMES_STARTED_OFFSET : DOF_FRAMES_REJECTED_OFFSET;

  reset_all();
  record_fixed_memory();
  if (accept) program_registers(memory);
  else reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, memory));
  repeat (8) @(posedge clk);
  record_reads.delete();
  record_start_beat = 0;
  record_logging = 1'b1;

  @(negedge clk);
  if (memory) begin
    record_write_now(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
    event_cycle = u_apb.done_cycle;
    record_reads.delete();
    repeat (phase) @(negedge clk);
  end else begin
    fork
      begin
        repeat (phase) @(negedge clk);
        u_stream.push(16'h0, 1'b1, 1'b1, 0, -1, 0);
      end
    join_none
  end

  deadline = cycle + RECORD_LIMIT;
  reads_new = 0;
  while (reads_new < 3) begin
    record_read_now(offset, data);
    if (data != 0) reads_new++;
    if (cycle > deadline) begin
      record_fail($sformatf("%s, phase %0d: %s still reads 0 after %0d cycles", mode, phase,
                            record_register(offset[11:0]), RECORD_LIMIT));
      record_logging = 1'b0;
      return;
    end
  end
  record_logging = 1'b0;
  if (!memory) begin
    if (record_start_beat == 0) begin
      record_fail($sformatf("stream start, phase %0d: no start beat accepted", phase));
      return;
    end
    event_cycle = record_start_beat;
  end

  new_seen = 1'b0;
  foreach (record_reads[index]) begin
    if (record_reads[index].offset != offset[11:0]) continue;
    relative = longint'(record_reads[index].cycle) - longint'(event_cycle);
    data = record_reads[index].data;
    if (data == 0 && new_seen) begin
      record_fail($sformatf(
                  "%s, phase %0d: %s reads 0 at cycle %0d, %0d from the event at cycle %0d, after a read that showed the start",
                  mode,
                  phase,
                  record_register(
                      offset[11:0]
                  ),
                  record_reads[index].cycle,
                  relative,
                  event_cycle
                  ));
    end else if (data == 0) begin
      if (!window.old_seen || relative > window.old_last) window.old_last = relative;
      window.old_seen = 1'b1;
    end else if (data == 1) begin
      if (!window.new_seen || relative < window.new_first) window.new_first = relative;
      window.new_seen = 1'b1;
      new_seen = 1'b1;
    end else begin
      record_fail($sformatf("%s, phase %0d: %s reads 0x%08h at cycle %0d, expected 0 or 1", mode,
                            phase, record_register(offset[11:0]), data, record_reads[index].cycle));
    end
  end
  $display("%s, phase %0d: event at cycle %0d, reads showing the start from offset %0d on", mode,
           phase, event_cycle, window.new_first);
endtask

function automatic bit record_window_exact(record_window_t window, output longint offset);
  offset = window.new_first;
  return window.old_seen && window.new_seen && window.old_last + 1 == window.new_first;
endfunction

task automatic test_start_cycle();
  record_window_t stream_window;
  record_window_t memory_window;
  longint stream_offset;
  longint memory_offset;
  bit accept;
  bit stream_exact;
  bit memory_exact;
  accept = $test$plusargs("start_accept");
  record_what = $sformatf("start_cycle %s", accept ? "accepted" : "rejected");
  if (accept) setup_case();
  scoreboard = null;
  stream_window = '{default: 0};
  memory_window = '{default: 0};
  for (int phase = 0; phase < 4; phase++) begin
    record_start_round(1'b0, accept, phase, stream_window);
    record_start_round(1'b1, accept, phase, memory_window);
  end

  stream_exact = record_window_exact(stream_window, stream_offset);
  memory_exact = record_window_exact(memory_window, memory_offset);
  if (!stream_exact) begin
    record_fail($sformatf(
                "the stream start was not resolved to one cycle: old up to offset %0d, new from %0d",
                stream_window.old_last,
                stream_window.new_first
                ));
  end else if (memory_window.new_first != stream_offset + 1) begin
    record_fail($sformatf(
                "a memory-source START is counted from the read %0d cycles after its CMD write, expected %0d, because a stream start is counted %0d cycles after the edge that accepts its beat and START is taken in the cycle after the write (reads up to offset %0d show it not counted)",
                memory_window.new_first,
                stream_offset + 1,
                stream_offset,
                memory_window.old_last
                ));
  end else if (!memory_exact) begin
    // no read can complete in the cycle after a write, so a take in the write cycle itself
    // would go unseen here
    record_fail($sformatf(
                "the memory-source START was not resolved to one cycle: counted from offset %0d, no earlier read",
                memory_window.new_first
                ));
  end
  $display("start_cycle: stream start counted from offset %0d, memory-source START from offset %0d",
           stream_window.new_first, memory_window.new_first);
endtask

// Frames aborted together. After the drain they are recorded one per cycle in the order of their
// numbers, and LAST_FRAME, FRAMES_ABORTED and INT_STATUS.FRAME change in the same cycle. With
// irq_frame first sampled high at edge J, a read that completes at edge J - 1 shows the first
// record alone, one at J or later shows both, and one at J - 2 or earlier neither.

task automatic record_abort_pass(string where, int unsigned pass, ref bit hit_between[logic [11:0]]);
  int unsigned phase;
  logic [31:0] data;
  logic [31:0] status;
  logic [11:0] offset;
  logic [31:0] expected;
  longint unsigned deadline;
  longint relative;
  int stream;
  int reads;
  string state;

  phase = (pass / 2) % 2;
  reset_all();
  record_fixed_memory();
  program_registers(1'b0);
  u_dram.hold[DOF_AXI_ID_FLOW] = 1'b1;
  stream = queue_case_frame(0, 2);
  stream = queue_case_frame(1, 2);

  // frame 0 waits in the back end on its flow responses, frame 1 pending or in the front end
  deadline = cycle + RECORD_LIMIT;
  forever begin
    if (where == "front" && u_stream.row_end.exists(stream) && u_stream.row_end[stream].exists(1)) begin
      break;
    end
    if (where == "pending") begin
      reg_read(DOF_STATUS_OFFSET, status);
      if ((status & DOF_STATUS_PENDING_MASK) != 0) break;
    end
    if (cycle > deadline) begin
      record_fail($sformatf("pass %0d: frame 1 not %s within %0d cycles", pass, where,
                            RECORD_LIMIT));
      return;
    end
    repeat (16) @(posedge clk);
  end
  reg_read(DOF_STATUS_OFFSET, status);
  state = where == "front" ? "FRONT_BUSY and BACK_BUSY" : "PENDING";
  if (where == "front" && (status & (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK |
                                     DOF_STATUS_PENDING_MASK)) !=
      (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK)) begin
    record_fail($sformatf("pass %0d: STATUS 0x%08h before the ABORT, expected %s", pass, status,
                          state));
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_expect(DOF_LAST_FRAME_OFFSET, 0, "LAST_FRAME before the ABORT");
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, 0, "FRAMES_ABORTED before the ABORT");
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  repeat (8) @(posedge clk);

  record_reads.delete();
  record_frame_rise = 0;
  record_logging = 1'b1;
  @(negedge clk);
  u_dram.hold[DOF_AXI_ID_FLOW] = 1'b0;
  repeat (phase) @(negedge clk);
  reads = 0;
  deadline = cycle + RECORD_LIMIT;
  while (record_frame_rise == 0 || cycle < record_frame_rise + 12) begin
    offset = (pass % 2 == 0) ? DOF_LAST_FRAME_OFFSET[11:0] : DOF_FRAMES_ABORTED_OFFSET[11:0];
    record_read_now(32'(offset), data);
    reads++;
    if (cycle > deadline) begin
      record_fail($sformatf("pass %0d: irq_frame did not rise within %0d cycles of the ABORT",
                            pass, RECORD_LIMIT));
      record_logging = 1'b0;
      u_stream.flush();
      return;
    end
  end
  record_logging = 1'b0;
  u_stream.flush();

  foreach (record_reads[index]) begin
    offset = record_reads[index].offset;
    if (offset != DOF_LAST_FRAME_OFFSET[11:0] && offset != DOF_FRAMES_ABORTED_OFFSET[11:0]) begin
      continue;
    end
    relative = longint'(record_reads[index].cycle) - longint'(record_frame_rise);
    if (record_trace) begin
      $display("pass %0d read %s 0x%08h at %0d", pass, record_register(offset),
               record_reads[index].data, relative);
    end
    if (relative <= -2) begin
      expected = 0;
    end else if (relative == -1) begin
      hit_between[offset] = 1'b1;
      expected = offset == DOF_LAST_FRAME_OFFSET[11:0] ? DOF_OUTCOME_ABORTED : 1;
    end else begin
      expected = offset == DOF_LAST_FRAME_OFFSET[11:0] ?
          field(1, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_ABORTED : 2;
    end
    if (record_reads[index].data !== expected) begin
      record_fail($sformatf(
                  "frame 1 %s, pass %0d: %s reads 0x%08h at cycle %0d, %0d from the rise of irq_frame at cycle %0d, expected 0x%08h",
                  where,
                  pass,
                  record_register(
                      offset
                  ),
                  record_reads[index].data,
                  record_reads[index].cycle,
                  relative,
                  record_frame_rise,
                  expected
                  ));
    end
  end
  $display("abort_records %s, pass %0d: irq_frame rose at cycle %0d, %0d reads", where, pass,
           record_frame_rise, reads);

  reg_expect(DOF_LAST_FRAME_OFFSET, field(1, DOF_LAST_FRAME_FRAME_SHIFT) | DOF_OUTCOME_ABORTED,
             "LAST_FRAME after the drain");
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 2, "FRAMES_STARTED after the drain");
  reg_expect(DOF_FRAMES_ABORTED_OFFSET, 2, "FRAMES_ABORTED after the drain");
  reg_expect(DOF_FRAMES_COMPLETE_OFFSET, 0, "FRAMES_COMPLETE after the drain");
  reg_expect(DOF_FRAMES_DROPPED_OFFSET, 0, "FRAMES_DROPPED after the drain");
endtask

task automatic test_abort_records();
  string where;
  bit hit_between[logic [11:0]];
  where = "pending";
  void'($value$plusargs("records=%s", where));
  if (where != "pending" && where != "front") begin
    fail($sformatf("abort_records: +records=%s is neither pending nor front", where));
    return;
  end
  record_what = $sformatf("abort_records frame 1 %s, case %s", where, case_name);
  record_trace = $test$plusargs("records_trace");
  setup_case();

  // flow responses come back after the abort and are discarded, so no row is checked
  rows_paused = 1'b1;
  // the drain end moves a little against the reads from pass to pass, so passes run until
  // both registers have been read between the two records
  for (int pass = 0; pass < 16; pass++) begin
    record_abort_pass(where, pass, hit_between);
    if (pass >= 3 && hit_between.size() == 2) break;
  end
  if (!hit_between.exists(DOF_LAST_FRAME_OFFSET[11:0]) ||
      !hit_between.exists(DOF_FRAMES_ABORTED_OFFSET[11:0])) begin
    record_fail("no pass read LAST_FRAME and FRAMES_ABORTED in the cycle between the two records");
  end
endtask
