// STATUS and the frame counters read back to back around frame starts and the take of a
// pending frame

localparam int FRONT_PHASES = 8;
localparam int FRONT_LIMIT = 60000;
localparam logic [31:0] FRONT_LOW_MASK = 32'h0000_01ff;

// horizontal blanking that lets frames arrive faster than the back end runs them
localparam int FRONT_SHORT_BLANK = 4;

// One engine event. Every read of STATUS or of a listed counter between first and last must
// show either the state before the event or the state after it, and no read may show the
// state before once a read has shown the state after. STATUS fields outside the mask of a
// state are free in that state.
class front_event;
  string name;
  longint unsigned first;
  longint unsigned last;
  logic [31:0] mask;
  logic [31:0] earlier;
  logic [31:0] later_mask;
  logic [31:0] later;
  logic [11:0] counter_offsets[$];
  logic [15:0] counters_earlier[$];
  logic [15:0] counters_later[$];
  bit need_earlier;

  function new(string name, logic [31:0] mask, logic [31:0] earlier, logic [31:0] later);
    this.name = name;
    this.mask = mask;
    this.earlier = earlier & mask;
    later_mask = mask;
    this.later = later & mask;
    first = 0;
    last = 0;
    need_earlier = 1'b0;
  endfunction

  // fields that one of the two states leaves free
  function void loosen(logic [31:0] before_free, logic [31:0] after_free);
    mask &= ~before_free;
    earlier &= mask;
    later_mask &= ~after_free;
    later &= later_mask;
  endfunction

  function void counter(logic [31:0] offset, int earlier, int later);
    counter_offsets.push_back(offset[11:0]);
    counters_earlier.push_back(16'(earlier));
    counters_later.push_back(16'(later));
  endfunction
endclass

typedef struct {
  logic [11:0] offset;
  logic [31:0] data;
  int delay;
} front_write_t;

front_event front_events[$];
front_write_t front_writes[$];
logic [11:0] front_poll_list[$];
bit front_polling = 1'b0;
int front_writes_done = 0;
longint unsigned front_round_cycle = 0;
longint unsigned front_write_cycle = 0;
string front_part = "take";
int front_pass = 0;
int front_phase = 0;

// polling, with writes placed between reads
task automatic front_poll(int delay);
  logic [31:0] data;
  logic error;
  front_write_t write;
  int index;
  index = 0;
  @(negedge clk);
  repeat (delay) @(negedge clk);
  while (front_polling) begin
    if (front_writes.size() != 0) begin
      write = front_writes.pop_front();
      u_apb.access(write.offset, 1'b1, write.data, 4'hf, 1'b1, data, error);
      if (error) events_fail($sformatf("write of 0x%03h returned pslverr", write.offset));
      front_write_cycle = u_apb.done_cycle;
      front_writes_done++;
      repeat (write.delay) @(negedge clk);
    end else begin
      u_apb.access(front_poll_list[index], 1'b0, '0, 4'h0, 1'b1, data, error);
      if (error) events_fail($sformatf("read of 0x%03h returned pslverr", front_poll_list[index]));
      if (index == 0) front_round_cycle = u_apb.done_cycle;
      index = (index + 1) % front_poll_list.size();
    end
  end
endtask

task automatic front_start_poll(logic [31:0] group[$], int delay);
  front_poll_list.delete();
  foreach (group[index]) begin
    front_poll_list.push_back(DOF_STATUS_OFFSET[11:0]);
    front_poll_list.push_back(group[index][11:0]);
  end
  front_writes.delete();
  front_polling = 1'b1;
  fork
    front_poll(delay);
  join_none
endtask

task automatic front_stop_poll();
  front_polling = 1'b0;
  repeat (4) @(posedge clk);
endtask

// A write between two reads. The reads resume delay cycles after it, and the cycle that
// completes the write is returned.
task automatic front_write(logic [31:0] offset, logic [31:0] data, int delay = 0,
                           output longint unsigned done);
  int count;
  count = front_writes_done;
  front_writes.push_back('{offset: offset[11:0], data: data, delay: delay});
  while (front_writes_done == count) @(posedge clk);
  done = front_write_cycle;
endtask

// A wait that ends on a read leaves the testbench in step with the reads. Events started after
// it are first moved to the pass's own offset in the read round, so that the passes together
// place them at every offset.
task automatic front_align();
  @(posedge clk);
  while ((cycle - front_round_cycle) % longint'(2 * front_poll_list.size()) !=
         longint'(front_phase % (2 * front_poll_list.size()))) begin
    @(posedge clk);
  end
endtask

task automatic front_set(logic [31:0] offset, logic [31:0] data);
  longint unsigned done;
  front_write(offset, data, 0, done);
endtask

// waits for a STATUS read from now on that shows value under mask, and returns its cycle
task automatic front_wait_status(logic [31:0] mask, logic [31:0] value, string what,
                                 output longint unsigned seen);
  int index;
  longint unsigned deadline;
  index = events_reads.size();
  deadline = cycle + FRONT_LIMIT;
  forever begin
    while (index < events_reads.size()) begin
      if (events_reads[index].offset == DOF_STATUS_OFFSET[11:0] &&
          (events_reads[index].data & mask) == (value & mask)) begin
        seen = events_reads[index].cycle;
        return;
      end
      index++;
    end
    if (cycle > deadline) begin
      events_fail($sformatf(
                  "%s: no STATUS read showed 0x%08h under mask 0x%08h within %0d cycles",
                  what,
                  value & mask,
                  mask,
                  FRONT_LIMIT
                  ));
      finish_test();
    end
    @(posedge clk);
  end
endtask

task automatic front_wait_idle(string what);
  longint unsigned seen;
  front_wait_status(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, what, seen);
endtask

task automatic front_wait_accept(int stream, output longint unsigned accepted);
  longint unsigned deadline;
  deadline = cycle + FRONT_LIMIT;
  while (!u_stream.first_accept.exists(
      stream
  )) begin
    if (cycle > deadline) begin
      events_fail($sformatf("the start beat of stream frame %0d was never accepted", stream));
      finish_test();
    end
    @(posedge clk);
  end
  accepted = u_stream.first_accept[stream];
endtask

// a stream start that the testbench expects to be rejected, a line of beats beats long
function automatic int front_queue_rejected(int unsigned blank, int beats, int unsigned gap);
  int stream;
  stream = next_stream++;
  for (int index = 0; index < beats; index++) begin
    u_stream.push(16'(index * 37), index == 0, index == beats - 1, (index == 0) ? blank : gap,
                  stream, 0);
  end
  return stream;
endfunction

// reporting
function automatic string front_status_fields(logic [31:0] value, logic [31:0] mask);
  string names[9];
  string text;
  names = '{
      "BUSY",
      "FRONT_BUSY",
      "BACK_BUSY",
      "PENDING",
      "START_HELD",
      "REF_VALID",
      "DRAINING",
      "DROPPING",
      "PRIOR_VALID"
  };
  text = "";
  for (int bit_index = 0; bit_index < 9; bit_index++) begin
    if (!mask[bit_index]) continue;
    if (text != "") text = {text, " "};
    text = {text, $sformatf("%s %0d", names[bit_index], value[bit_index])};
  end
  if ((mask & DOF_STATUS_NEXT_FRAME_MASK) != 0) begin
    if (text != "") text = {text, " "};
    text = {text, $sformatf("NEXT_FRAME %0d", value[31:16])};
  end
  return text;
endfunction

function automatic string front_build();
  return $sformatf("MAX_WIDTH %0d build", dof_pkg::MAX_WIDTH);
endfunction

function automatic void front_report(string what, events_read_t read, string expected,
                                     string actual);
  events_fail($sformatf(
              "status_front part=%s, %s, seed %0d, pass %0d phase %0d: %s: %s read at cycle %0d returned 0x%08h, expected %s, actual %s",
              front_part,
              front_build(),
              seed,
              front_pass,
              front_phase,
              what,
              events_register_name(
                  read.offset
              ),
              read.cycle,
              read.data,
              expected,
              actual
              ));
endfunction

// 0 neither state, 1 before only, 2 after only, 3 both, -1 a register that the event does not
// constrain
function automatic int front_view(front_event event_check, events_read_t read);
  bit earlier;
  bit later;
  if (read.offset == DOF_STATUS_OFFSET[11:0]) begin
    earlier = (read.data & event_check.mask) == event_check.earlier;
    later   = (read.data & event_check.later_mask) == event_check.later;
    return int'(earlier) + 2 * int'(later);
  end
  foreach (event_check.counter_offsets[index]) begin
    if (read.offset != event_check.counter_offsets[index]) continue;
    earlier = read.data == 32'(event_check.counters_earlier[index]);
    later   = read.data == 32'(event_check.counters_later[index]);
    return int'(earlier) + 2 * int'(later);
  end
  return -1;
endfunction

function automatic string front_expected(front_event event_check, events_read_t read,
                                         output string actual);
  if (read.offset == DOF_STATUS_OFFSET[11:0]) begin
    actual = front_status_fields(read.data, event_check.mask | event_check.later_mask);
    return $sformatf(
        "%s before or %s after",
        front_status_fields(
            event_check.earlier, event_check.mask
        ),
        front_status_fields(
            event_check.later, event_check.later_mask
        )
    );
  end
  actual = $sformatf("%0d", read.data);
  foreach (event_check.counter_offsets[index]) begin
    if (read.offset != event_check.counter_offsets[index]) continue;
    if (event_check.counters_earlier[index] == event_check.counters_later[index]) begin
      return $sformatf("%0d", event_check.counters_earlier[index]);
    end
    return $sformatf(
        "%0d before or %0d after",
        event_check.counters_earlier[index],
        event_check.counters_later[index]
    );
  end
  return "";
endfunction

// checks
function automatic void front_check_event(front_event event_check);
  int view;
  int reads;
  int faults;
  longint unsigned after_cycle;
  bit after_seen;
  bit earlier_seen;
  string expected;
  string actual;
  events_read_t read;
  reads = 0;
  faults = 0;
  after_seen = 1'b0;
  earlier_seen = 1'b0;
  after_cycle = 0;
  foreach (events_reads[index]) begin
    read = events_reads[index];
    if (read.cycle < event_check.first || read.cycle > event_check.last) continue;
    view = front_view(event_check, read);
    if (view < 0) continue;
    reads++;
    if (view == 0) begin
      if (faults == 0) begin
        expected = front_expected(event_check, read, actual);
        front_report(event_check.name, read, expected, actual);
      end
      faults++;
    end else if (view == 1 && after_seen) begin
      if (faults == 0) begin
        expected = front_expected(event_check, read, actual);
        front_report(event_check.name, read, $sformatf(
                     "the state after the event, as read at cycle %0d (%s)", after_cycle, expected),
                     $sformatf("the state before it (%s)", actual));
      end
      faults++;
    end else if (view == 1) begin
      earlier_seen = 1'b1;
    end else if (view == 2 && !after_seen) begin
      after_seen  = 1'b1;
      after_cycle = read.cycle;
    end
  end
  if (reads == 0 || !after_seen) begin
    events_fail($sformatf(
                "status_front part=%s, %s, seed %0d, pass %0d phase %0d: %s: %0d reads from cycle %0d to %0d, none showed the state after the event",
                front_part,
                front_build(),
                seed,
                front_pass,
                front_phase,
                event_check.name,
                reads,
                event_check.first,
                event_check.last
                ));
  end
  if (event_check.need_earlier && !earlier_seen) begin
    events_fail($sformatf(
                "status_front part=%s, %s, seed %0d, pass %0d phase %0d: %s: no read from cycle %0d to %0d showed the state before the event",
                front_part,
                front_build(),
                seed,
                front_pass,
                front_phase,
                event_check.name,
                event_check.first,
                event_check.last
                ));
  end
  if (faults > 1) begin
    $display("%s: %0d reads in all break the rule", event_check.name, faults);
  end
  $display("%s: %0d reads from cycle %0d to %0d, first read after the event at cycle %0d",
           event_check.name, reads, event_check.first, event_check.last, after_cycle);
endfunction

// rules that hold in every STATUS read
function automatic void front_check_rules();
  logic [31:0] data;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_STATUS_OFFSET[11:0]) continue;
    data = events_reads[index].data;
    if (data[DOF_STATUS_PENDING_SHIFT] && !data[DOF_STATUS_BACK_BUSY_SHIFT]) begin
      front_report("every read", events_reads[index], "BACK_BUSY 1 with PENDING 1",
                   front_status_fields(data, FRONT_LOW_MASK));
    end
    if (!data[DOF_STATUS_BUSY_SHIFT] &&
        (data & (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK |
                 DOF_STATUS_PENDING_MASK | DOF_STATUS_DRAINING_MASK)) != 0) begin
      front_report("every read", events_reads[index],
                   "BUSY 1 with a frame in flight or pending, or a drain", front_status_fields(
                   data, FRONT_LOW_MASK));
    end
  end
endfunction

function automatic front_event front_add(string name, logic [31:0] mask, logic [31:0] earlier,
                                         logic [31:0] later);
  front_event event_check;
  event_check = new(name, mask, earlier, later);
  front_events.push_back(event_check);
  return event_check;
endfunction

function automatic logic [31:0] front_status(int next, bit busy, bit front, bit back, bit pending,
                                             bit held, bit reference, bit dropping = 1'b0);
  return field(next, DOF_STATUS_NEXT_FRAME_SHIFT) | (busy ? DOF_STATUS_BUSY_MASK : 0) |
      (front ? DOF_STATUS_FRONT_BUSY_MASK : 0) | (back ? DOF_STATUS_BACK_BUSY_MASK : 0) |
      (pending ? DOF_STATUS_PENDING_MASK : 0) | (held ? DOF_STATUS_START_HELD_MASK : 0) |
      (reference ? DOF_STATUS_REF_VALID_MASK : 0) | (dropping ? DOF_STATUS_DROPPING_MASK : 0);
endfunction

task automatic front_begin_pass(int pass, logic [31:0] group[$]);
  front_pass  = pass;
  front_phase = pass % FRONT_PHASES;
  front_events.delete();
  events_begin_pass(pass);
  front_start_poll(group, front_phase);
endtask

task automatic front_end_pass();
  front_stop_poll();
  events_logging = 1'b0;
  check_irq_outputs = 1'b0;
  front_check_rules();
  foreach (front_events[index]) front_check_event(front_events[index]);
  $display("pass %0d: %0d reads checked against %0d events", front_pass, events_reads.size(),
           front_events.size());
endtask

// Frames 0 and 1 arrive back to back faster than the back end runs, so that frame 1 is pending
// until the back end ends frame 0 on its own schedule. Frame 2 is then held in the back end by
// its flow responses, frame 3 becomes pending behind it, frame 4 drops frame 3 and becomes
// pending in turn, and the back end takes frame 4 when the responses are let go. Each pass
// moves the reads by one cycle against the engine.
task automatic front_take(int pass);
  front_event event_check;
  logic [31:0] group[$];
  logic [31:0] all;
  int stream;
  int unsigned period;
  longint unsigned accepted;
  longint unsigned seen;
  longint unsigned queued;
  longint unsigned released;
  int unsigned shift;
  group = '{DOF_FRAMES_STARTED_OFFSET, DOF_FRAMES_DROPPED_OFFSET};
  all = FRONT_LOW_MASK | DOF_STATUS_NEXT_FRAME_MASK;
  shift = pass / FRONT_PHASES;
  period = line_period;
  front_begin_pass(pass, group);

  // frame 0 on an idle engine
  line_period = test_case.width + FRONT_SHORT_BLANK;
  stream = queue_case_frame(0, 2);
  scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
  event_check = front_add(
      "frame 0 starts on an idle engine",
      all,
      front_status(
          0, 0, 0, 0, 0, 0, 0
      ),
      front_status(
          1, 1, 1, 0, 0, 0, 0)
  );
  event_check.loosen(32'h0, DOF_STATUS_BACK_BUSY_MASK);
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 0, 1);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 0, 0);
  front_wait_accept(stream, accepted);
  event_check.first = accepted - 16;
  event_check.last = accepted + 12;

  // frame 1 at once behind it
  stream = queue_case_frame(1, 0);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  event_check = front_add(
      "frame 1 starts behind frame 0",
      all,
      front_status(
          1, 1, 0, 1, 0, 0, 0
      ),
      front_status(
          2, 1, 1, 1, 0, 0, 0)
  );
  event_check.loosen(DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_REF_VALID_MASK,
                     DOF_STATUS_REF_VALID_MASK);
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 1, 2);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 0, 0);
  front_wait_accept(stream, accepted);
  event_check.first = accepted - 16;
  event_check.last = accepted + 12;
  line_period = period;
  events_wait_stream();

  // the back end ends frame 0 and takes frame 1
  event_check = front_add(
      "the back end ends frame 0 and takes pending frame 1",
      all,
      front_status(
          2, 1, 0, 1, 1, 0, 1
      ),
      front_status(
          2, 1, 0, 1, 0, 0, 1)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 2, 2);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 0, 0);
  event_check.need_earlier = 1'b1;
  front_wait_status(DOF_STATUS_FRONT_BUSY_MASK, 32'h0, "frame 1 out of the front end", seen);
  event_check.first = seen;
  front_wait_status(DOF_STATUS_PENDING_MASK, 32'h0, "frame 1 taken", seen);
  event_check.last = seen + 24;
  front_wait_idle("after frame 1");

  // frame 2 held in the back end by its flow responses, frame 3 behind it
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
  front_align();
  stream = queue_case_frame(2, 2);
  scoreboard.expect_rows(stream, 2, test_case.width, test_case.height);
  stream = queue_case_frame(3, 3);
  event_check = front_add(
      "frame 3 starts with frame 2 in the back end",
      all,
      front_status(
          3, 1, 0, 1, 0, 0, 1
      ),
      front_status(
          4, 1, 1, 1, 0, 0, 1)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 3, 4);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 0, 0);
  front_wait_accept(stream, accepted);
  event_check.first = accepted - 16;
  event_check.last  = accepted + 12;
  events_wait_stream();
  front_wait_status(DOF_STATUS_PENDING_MASK, DOF_STATUS_PENDING_MASK, "frame 3 pending", seen);

  // frame 4 drops it
  front_align();
  queued = cycle;
  stream = queue_case_frame(4, 1);
  scoreboard.expect_rows(stream, 4, test_case.width, test_case.height);
  event_check = front_add(
      "frame 4 starts and drops pending frame 3",
      all,
      front_status(
          4, 1, 0, 1, 1, 0, 1
      ),
      front_status(
          5, 1, 1, 1, 0, 0, 0)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 4, 5);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 0, 1);
  front_wait_accept(stream, accepted);
  event_check.first = queued;
  event_check.last  = accepted + 12;
  events_wait_stream();
  front_wait_status(DOF_STATUS_PENDING_MASK, DOF_STATUS_PENDING_MASK, "frame 4 pending", seen);

  // the back end ends frame 2 and takes frame 4
  repeat (16 + shift) @(posedge clk);
  front_align();
  released = cycle;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  event_check = front_add(
      "the back end ends frame 2 and takes pending frame 4",
      all,
      front_status(
          5, 1, 0, 1, 1, 0, 1
      ),
      front_status(
          5, 1, 0, 1, 0, 0, 1)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 5, 5);
  event_check.counter(DOF_FRAMES_DROPPED_OFFSET, 1, 1);
  event_check.need_earlier = 1'b1;
  front_wait_status(DOF_STATUS_PENDING_MASK, 32'h0, "frame 4 taken", seen);
  event_check.first = released;
  event_check.last  = seen + 24;
  $display("pass %0d: flow responses let go at cycle %0d, first read without PENDING at %0d", pass,
           released, seen);

  front_wait_idle("after frame 4");
  front_end_pass();
  check_counters_all(5, 2, 0, 0, 1, 2, 0, $sformatf("after take pass %0d", pass));
endtask

// Rejected stream starts, with LEVELS 0, on an idle front end and behind a frame whose input is
// cut by the rejected start beat. The rejected frame's beats arrive one a cycle in the first
// round and with gaps between them in the second.
task automatic front_reject(int pass);
  front_event event_check;
  logic [31:0] group[$];
  logic [31:0] all;
  logic [31:0] dropping_free;
  faults_t faults;
  int stream;
  int rejected;
  int number;
  int unsigned gap;
  int unsigned period;
  longint unsigned accepted;
  longint unsigned queued;
  longint unsigned seen;
  string kind;
  group = '{DOF_FRAMES_REJECTED_OFFSET, DOF_FRAMES_STARTED_OFFSET};
  all   = FRONT_LOW_MASK | DOF_STATUS_NEXT_FRAME_MASK;
  front_begin_pass(pass, group);

  for (int round = 0; round < 2; round++) begin
    number = 2 * round;
    gap = (round == 0) ? 0 : 1 + pass % 3;
    kind = (round == 0) ? "beats one a cycle" : $sformatf("beats %0d cycles apart", gap + 1);

    // The interface does not say whether a gap inside a dropped line holds a discarded beat,
    // so with gaps DROPPING is checked only before the rejection.
    dropping_free = (round == 0) ? 32'h0 : DOF_STATUS_DROPPING_MASK;

    // a frame that leaves the reference flag set
    front_align();
    stream = queue_case_frame(number, 1);
    scoreboard.expect_rows(stream, number, test_case.width, test_case.height);
    events_wait_stream();
    front_wait_idle("before the idle rejection");

    // rejected with the front end idle
    front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
    front_align();
    queued = cycle;
    rejected = front_queue_rejected(24, 64, gap);
    event_check = front_add(
        $sformatf(
            "start rejected on an idle front end, %s", kind
        ),
        all,
        front_status(
            number + 1, 0, 0, 0, 0, 0, 1
        ),
        front_status(
            number + 1, 0, 0, 0, 0, 0, 0, 1)
    );
    event_check.loosen(32'h0, dropping_free);
    event_check.counter(DOF_FRAMES_REJECTED_OFFSET, number, number + 1);
    event_check.counter(DOF_FRAMES_STARTED_OFFSET, number + 1, number + 1);
    front_wait_accept(rejected, accepted);
    event_check.first = queued;
    event_check.last  = accepted + ((round == 0) ? 56 : 24);
    front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value());

    // The next start beat follows the rejected line at once and ends the drop. That frame is
    // cut after three rows and five pixels by the next rejected start.
    faults = clean();
    faults.cut_rows = 3;
    faults.cut_pixels = 5;
    period = line_period;
    line_period = test_case.width;
    stream = queue_stream(test_case, number + 1, 0, faults);
    line_period = period;
    scoreboard.expect_rows(stream, number + 1, test_case.width, 4);
    event_check = front_add(
        $sformatf(
            "start that ends the drop, %s", kind
        ),
        all,
        front_status(
            number + 1, 0, 0, 0, 0, 0, 0
        ),
        front_status(
            number + 2, 1, 1, 0, 0, 0, 0)
    );
    event_check.loosen(DOF_STATUS_DROPPING_MASK, DOF_STATUS_BACK_BUSY_MASK);
    event_check.counter(DOF_FRAMES_REJECTED_OFFSET, number + 1, number + 1);
    event_check.counter(DOF_FRAMES_STARTED_OFFSET, number + 1, number + 2);
    event_check.need_earlier = 1'b1;
    front_wait_accept(stream, accepted);
    event_check.first = accepted - 12;
    event_check.last  = accepted + 32;

    // rejected behind that frame, once its start is counted
    front_wait_status(DOF_STATUS_NEXT_FRAME_MASK, field(number + 2, DOF_STATUS_NEXT_FRAME_SHIFT),
                      "the start after the drop counted", seen);
    front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
    rejected = front_queue_rejected(0, 64, gap);
    event_check = front_add(
        $sformatf(
            "start rejected behind a busy front end, %s", kind
        ),
        all,
        front_status(
            number + 2, 0, 0, 0, 0, 0, 0
        ),
        front_status(
            number + 2, 0, 0, 0, 0, 0, 0, 1)
    );
    event_check.loosen(
        DOF_STATUS_BUSY_MASK | DOF_STATUS_FRONT_BUSY_MASK |
                           DOF_STATUS_BACK_BUSY_MASK | DOF_STATUS_REF_VALID_MASK,
        DOF_STATUS_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK | dropping_free);
    event_check.counter(DOF_FRAMES_REJECTED_OFFSET, number + 1, number + 2);
    event_check.counter(DOF_FRAMES_STARTED_OFFSET, number + 2, number + 2);
    events_wait_stream();
    event_check.first = u_stream.first_accept[rejected];
    event_check.last = (round == 0) ? u_stream.last_accept[rejected] - 4 :
        u_stream.first_accept[rejected] + 48;
    front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
    front_wait_idle("after the busy rejection");
  end

  front_end_pass();
  check_counters_all(4, 0, 2, 0, 0, 2, 4, $sformatf("after reject pass %0d", pass));
endtask

// Memory-source STARTs: one on an idle engine, one behind a busy front end, one behind a
// pending frame that waits for flow responses, and one rejected on an idle engine. The reads
// resume phase cycles after each START write.
task automatic front_memory(int pass);
  front_event event_check;
  logic [31:0] group[$];
  logic [31:0] all;
  logic [31:0] first_status;
  longint unsigned written;
  longint unsigned seen;
  longint unsigned released;
  group = '{DOF_FRAMES_STARTED_OFFSET, DOF_FRAMES_REJECTED_OFFSET};
  all   = FRONT_LOW_MASK | DOF_STATUS_NEXT_FRAME_MASK;
  front_begin_pass(pass, group);
  front_set(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  repeat (4) @(posedge clk);
  expect_tready_low = 1'b1;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;

  // frame 0 on an idle engine
  front_load(0, 0);
  scoreboard.expect_rows(-1, 0, test_case.width, test_case.height);
  front_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, front_phase, written);
  event_check = front_add(
      "START on an idle engine",
      all & ~DOF_STATUS_BUSY_MASK,
      front_status(
          0, 0, 0, 0, 0, 1, 0
      ),
      front_status(
          1, 1, 1, 0, 0, 0, 0)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 0, 1);
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 0);
  front_wait_status(DOF_STATUS_NEXT_FRAME_MASK, field(1, DOF_STATUS_NEXT_FRAME_SHIFT),
                    "frame 0 counted", seen);
  event_check.first = written + 1;
  event_check.last  = seen + 12;
  repeat (12) @(posedge clk);

  // frame 1 behind frame 0's front end
  front_load(1, 1);
  scoreboard.expect_rows(-1, 1, test_case.width, test_case.height);
  front_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, front_phase, written);
  event_check = front_add(
      "START behind a busy front end",
      DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_START_HELD_MASK |
                              DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_PENDING_MASK |
                              DOF_STATUS_DROPPING_MASK | DOF_STATUS_DRAINING_MASK,
      front_status(
          1, 0, 1, 0, 0, 1, 0
      ),
      front_status(
          2, 0, 1, 0, 0, 0, 0)
  );
  event_check.loosen(DOF_STATUS_FRONT_BUSY_MASK, 32'h0);
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 1, 2);
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 0);
  front_wait_status(DOF_STATUS_NEXT_FRAME_MASK, field(2, DOF_STATUS_NEXT_FRAME_SHIFT),
                    "frame 1 counted", seen);
  event_check.first = written + 1;
  event_check.last  = seen + 24;
  front_first_status(written, first_status);
  if ((first_status & (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK)) !=
      (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK)) begin
    events_fail($sformatf(
                "pass %0d: first STATUS 0x%08h after the START of frame 1, it did not wait behind a busy front end",
                pass,
                first_status
                ));
  end

  // frame 2 behind frame 1, which is pending while frame 0 waits for its flow responses
  front_wait_status(DOF_STATUS_PENDING_MASK, DOF_STATUS_PENDING_MASK, "frame 1 pending", seen);
  front_load(2, 2);
  scoreboard.expect_rows(-1, 2, test_case.width, test_case.height);
  front_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, front_phase, written);
  event_check = front_add(
      "START behind pending frame 1",
      DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_START_HELD_MASK |
                              DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_DROPPING_MASK |
                              DOF_STATUS_DRAINING_MASK | DOF_STATUS_REF_VALID_MASK,
      front_status(
          2, 0, 0, 0, 0, 1, 1
      ),
      front_status(
          3, 0, 1, 0, 0, 0, 1)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 2, 3);
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 0);
  event_check.first = written + 1;
  repeat (40) @(posedge clk);
  released = cycle;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  front_wait_status(DOF_STATUS_NEXT_FRAME_MASK, field(3, DOF_STATUS_NEXT_FRAME_SHIFT),
                    "frame 2 counted", seen);
  event_check.last = seen + 24;
  event_check = front_add(
      "the back end ends frame 0 and takes pending frame 1",
      DOF_STATUS_BACK_BUSY_MASK | DOF_STATUS_PENDING_MASK |
                              DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK,
      front_status(
          0, 1, 0, 1, 1, 0, 0
      ),
      front_status(
          0, 1, 0, 1, 0, 0, 0)
  );
  event_check.first = released;
  event_check.last = seen + 24;
  front_wait_idle("after frame 2");

  // rejected on an idle engine
  front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  front_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, front_phase, written);
  event_check = front_add(
      "START rejected on an idle engine",
      all & ~DOF_STATUS_BUSY_MASK,
      front_status(
          3, 0, 0, 0, 0, 1, 1
      ),
      front_status(
          3, 0, 0, 0, 0, 0, 0)
  );
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 3, 3);
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 1);
  front_wait_status(DOF_STATUS_START_HELD_MASK | DOF_STATUS_REF_VALID_MASK, 32'h0,
                    "rejected START consumed", seen);
  event_check.first = written + 1;
  event_check.last  = seen + 24;
  front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  repeat (16) @(posedge clk);

  front_end_pass();
  expect_tready_low = 1'b0;
  check_counters_all(3, 2, 0, 0, 0, 1, 1, $sformatf("after memory pass %0d", pass));
