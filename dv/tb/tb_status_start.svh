// memory-source STARTs and the registers that show their take

typedef enum int {
  TAKE_BEFORE,
  TAKE_AFTER,
  TAKE_EITHER,
  TAKE_WRONG
} take_view_e;

typedef struct {
  logic [31:0] status;
  logic [31:0] started;
  logic [31:0] rejected;
} take_base_t;

bit take_reference = 1'b0;
int take_previous_case = 0;
int take_complete = 0;
int take_no_reference = 0;
int take_rejected = 0;
int take_accepted = 0;
dof_tb_expect take_frames[$];

function automatic logic [15:0] take_number(logic [31:0] status);
  return 16'(extract(status, DOF_STATUS_NEXT_FRAME_MASK, DOF_STATUS_NEXT_FRAME_SHIFT));
endfunction

function automatic logic [31:0] take_invalid_flow_cfg();
  return case_flow_cfg(test_case) & ~DOF_FLOW_CFG_LEVELS_MASK;
endfunction

task automatic read_take_base(output take_base_t base);
  reg_read(DOF_STATUS_OFFSET, base.status);
  reg_read(DOF_FRAMES_STARTED_OFFSET, base.started);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, base.rejected);
endtask

// A rejected take clears the reference flag in the cycle in which START_HELD falls, so STATUS
// alone shows whether a rejected START is still held or already counted.
function automatic take_view_e take_view(logic [31:0] offset, logic [31:0] value, take_base_t base,
                                         bit accept);
  logic [15:0] earlier;
  logic [15:0] number;
  bit held;
  bit flag_kept;
  earlier = take_number(base.status);
  number = take_number(value);
  held = (value & DOF_STATUS_START_HELD_MASK) != 0;
  flag_kept = !accept && (value & DOF_STATUS_REF_VALID_MASK) != 0;
  case (offset)
    DOF_STATUS_OFFSET: begin
      if (held && number == earlier) return TAKE_BEFORE;
      if (!held && !flag_kept && number == earlier + 16'(accept)) return TAKE_AFTER;
      return TAKE_WRONG;
    end
    DOF_FRAMES_STARTED_OFFSET: begin
      if (value == base.started) return accept ? TAKE_BEFORE : TAKE_EITHER;
      if (accept && value == 32'(16'(base.started + 1))) return TAKE_AFTER;
      return TAKE_WRONG;
    end
    DOF_FRAMES_REJECTED_OFFSET: begin
      if (value == base.rejected) return accept ? TAKE_EITHER : TAKE_BEFORE;
      if (!accept && value == 32'(16'(base.rejected + 1))) return TAKE_AFTER;
      return TAKE_WRONG;
    end
    default: return TAKE_EITHER;
  endcase
endfunction

