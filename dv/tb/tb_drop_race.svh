// a stream start released cycle by cycle around the take of a pending frame

typedef enum int {
  RACE_PENDING,
  RACE_MEET,
  RACE_TAKEN
} race_class_e;

// last flow write response and first rise of irq_frame in a pass
bit race_watch = 1'b0;
longint unsigned race_flow_response = 0;
longint unsigned race_frame_rise = 0;
bit race_frame_seen = 1'b0;

always @(posedge clk) begin
  if (race_watch) begin
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == 2'(DOF_AXI_ID_FLOW) && !race_frame_seen) begin
      race_flow_response = cycle;
    end
    if (irq_frame === 1'b1 && !race_frame_seen) begin
      race_frame_rise = cycle;
      race_frame_seen = 1'b1;
    end
  end
end

function automatic string race_class_name(race_class_e value);
  case (value)
    RACE_PENDING: return "pending at the accept";
    RACE_MEET: return "taken in the accept cycle";
    default: return "taken before the accept";
  endcase
endfunction

function automatic void race_note(ref logic [31:0] seen[$], input logic [31:0] value);
  if (seen.size() == 0 || seen[$] !== value) seen.push_back(value);
endfunction

// APB reads back to back from the falling edge, the last one ending by the negedge of stop
task automatic race_poll_last_frame(longint unsigned stop, ref logic [31:0] seen[$]);
  logic [31:0] value;
  logic error;
  @(negedge clk);
  while (cycle + 2 <= stop) begin
    u_apb.access(DOF_LAST_FRAME_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, value, error);
    race_note(seen, value);
  end
  while (cycle < stop) @(negedge clk);
endtask

// Frames A and B back to back from reset, B pending behind A. Returns the cycle of A's
// start beat, from which every cycle of the pass is counted.
task automatic race_start(output longint unsigned origin, output int stream_first,
                          output int stream_pending);
  reset_all();
  program_registers(1'b0);
  scoreboard.reset_rows();
  u_dram.memory.clear_log();
  race_frame_seen = 1'b0;
  race_flow_response = 0;
  race_watch = 1'b1;
  stream_first = drop_queue(test_case, 0, 16, 0, test_case.height);
  stream_pending = drop_queue(test_case, 1, 16, 0, test_case.height);
  wait_row_accepted(stream_pending, test_case.height - 1);
  origin = u_stream.first_accept[stream_first];
endtask

// STATUS back to back from the end of B's input until B has left PENDING, with every read on
// cycles of one parity. B then runs against A.
task automatic race_calibrate(int phase, output longint last_pending, output longint first_taken,
                              output longint response, output longint rise);
  dof_tb_expect first;
  dof_tb_expect pending;
  logic [31:0] status;
  logic error;
  longint unsigned origin;
  longint unsigned limit;
  int stream_first;
  int stream_pending;
  bit seen_pending;
  race_start(origin, stream_first, stream_pending);
  last_pending = -1;
  first_taken = -1;
  seen_pending = 1'b0;

  @(negedge clk);
  if ((cycle + 1 - origin) % 2 != 64'(phase)) @(negedge clk);
  limit = cycle + frame_limit(2 * test_case.height);
  while (first_taken < 0 && cycle < limit) begin
    u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, status, error);
    if ((status & DOF_STATUS_PENDING_MASK) != 0) begin
      seen_pending = 1'b1;
      last_pending = longint'(u_apb.done_cycle - origin);
      if ((status & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
        $display("STATUS 0x%08h at cycle %0d, B pending with the back end free", status,
                 u_apb.done_cycle - origin);
      end
    end else if (seen_pending) begin
      first_taken = longint'(u_apb.done_cycle - origin);
    end
  end
  if (!seen_pending) fail("frame B never showed PENDING behind frame A");
  if (first_taken < 0) begin
    fail("frame B stayed PENDING");
    finish_test();
  end

  wait_idle();
  race_watch = 1'b0;
  response = longint'(race_flow_response - origin);
  rise = longint'(race_frame_rise - origin);
  first = new(test_case, layout, 0, 0, int'(DOF_OUTCOME_NO_REFERENCE), 1'b1);
  pending = new(test_case, layout, 1, 1, int'(DOF_OUTCOME_COMPLETE), 1'b0);
  check_words(first);
  check_frame_pyramid(first);
  check_words(pending);
  check_frame_pyramid(pending);
  check_frame_statistics(pending);
  check_counters_all(2, 1, 0, 0, 0, 1, 0, "after frame B");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(1, DOF_OUTCOME_COMPLETE), "LAST_FRAME after frame B");
  check_log_empty();
endtask

// One STATUS read completing in the cycle after the accept, to tell a take in the accept cycle
// from a frame left pending. The pass then runs out unchecked.
task automatic race_probe(longint offset, output logic [31:0] status);
  logic [31:0] seen[$];
  logic error;
  longint unsigned origin;
  longint unsigned accept;
  int stream_first;
  int stream_pending;
  race_start(origin, stream_first, stream_pending);
  accept = origin + 64'(offset);
  race_poll_last_frame(accept - 1, seen);
  void'(drop_queue(test_case, 2, 0, 0, test_case.height));
  @(negedge clk);
  u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, status, error);
  if (u_apb.done_cycle != accept + 1) fail("the STATUS read missed the cycle after the accept");
  wait_stream_done();
  wait_idle();
  race_watch = 1'b0;
  u_dram.memory.clear_log();
endtask

// One pass with C's start beat accepted at offset from A's start beat. STATUS is read in the
// accept cycle and two cycles later, LAST_FRAME back to back before and after.
task automatic race_pass(longint offset, longint take, output race_class_e observed,
                         output bit dropped);
  dof_tb_expect first;
  dof_tb_expect pending;
  dof_tb_expect last;
  logic [31:0] seen[$];
  logic [31:0] allowed[$];
  logic [31:0] status_accept;
  logic [31:0] status_later;
  logic [31:0] status_next;
  logic [31:0] value;
  logic [31:0] want;
  logic error;
  longint unsigned origin;
  longint unsigned accept;
  longint unsigned limit;
  int stream_first;
  int stream_pending;
  int stream_last;
  bit known;
  race_start(origin, stream_first, stream_pending);
  accept = origin + 64'(offset);
  if (cycle + 4 > accept) begin
    fail($sformatf("offset %0d lies before the end of frame B's input", offset));
    finish_test();
  end

  // beat queued a cycle ahead, so that it is presented in the accept cycle
  race_poll_last_frame(accept - 1, seen);
  stream_last = drop_queue(test_case, 2, 0, 0, test_case.height);
  u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, status_accept, error);
  if (u_apb.done_cycle != accept) fail("the STATUS read missed the accept cycle");
  // the fields of a start change in one read, which the interface does not bound in cycles
  for (int read = 0; read < 16; read++) begin
    u_apb.access(DOF_STATUS_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, status_later, error);
    if ((status_later & DOF_STATUS_FRONT_BUSY_MASK) != 0) break;
  end
  if (!u_stream.first_accept.exists(stream_last) || u_stream.first_accept[stream_last] != accept) begin
    fail($sformatf("frame C's start beat was not accepted at offset %0d", offset));
    finish_test();
  end
  observed = ((status_accept & DOF_STATUS_PENDING_MASK) != 0) ? RACE_PENDING : RACE_TAKEN;
  if ((observed == RACE_TAKEN) != (offset > take)) begin
    $display("STATUS 0x%08h in the accept cycle at offset %0d, where the calibration saw B %s",
             status_accept, offset, (offset > take) ? "taken" : "pending");
  end
  if ((status_later & (DOF_STATUS_PENDING_MASK | DOF_STATUS_FRONT_BUSY_MASK)) != DOF_STATUS_FRONT_BUSY_MASK) begin
    fail($sformatf(
         "STATUS 0x%08h after frame C's start at offset %0d, expected C in the front end and no frame pending",
         status_later,
         offset
         ));
  end

  // every record until C's
  limit = cycle + frame_limit(2 * test_case.height);
  while (cycle < limit) begin
    u_apb.access(DOF_LAST_FRAME_OFFSET[11:0], 1'b0, 32'h0, 4'h0, 1'b1, value, error);
    race_note(seen, value);
    if (value[31:16] == 16'd2 && value[2:0] != DOF_OUTCOME_NONE[2:0]) break;
  end
  wait_idle();
  race_watch = 1'b0;

  reg_read(DOF_FRAMES_DROPPED_OFFSET, value);
  dropped = value != 0;
  $display("offset %0d: STATUS 0x%08h in the accept cycle, 0x%08h with C started, B %s",
           offset, status_accept, status_later, dropped ? "dropped" : "taken");
  if (observed == RACE_TAKEN && dropped) begin
    fail($sformatf("frame B was dropped by C's start at offset %0d after the back end had taken it",
                   offset));
  end

  // records, counters and words of the outcome
  first = new(test_case, layout, 0, 0, int'(DOF_OUTCOME_NO_REFERENCE), 1'b1);
  pending = new(test_case, layout, 1, 1,
                int'(dropped ? DOF_OUTCOME_DROPPED : DOF_OUTCOME_COMPLETE), 1'b0);
  last = new(test_case, layout, 2, 2,
             int'(dropped ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE), dropped);
  allowed = '{32'h0, record(0, first.outcome), record(1, pending.outcome), record(2, last.outcome)};
  foreach (seen[index]) begin
    known = 1'b0;
    foreach (allowed[record_index]) if (allowed[record_index] === seen[index]) known = 1'b1;
    if (!known) begin
      fail($sformatf("LAST_FRAME read 0x%08h at offset %0d, which B %s does not explain", seen[index],
                     offset, dropped ? "dropped" : "taken"));
    end
  end
  reg_expect(DOF_LAST_FRAME_OFFSET, record(2, last.outcome), "LAST_FRAME after frame C");
  if (dropped) check_counters_all(3, 0, 0, 0, 1, 2, 0, "with B dropped");
  else check_counters_all(3, 2, 0, 0, 0, 1, 0, "with B taken");
  reg_read(DOF_INT_STATUS_OFFSET, value);
  want = DOF_INT_FRAME_MASK | (dropped ? DOF_INT_DROPPED_MASK : 32'h0);
  if ((value & (DOF_INT_ERROR_MASK | DOF_INT_FRAME_MASK)) !== want) begin
    fail($sformatf("INT_STATUS 0x%08h at offset %0d, expected 0x%08h", value, offset, want));
  end
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(3, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after frame C");
  check_words(first);
  check_frame_pyramid(first);
  if (!dropped) check_words(pending);
  check_frame_pyramid(pending);
  check_words(last);
  check_frame_pyramid(last);
  check_frame_statistics(last);
  check_log_empty();

  // A read shows the engine of the cycle before it, so the read in the cycle after the accept
  // shows the accept cycle. B left to the back end is allowed if the back end had taken it by
  // then, or was free with B pending and so takes it at the edge that accepts the beat.
  if (observed == RACE_PENDING && !dropped) begin
    race_probe(offset, status_next);
    $display("offset %0d: STATUS 0x%08h in the cycle after the accept", offset, status_next);
    if ((status_next & DOF_STATUS_PENDING_MASK) == 0) begin
      observed = RACE_TAKEN;
    end else if ((status_next & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
      observed = RACE_MEET;
    end else begin
      fail($sformatf(
           "frame B was pending when C's start beat was accepted at offset %0d and was not dropped (STATUS 0x%08h in the accept cycle, 0x%08h in the next)",
           offset,
           status_accept,
           status_next
           ));
    end
  end
  $display("offset %0d: %s", offset, race_class_name(observed));
endtask

task automatic test_drop_race();
  race_class_e observed;
  longint last_pending[2];
  longint first_taken[2];
  longint response[2];
  longint rise[2];
  longint take;
  longint first_offset;
  longint last_offset;
  bit dropped;
  bit seen_taken;
  int drops;
  row_irq = 0;
  setup_case();
  drop_fast_memory(40);
  rows_paused = 1'b1;
  u_apb.gap_percent = 0;

  // the take, from STATUS read on even and on odd cycles
  for (int phase = 0; phase < 2; phase++) begin
    race_calibrate(phase, last_pending[phase], first_taken[phase], response[phase], rise[phase]);
    $display("calibration %0d: B pending up to %0d, taken from %0d, A's last flow response at %0d, irq_frame at %0d",
             phase, last_pending[phase], first_taken[phase], response[phase], rise[phase]);
  end
  take = (last_pending[0] > last_pending[1]) ? last_pending[0] : last_pending[1];
  if (first_taken[0] != take + 1 && first_taken[1] != take + 1) begin
    fail($sformatf("the two calibrations disagree on the take (pending up to %0d and %0d, taken from %0d and %0d)",
                   last_pending[0], last_pending[1], first_taken[0], first_taken[1]));
  end
  if (response[0] != response[1] || rise[0] != rise[1]) begin
    fail("the two calibrations did not repeat cycle for cycle");
  end
  // the last read with B pending shows the cycle before it, in which the back end takes B
  take = take - 1;
  $display("frame B taken in cycle %0d after A's start beat, %0d cycles after A's last flow response",
           take, take - response[0]);

  // every release from before A's last flow response to after the take
  first_offset = response[0] - 4;
  last_offset = take + 4;
  seen_taken = 1'b0;
  drops = 0;
  for (longint offset = first_offset; offset <= last_offset; offset++) begin
    race_pass(offset, take, observed, dropped);
    if (dropped && seen_taken) begin
      fail($sformatf("B dropped at offset %0d after a start at an earlier offset had left it to the back end",
                     offset));
    end
    if (!dropped) seen_taken = 1'b1;
    if (dropped) drops++;
    if (offset == take) begin
      $display("offset %0d meets the take, where either outcome is allowed: B %s", offset,
               dropped ? "dropped" : "taken");
    end
  end
  if (drops == 0 || !seen_taken) fail("the sweep did not reach both outcomes");
  $display("%0d passes, %0d with B dropped", last_offset - first_offset + 1, drops);
endtask