endtask

// With PRIOR_ENABLE set, frame 1 starts with a usable reference and sets the prior flag, and
// a stream start rejected on an idle front end then clears it with the reference flag.
task automatic front_prior(int pass);
  front_event event_check;
  logic [31:0] group[$];
  logic [31:0] all;
  int stream;
  int rejected;
  longint unsigned accepted;
  longint unsigned queued;
  group = '{DOF_FRAMES_REJECTED_OFFSET, DOF_FRAMES_STARTED_OFFSET};
  all   = FRONT_LOW_MASK | DOF_STATUS_NEXT_FRAME_MASK;
  front_begin_pass(pass, group);
  if (test_case.prior_enable == 0) begin
    fail($sformatf("status_front part=prior needs a case with prior_enable set, not %s", case_name
         ));
    finish_test();
  end
  void'(scoreboard.add_prior_map(layout));

  // frame 0 without a reference
  stream = queue_case_frame(0, 1);
  scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
  events_wait_stream();
  front_wait_idle("after frame 0");

  // frame 1 sets the prior flag
  front_align();
  stream = queue_case_frame(1, 1);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  event_check = front_add(
      "frame 1 starts with a reference and PRIOR_ENABLE",
      all,
      front_status(
          1, 0, 0, 0, 0, 0, 1
      ),
      front_status(
          2, 1, 1, 0, 0, 0, 1) | DOF_STATUS_PRIOR_VALID_MASK
  );
  event_check.loosen(32'h0, DOF_STATUS_BACK_BUSY_MASK);
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 1, 2);
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 0);
  event_check.need_earlier = 1'b1;
  front_wait_accept(stream, accepted);
  event_check.first = accepted - 16;
  event_check.last  = accepted + 12;
  events_wait_stream();
  front_wait_idle("after frame 1");

  // rejected with the front end idle
  front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  front_align();
  queued = cycle;
  rejected = front_queue_rejected(24, 64, 0);
  event_check = front_add(
      "start rejected with the prior flag set",
      all,
      front_status(
          2, 0, 0, 0, 0, 0, 1
      ) | DOF_STATUS_PRIOR_VALID_MASK,
      front_status(
          2, 0, 0, 0, 0, 0, 0, 1)
  );
  event_check.counter(DOF_FRAMES_REJECTED_OFFSET, 0, 1);
  event_check.counter(DOF_FRAMES_STARTED_OFFSET, 2, 2);
  event_check.need_earlier = 1'b1;
  front_wait_accept(rejected, accepted);
  event_check.first = queued;
  event_check.last  = accepted + 56;
  events_wait_stream();
  front_set(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  repeat (16) @(posedge clk);

  front_end_pass();
  check_counters_all(2, 1, 0, 0, 0, 1, 1, $sformatf("after prior pass %0d", pass));
endtask

// a memory-source frame in the source slot of its number, with SRC_BASE written between reads
task automatic front_load(int case_frame, int number);
  addr_t base;
  base = source_slot(number);
  front_set(DOF_SRC_BASE_LO_OFFSET, base[31:0]);
  front_set(DOF_SRC_BASE_HI_OFFSET, 32'(base[39:32]));
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(base + addr_t'(y) * addr_t'(layout.src_pitch) + addr_t'(2 * x),
                           test_case.frame[case_frame].pixels[y*test_case.width+x]);
    end
  end
endtask

task automatic front_first_status(longint unsigned later, output logic [31:0] status);
  status = '0;
  foreach (events_reads[index]) begin
    if (events_reads[index].cycle <= later) continue;
    if (events_reads[index].offset != DOF_STATUS_OFFSET[11:0]) continue;
    status = events_reads[index].data;
    return;
  end
endtask

task automatic test_status_front();
  int passes;
  void'($value$plusargs("part=%s", front_part));
  events_trace = $test$plusargs("events_trace");
  void'($value$plusargs("events_print=%d", events_print));
  row_irq = 4;
  setup_case();
  line_period = test_case.width + 32;
  passes = FRONT_PHASES;
  void'($value$plusargs("passes=%d", passes));
  for (int pass = 0; pass < passes; pass++) begin
    case (front_part)
      "take":   front_take(pass);
      "reject": front_reject(pass);
      "memory": front_memory(pass);
      "prior":  front_prior(pass);
      default: begin
        fail($sformatf("status_front has no part %s", front_part));
        finish_test();
      end
    endcase
  end
endtask