function automatic string take_expected(logic [31:0] offset, take_base_t base, bit accept);
  logic [15:0] earlier;
  earlier = take_number(base.status);
  case (offset)
    DOF_STATUS_OFFSET: begin
      if (accept) begin
        return $sformatf(
            "START_HELD 1 with NEXT_FRAME %0d, or START_HELD 0 with NEXT_FRAME %0d",
            earlier,
            16'(earlier + 1)
        );
      end
      return $sformatf(
          "START_HELD 1, or START_HELD 0 with REF_VALID 0, both with NEXT_FRAME %0d", earlier
      );
    end
    DOF_FRAMES_STARTED_OFFSET: begin
      return accept ? $sformatf("%0d or %0d", base.started, 16'(base.started + 1)) :
          $sformatf("%0d", base.started);
    end
    default: begin
      return accept ? $sformatf("%0d", base.rejected) :
          $sformatf("%0d or %0d", base.rejected, 16'(base.rejected + 1));
    end
  endcase
endfunction

function automatic string take_register(logic [31:0] offset);
  case (offset)
    DOF_STATUS_OFFSET: return "STATUS";
    DOF_FRAMES_STARTED_OFFSET: return "FRAMES_STARTED";
    DOF_FRAMES_REJECTED_OFFSET: return "FRAMES_REJECTED";
    default: return $sformatf("register 0x%03h", offset);
  endcase
endfunction

// The registers of the pattern are read in turn back to back from the START write on, the first
// read after phase idle cycles, until STATUS shows the take and the pattern has been read twice
// more. Every read must show the START either still held or taken and counted, and no read
// after one that shows the take may show it held again.
task automatic probe_take(take_base_t base, bit accept, int unsigned phase, logic [31:0] pattern[$],
                          string what, output logic [31:0] first_status);
  logic [31:0] offset;
  logic [31:0] value;
  logic error;
  string name;
  longint unsigned written;
  longint unsigned limit;
  longint unsigned taken_seen;
  take_view_e view;
  bit status_seen;
  bit status_after;
  int after_reads;
  int reads;
  written = u_apb.done_cycle;
  limit = cycle + frame_limit(2 * test_case.height);
  status_after = 1'b0;
  taken_seen = 0;
  after_reads = 0;
  reads = 0;
  status_seen = 1'b0;
  first_status = '0;
  repeat (phase) @(negedge clk);
  while (!status_after || after_reads < 2 * pattern.size()) begin
    offset = pattern[reads%pattern.size()];
    name   = take_register(offset);
    u_apb.access(offset[11:0], 1'b0, '0, 4'h0, 1'b1, value, error);
    if (error) fail($sformatf("%s: read of %s returned pslverr", what, name));
    if (offset == DOF_STATUS_OFFSET && !status_seen) begin
      first_status = value;
      status_seen  = 1'b1;
    end
    view = take_view(offset, value, base, accept);
    if (view == TAKE_WRONG) begin
      fail($sformatf(
           "%s: %s reads 0x%08h at cycle %0d, %0d cycles after the START write, expected %s",
           what,
           name,
           value,
           u_apb.done_cycle,
           u_apb.done_cycle - written,
           take_expected(
               offset, base, accept
           )
           ));
    end else if (view == TAKE_BEFORE && taken_seen != 0) begin
      fail($sformatf(
           "%s: %s reads 0x%08h at cycle %0d, the START not yet taken, after a read at cycle %0d showed it taken",
           what,
           name,
           value,
           u_apb.done_cycle,
           taken_seen
           ));
    end else if (view == TAKE_AFTER && taken_seen == 0) begin
      taken_seen = u_apb.done_cycle;
    end
    if (view == TAKE_AFTER && offset == DOF_STATUS_OFFSET) status_after = 1'b1;
    if (status_after) after_reads++;
    reads++;
    if (cycle > limit) begin
      fail($sformatf(
           "%s: the START was not taken within %0d cycles, STATUS 0x%08h",
           what,
           frame_limit(
               2 * test_case.height
           ),
           value
           ));
      finish_test();
    end
  end
  $display(
      "%s: START written at cycle %0d, first read showing the take at cycle %0d (phase %0d, %0d reads)",
      what, written, taken_seen, phase, reads);
endtask

function automatic int take_next_case();
  if (!take_reference) return 0;
  return (take_previous_case == 1) ? 2 : 1;
endfunction

// the frame that a taken START has started, or the rejection, once the driver has seen it
task automatic note_take(bit accept, int case_frame, int number, string what);
  logic [31:0] interrupts;
  if (accept) begin
    take_frames.push_back(expect_end(
                          test_case,
                          layout,
                          -1,
                          case_frame,
                          number,
                          take_reference ? DOF_OUTCOME_COMPLETE : DOF_OUTCOME_NO_REFERENCE
                          ));
    if (take_reference) take_complete++;
    else take_no_reference++;
    take_accepted++;
    take_previous_case = case_frame;
    take_reference = 1'b1;
    return;
  end
  take_rejected++;
  take_reference = 1'b0;
  reg_write(DOF_FLOW_CFG_OFFSET, case_flow_cfg(test_case));
  reg_read(DOF_INT_STATUS_OFFSET, interrupts);
  if ((interrupts & DOF_INT_INVALID_CONFIG_MASK) == 0) begin
    fail($sformatf(
         "%s: INT_STATUS 0x%08h without INVALID_CONFIG after the rejected start", what, interrupts
         ));
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_INVALID_CONFIG_MASK);
endtask

// A START of the next frame, or with accept at 0 of a start that LEVELS 0 makes the
// configuration check reject. The configuration is restored once the rejection is seen.
task automatic start_and_probe(bit accept, int unsigned phase, logic [31:0] pattern[$], string what,
                               output logic [31:0] first_status);
  take_base_t base;
  int number;
  int case_frame;
  reg_read(DOF_STATUS_OFFSET, base.status);
  number = int'(take_number(base.status));
  case_frame = take_next_case();
  if (accept) load_source(case_frame, number);
  else reg_write(DOF_FLOW_CFG_OFFSET, take_invalid_flow_cfg());
  read_take_base(base);
  if (!accept && (base.status & DOF_STATUS_FRONT_BUSY_MASK) == 0 &&
      (base.status & DOF_STATUS_REF_VALID_MASK) == 0) begin
    fail($sformatf(
         "%s: STATUS 0x%08h before the START, the reference flag of the last frame is clear",
         what,
         base.status
         ));
  end
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  probe_take(base, accept, phase, pattern, what, first_status);
  note_take(accept, case_frame, number, what);
endtask

task automatic expect_waiting(logic [31:0] first_status, string what);
  logic [31:0] busy_held;
  busy_held = DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK;
  if ((first_status & busy_held) != busy_held) begin
    fail($sformatf(
         "%s: first STATUS 0x%08h, the START did not wait behind a busy front end",
         what,
         first_status
         ));
  end
endtask

task automatic end_take_frames();
  while (take_frames.size() != 0) check_end(take_frames.pop_front());
endtask

// Rounds of an idle START and a START written while its frame is read, then rounds of a
// rejected idle START, an accepted one, a rejected START behind its frame and an accepted one.
// Each round starts idle, so that with a fixed memory latency every round after the first has
// the same timing, and the read phase moves by one cycle from round to round.
task automatic test_start_take();
  logic [31:0] single[$];
  logic [31:0] with_started[$];
  logic [31:0] with_rejected[$];
  logic [31:0] first_status;
  int unsigned phase;
  int rounds;
  rounds = 4;
  void'($value$plusargs("take_rounds=%d", rounds));
  single = '{DOF_STATUS_OFFSET};
  with_started = '{DOF_STATUS_OFFSET, DOF_FRAMES_STARTED_OFFSET};
  with_rejected = '{DOF_STATUS_OFFSET, DOF_FRAMES_REJECTED_OFFSET};
  setup_recovery(1'b1);
  u_apb.gap_percent = 0;
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;

  // accepted, idle and behind a busy front end
  for (int round = 0; round < rounds; round++) begin
    phase = round % 2;
    start_and_probe(1'b1, phase, single, $sformatf("idle START of round %0d", round), first_status);
    start_and_probe(1'b1, phase, single, $sformatf("waiting START of round %0d", round),
                    first_status);
    expect_waiting(first_status, $sformatf("waiting START of round %0d", round));
    end_take_frames();
    wait_idle();
  end

  // rejected, idle and behind a busy front end, with STATUS read every fourth cycle
  for (int round = 0; round < rounds; round++) begin
    phase = round % 4;
    start_and_probe(1'b0, phase, with_rejected, $sformatf("rejected idle START of round %0d", round
                    ), first_status);
    start_and_probe(1'b1, phase, with_started, $sformatf(
                    "idle START after a rejection, round %0d", round), first_status);
    start_and_probe(1'b0, phase, with_rejected, $sformatf(
                    "rejected waiting START of round %0d", round), first_status);
    expect_waiting(first_status, $sformatf("rejected waiting START of round %0d", round));
    end_take_frames();
    wait_idle();
    start_and_probe(1'b1, phase, with_started, $sformatf("idle START closing round %0d", round),
                    first_status);
    end_take_frames();
    wait_idle();
  end

  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(take_accepted, take_complete, 0, 0, 0, take_no_reference, take_rejected,
                     "at the end");
  check_error_bits(32'h0, "at the end");
  reg_expect(DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | field(
             take_accepted, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS at the end");
endtask

// A driver that writes START, polls STATUS until START_HELD is 0, then reads NEXT_FRAME,
// FRAMES_STARTED and FRAMES_REJECTED and writes the next START after a random gap. About one
// START in four meets LEVELS 0 and must be rejected. Every START must start exactly one frame
// or count exactly one rejection.
task automatic test_start_driver();
  take_base_t base;
  take_base_t after;
  logic [31:0] status;
  logic [15:0] number_after;
  logic [15:0] number_read;
  logic [31:0] started_after;
  logic [31:0] rejected_after;
  longint unsigned limit;
  int count;
  int gap_max;
  int gap;
  int number;
  int case_frame;
  bit accept;
  count   = 12;
  gap_max = 3000;
  void'($value$plusargs("starts=%d", count));
  void'($value$plusargs("start_gap=%d", gap_max));
  setup_recovery(1'b1);
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;

  for (int index = 0; index < count; index++) begin
    accept = index == 0 || ($urandom % 4) != 0;
    reg_read(DOF_STATUS_OFFSET, status);
    number = int'(take_number(status));
    case_frame = take_next_case();
    if (accept) load_source(case_frame, number);
    else reg_write(DOF_FLOW_CFG_OFFSET, take_invalid_flow_cfg());
    gap = ($urandom % 3 == 0) ? 0 : int'($urandom % gap_max);
    repeat (gap) @(posedge clk);
    read_take_base(base);
    number_after   = take_number(base.status) + 16'(accept);
    started_after  = 32'(16'(base.started + 32'(accept)));
    rejected_after = 32'(16'(base.rejected + 32'(!accept)));
    reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
    $display("START %0d (%s) written at cycle %0d after a gap of %0d, STATUS before 0x%08h", index,
             accept ? "valid" : "LEVELS 0", u_apb.done_cycle, gap, base.status);

    // poll until the START is no longer held
    limit = cycle + frame_limit(2 * test_case.height);
    forever begin
      reg_read(DOF_STATUS_OFFSET, status);
      if ((status & DOF_STATUS_START_HELD_MASK) == 0) break;
      if (cycle > limit) begin
        fail($sformatf(
             "START %0d still held after %0d cycles, STATUS 0x%08h",
             index,
             frame_limit(
                 2 * test_case.height
             ),
             status
             ));
        finish_test();
      end
    end
    if (take_number(status) != number_after) begin
      fail($sformatf(
           "START %0d: STATUS 0x%08h at cycle %0d shows START_HELD 0, expected NEXT_FRAME %0d",
           index,
           status,
           u_apb.done_cycle,
           number_after
           ));
    end

    // what the driver reads next
    read_take_base(after);
    number_read = take_number(after.status);
    if (number_read != number_after || after.started != started_after ||
        after.rejected != rejected_after) begin
      fail($sformatf(
           "START %0d: NEXT_FRAME %0d, FRAMES_STARTED %0d, FRAMES_REJECTED %0d after the take, expected %0d, %0d, %0d",
           index,
           number_read,
           after.started,
           after.rejected,
           number_after,
           started_after,
           rejected_after
           ));
    end

    note_take(accept, case_frame, number, $sformatf("START %0d", index));

    // at most the newest frame stays in flight
    while (take_frames.size() > 1) check_end(take_frames.pop_front());
  end
  end_take_frames();
  wait_idle();
  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(take_accepted, take_complete, 0, 0, 0, take_no_reference, take_rejected,
                     "at the end");
  check_error_bits(32'h0, "at the end");
  $display("%0d STARTs, %0d accepted and %0d rejected", count, take_accepted, take_rejected);
endtask
