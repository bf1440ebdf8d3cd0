// STATUS, counters, records and interrupts read back to back around every engine event

// Reads within this many cycles of an interrupt rise are held to the records of its event
localparam int EVENTS_WINDOW = 32;
localparam int EVENTS_PHASES = 8;

typedef struct {
  longint unsigned cycle;
  logic [11:0] offset;
  logic [31:0] data;
} events_read_t;

// one event, bound to the next rise of its interrupt output (0 frame, 1 row, 2 error)
typedef struct {
  string name;
  int source;
  bit bound;
  longint unsigned rise;
} events_check_t;

// a field of one register that must read value from rise + first to rise + last
typedef struct {
  int check;
  logic [11:0] offset;
  logic [31:0] mask;
  logic [31:0] value;
  int first;
  int last;
} events_entry_t;

// one allowed STATUS state of a sequence, fields outside mask are free
typedef struct {
  string name;
  logic [31:0] mask;
  logic [31:0] value;
} events_state_t;

events_read_t events_reads[$];
events_check_t events_checks[$];
events_entry_t events_entries[$];
int events_waiting[3][$];
longint unsigned events_row_rises[$];
logic [2:0] events_irq_before = '0;
bit events_logging = 1'b0;
bit events_trace = 1'b0;
bit events_polling = 1'b0;
logic [11:0] events_poll_list[$];
int events_failures = 0;
int events_print = 40;

always @(posedge clk) begin
  logic [2:0] irq_levels;
  int check;
  irq_levels = {irq_error, irq_row, irq_frame};
  if (events_logging && rst_n && presetn) begin
    if (psel && penable && pready === 1'b1 && !pwrite) begin
      events_reads.push_back('{cycle: cycle, offset: paddr, data: prdata});
      if (events_trace) begin
        $display("read %0d %s 0x%08h", cycle, events_register_name(paddr), prdata);
      end
    end
    if (events_trace && s_axis_tvalid && s_axis_tready && s_axis_tuser) begin
      $display("start beat %0d", cycle);
    end
    for (int source = 0; source < 3; source++) begin
      if (irq_levels[source] === 1'b1 && events_irq_before[source] !== 1'b1) begin
        if (source == 1) events_row_rises.push_back(cycle);
        if (events_trace) $display("rise %0d irq %0d", cycle, source);
        if (events_waiting[source].size() != 0) begin
          check = events_waiting[source].pop_front();
          events_checks[check].bound = 1'b1;
          events_checks[check].rise = cycle;
          $display("%s: interrupt rose at cycle %0d", events_checks[check].name, cycle);
        end
      end
    end
  end
  events_irq_before <= irq_levels;
end

function automatic void events_fail(string message);
  events_failures++;
  if (events_failures <= events_print) fail(message);
  else if (events_failures == events_print + 1) begin
    fail("further status event failures are counted, not printed");
  end else errors++;
endfunction

function automatic string events_register_name(logic [11:0] offset);
  case (32'(offset))
    DOF_STATUS_OFFSET: return "STATUS";
    DOF_ROW_PROGRESS_OFFSET: return "ROW_PROGRESS";
    DOF_LAST_FRAME_OFFSET: return "LAST_FRAME";
    DOF_VALID_COUNT_OFFSET: return "VALID_COUNT";
    DOF_STATS_FRAME_OFFSET: return "STATS_FRAME";
    DOF_FRAMES_STARTED_OFFSET: return "FRAMES_STARTED";
    DOF_FRAMES_COMPLETE_OFFSET: return "FRAMES_COMPLETE";
    DOF_FRAMES_TRUNCATED_OFFSET: return "FRAMES_TRUNCATED";
    DOF_FRAMES_ABORTED_OFFSET: return "FRAMES_ABORTED";
    DOF_FRAMES_DROPPED_OFFSET: return "FRAMES_DROPPED";
    DOF_FRAMES_NO_REF_OFFSET: return "FRAMES_NO_REF";
    DOF_FRAMES_REJECTED_OFFSET: return "FRAMES_REJECTED";
    DOF_AXI_ERR_INFO_OFFSET: return "AXI_ERR_INFO";
    DOF_AXI_ERR_ADDR_LO_OFFSET: return "AXI_ERR_ADDR_LO";
    DOF_INT_STATUS_OFFSET: return "INT_STATUS";
    DOF_TILE_MEAN_OFFSET(0): return "TILE_MEAN(0)";
    default: return $sformatf("0x%03h", offset);
  endcase
endfunction

// event records
function automatic int events_expect(string name, int source);
  events_checks.push_back('{name: name, source: source, bound: 1'b0, rise: 0});
  events_waiting[source].push_back(events_checks.size() - 1);
  return events_checks.size() - 1;
endfunction

function automatic void events_hold(int check, logic [31:0] offset, logic [31:0] mask,
                                    logic [31:0] value, int first, int last);
  events_entries.push_back('{check: check, offset: offset[11:0], mask: mask,
                           value: value & mask, first: first, last: last});
endfunction

// A record of the event changes from before to after in the cycle of INT_STATUS, so a read
// that completes at the rise of the output minus one already shows it.
function automatic void events_change(int check, logic [31:0] offset, logic [31:0] mask,
                                      logic [31:0] earlier, logic [31:0] later, int delay = 0);
  events_hold(check, offset, mask, earlier, -EVENTS_WINDOW, delay - 2);
  events_hold(check, offset, mask, later, delay - 1, EVENTS_WINDOW);
endfunction

// engine state that changes in the cycle of the event or earlier
function automatic void events_done(int check, logic [31:0] offset, logic [31:0] mask,
                                    logic [31:0] value, int delay = 0);
  events_hold(check, offset, mask, value, delay - 1, EVENTS_WINDOW);
endfunction

function automatic void events_steady(int check, logic [31:0] offset, logic [31:0] mask,
                                      logic [31:0] value);
  events_hold(check, offset, mask, value, -EVENTS_WINDOW, EVENTS_WINDOW);
endfunction

// STATUS states
localparam int EVENTS_FREE = -1;

function automatic events_state_t events_state(string name, int next, int front, int back,
                                               int pending, int busy, int reference,
                                               int draining = 0);
  events_state_t state;
  int bits[7];
  logic [31:0] masks[7];
  state.name  = name;
  state.mask  = DOF_STATUS_START_HELD_MASK | DOF_STATUS_PRIOR_VALID_MASK;
  state.value = '0;
  if (next != EVENTS_FREE) begin
    state.mask |= DOF_STATUS_NEXT_FRAME_MASK;
    state.value |= field(next, DOF_STATUS_NEXT_FRAME_SHIFT);
  end
  bits = '{front, back, pending, busy, reference, draining, 0};
  masks = '{
      DOF_STATUS_FRONT_BUSY_MASK,
      DOF_STATUS_BACK_BUSY_MASK,
      DOF_STATUS_PENDING_MASK,
      DOF_STATUS_BUSY_MASK,
      DOF_STATUS_REF_VALID_MASK,
      DOF_STATUS_DRAINING_MASK,
      32'h0
  };
  for (int index = 0; index < 6; index++) begin
    if (bits[index] == EVENTS_FREE) continue;
    state.mask |= masks[index];
    if (bits[index] != 0) state.value |= masks[index];
  end
  return state;
endfunction

// Every STATUS read from first to last must match a state of the list at or after the state
// of the read before it.
function automatic void events_sequence(string part, events_state_t states[$],
                                        longint unsigned first, longint unsigned last);
  int current;
  int found;
  int reads;
  current = 0;
  reads   = 0;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_STATUS_OFFSET[11:0]) continue;
    if (events_reads[index].cycle < first || events_reads[index].cycle > last) continue;
    reads++;
    found = -1;
    for (int state = current; state < states.size(); state++) begin
      if ((events_reads[index].data & states[state].mask) == states[state].value) begin
        found = state;
        break;
      end
    end
    if (found < 0) begin
      events_fail($sformatf(
                  "%s: STATUS 0x%08h read at cycle %0d is no state at or after \"%s\"",
                  part,
                  events_reads[index].data,
                  events_reads[index].cycle,
                  states[current].name
                  ));
    end else begin
      current = found;
    end
  end
  $display("%s: %0d STATUS reads from cycle %0d to %0d, last state \"%s\"", part, reads, first,
           last, states[current].name);
endfunction

// rules that hold in every read
function automatic void events_check_status(events_read_t read);
  logic [31:0] data;
  data = read.data;
  if (!data[DOF_STATUS_BUSY_SHIFT] &&
      (data & (DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK | DOF_STATUS_PENDING_MASK |
               DOF_STATUS_DRAINING_MASK)) != 0) begin
    events_fail(
        $sformatf(
        "STATUS 0x%08h at cycle %0d: BUSY clear with a frame or a drain shown", data, read.cycle));
  end
  if (data[DOF_STATUS_PENDING_SHIFT] && !data[DOF_STATUS_BACK_BUSY_SHIFT]) begin
    events_fail($sformatf(
                "STATUS 0x%08h at cycle %0d: PENDING with the back end free", data, read.cycle));
  end
  if (data[DOF_STATUS_DRAINING_SHIFT] &&
      (data & (DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK)) != 0) begin
    events_fail(
        $sformatf(
        "STATUS 0x%08h at cycle %0d: DRAINING with a reference or prior flag", data, read.cycle));
  end
endfunction

function automatic bit events_newer(logic [15:0] later, logic [15:0] earlier);
  logic [15:0] step;
  step = later - earlier;
  return step < 16'd64;
endfunction

// NEXT_FRAME, FRAMES_STARTED and LAST_FRAME against each other in read order
function automatic void events_check_order(longint unsigned first, longint unsigned last);
  bit next_seen;
  bit started_seen;
  bit last_seen;
  logic [15:0] next_frame;
  logic [15:0] started;
  logic [31:0] last_frame;
  longint unsigned next_cycle;
  longint unsigned started_cycle;
  longint unsigned last_cycle;
  bit idle;
  logic [15:0] value;
  next_seen = 1'b0;
  started_seen = 1'b0;
  last_seen = 1'b0;
  idle = 1'b0;
  foreach (events_reads[index]) begin
    if (events_reads[index].cycle < first || events_reads[index].cycle > last) continue;
    case (32'(events_reads[index].offset))
      DOF_STATUS_OFFSET: begin
        events_check_status(events_reads[index]);
        value = events_reads[index].data[31:16];
        if (started_seen && !events_newer(value, started)) begin
          events_fail($sformatf(
                      "NEXT_FRAME %0d at cycle %0d after FRAMES_STARTED read %0d at cycle %0d",
                      value,
                      events_reads[index].cycle,
                      started,
                      started_cycle
                      ));
        end
        if (last_seen && last_frame[2:0] != 3'd0 && value == last_frame[31:16] + 16'd1 &&
            (events_reads[index].data & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) != 0)
          begin
          events_fail($sformatf(
                      "STATUS 0x%08h at cycle %0d shows a frame in flight, but LAST_FRAME 0x%08h at cycle %0d recorded the newest frame",
                      events_reads[index].data,
                      events_reads[index].cycle,
                      last_frame,
                      last_cycle
                      ));
        end
        next_seen = 1'b1;
        next_frame = value;
        next_cycle = events_reads[index].cycle;
        idle = !events_reads[index].data[DOF_STATUS_BUSY_SHIFT];
      end
      DOF_FRAMES_STARTED_OFFSET: begin
        value = events_reads[index].data[15:0];
        if (next_seen && !events_newer(value, next_frame)) begin
          events_fail($sformatf(
                      "FRAMES_STARTED %0d at cycle %0d after NEXT_FRAME read %0d at cycle %0d",
                      value,
                      events_reads[index].cycle,
                      next_frame,
                      next_cycle
                      ));
        end
        started_seen = 1'b1;
        started = value;
        started_cycle = events_reads[index].cycle;
      end
      DOF_LAST_FRAME_OFFSET: begin
        if (next_seen && idle && next_frame != 0 &&
            (events_reads[index].data[2:0] == 3'd0 ||
             !events_newer(
                events_reads[index].data[31:16], next_frame - 16'd1
            ))) begin
          events_fail($sformatf(
                      "LAST_FRAME 0x%08h at cycle %0d, but STATUS at cycle %0d was idle with NEXT_FRAME %0d",
                      events_reads[index].data,
                      events_reads[index].cycle,
                      next_cycle,
                      next_frame
                      ));
        end
        last_seen  = 1'b1;
        last_frame = events_reads[index].data;
        last_cycle = events_reads[index].cycle;
      end
      default: ;
    endcase
  end
endfunction

// rows of a frame whose last write response was accepted before a cycle
function automatic int events_rows_done(int number, longint unsigned limit);
  int count;
  for (int index = scoreboard.finished.size() - 1; index >= 0; index--) begin
    if (scoreboard.finished[index].number != number) continue;
    count = 0;
    foreach (scoreboard.finished[index].done[row]) begin
      if (scoreboard.finished[index].done[row] < limit) count++;
    end
    return count;
  end
  if (scoreboard.row_frames.size() != 0 && scoreboard.row_frames[0].number == number) begin
    count = 0;
    foreach (scoreboard.row_done[row]) if (scoreboard.row_done[row] < limit) count++;
    return count;
  end
  return 0;
endfunction

// ROW_PROGRESS never runs ahead of the write responses and never goes back, and a rise of
// irq_row is explained by the rows of a later read
function automatic void events_check_rows(longint unsigned first, longint unsigned last,
                                          int interval);
  bit seen;
  logic [31:0] previous;
  logic [31:0] data;
  int done;
  int need;
  longint unsigned cycle_read;
  seen = 1'b0;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
    cycle_read = events_reads[index].cycle;
    if (cycle_read < first || cycle_read > last) continue;
    data = events_reads[index].data;
    done = events_rows_done(int'(data[31:16]), cycle_read);
    if (int'(data[11:0]) > done) begin
      events_fail($sformatf(
                  "ROW_PROGRESS 0x%08h at cycle %0d: %0d rows of frame %0d have completed",
                  data,
                  cycle_read,
                  done,
                  data[31:16]
                  ));
    end
    if (seen && ((data[31:16] == previous[31:16] && data[11:0] < previous[11:0]) || !events_newer(
            data[31:16], previous[31:16]
        ))) begin
      events_fail($sformatf(
                  "ROW_PROGRESS 0x%08h at cycle %0d after 0x%08h", data, cycle_read, previous));
    end
    seen = 1'b1;
    previous = data;
  end
  if (interval == 0) return;
  foreach (events_row_rises[rise_index]) begin
    longint unsigned rise;
    rise = events_row_rises[rise_index];
    if (rise < first || rise > last) continue;
    seen = 1'b0;
    foreach (events_reads[index]) begin
      if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
      if (events_reads[index].cycle + 2 > rise) break;
      seen = 1'b1;
      previous = events_reads[index].data;
    end
    if (!seen) continue;
    need = (int'(previous[11:0]) + interval - 1) / interval * interval;
    if (need < interval) need = interval;
    foreach (events_reads[index]) begin
      if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
      if (events_reads[index].cycle + 1 < rise) continue;
      if (events_reads[index].cycle > rise + EVENTS_WINDOW) break;
      data = events_reads[index].data;
      if (data[31:16] == previous[31:16] && int'(data[11:0]) < need) begin
        events_fail($sformatf(
                    "irq_row rose at cycle %0d, but ROW_PROGRESS reads 0x%08h at cycle %0d (0x%08h before)",
                    rise,
                    data,
                    events_reads[index].cycle,
                    previous
                    ));
      end
    end
  end
endfunction

// every bound event against the reads near its rise
function automatic void events_check_records();
  events_entry_t entry;
  longint offset;
  int reads;
  foreach (events_checks[check]) begin
    if (!events_checks[check].bound) begin
      events_fail($sformatf("%s: its interrupt never rose", events_checks[check].name));
    end
  end
  foreach (events_entries[entry_index]) begin
    entry = events_entries[entry_index];
    if (!events_checks[entry.check].bound) continue;
    reads = 0;
    foreach (events_reads[index]) begin
      if (events_reads[index].offset != entry.offset) continue;
      offset = longint'(events_reads[index].cycle) - longint'(events_checks[entry.check].rise);
      if (offset < entry.first || offset > entry.last) continue;
      reads++;
      if ((events_reads[index].data & entry.mask) !== entry.value) begin
        events_fail($sformatf(
                    "%s: %s reads 0x%08h at cycle %0d (%0d from the rise), expected 0x%08h under mask 0x%08h",
                    events_checks[entry.check].name,
                    events_register_name(
                        entry.offset
                    ),
                    events_reads[index].data,
                    events_reads[index].cycle,
                    offset,
                    entry.value,
                    entry.mask
                    ));
      end
    end
  end
endfunction

// polling
task automatic events_poll(int delay);
  logic [31:0] data;
  logic error;
  int index;
  index = 0;
  @(negedge clk);
  repeat (delay) @(negedge clk);
  while (events_polling) begin
    u_apb.access(events_poll_list[index], 1'b0, '0, 4'h0, 1'b1, data, error);
    if (error) events_fail($sformatf("read of 0x%03h returned pslverr", events_poll_list[index]));
    index = (index + 1) % events_poll_list.size();
  end
endtask

// STATUS and three registers of one group, so that each is read every eight cycles
task automatic events_start_poll(logic [31:0] group[$], int delay);
  events_poll_list.delete();
  foreach (group[index]) begin
    events_poll_list.push_back(DOF_STATUS_OFFSET[11:0]);
    events_poll_list.push_back(group[index][11:0]);
  end
  events_polling = 1'b1;
  fork
    events_poll(delay);
  join_none
endtask

task automatic events_stop_poll();
  events_polling = 1'b0;
  repeat (4) @(posedge clk);
endtask

// waits for the rise of an event and its window, then clears its status bits
task automatic events_wait(int check, logic [31:0] clear, longint unsigned limit = 60000);
  longint unsigned deadline;
  deadline = cycle + limit;
  while (!events_checks[check].bound && cycle < deadline) @(posedge clk);
  if (!events_checks[check].bound) begin
    events_fail($sformatf("%s: no interrupt within %0d cycles", events_checks[check].name, limit));
    finish_test();
  end
  while (cycle < events_checks[check].rise + EVENTS_WINDOW + 4) @(posedge clk);
  if (clear != 0) reg_write(DOF_INT_STATUS_OFFSET, clear);
endtask

task automatic events_wait_stream();
  while (u_stream.busy()) @(posedge clk);
  repeat (8) @(posedge clk);
endtask

task automatic events_wait_idle(string what);
  logic [31:0] status;
  longint unsigned deadline;
  deadline = cycle + 60000;
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > deadline) begin
      events_fail($sformatf("%s: STATUS 0x%08h still busy", what, status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
endtask

function automatic logic [31:0] events_stats(int case_frame, int index);
  return test_case.frame[case_frame].stats[index];
endfunction

// a new pass from reset, with a fresh row scoreboard and a fixed memory latency
task automatic events_begin_pass(int pass);
  events_reads.delete();
  events_checks.delete();
  events_entries.delete();
  events_row_rises.delete();
  for (int source = 0; source < 3; source++) events_waiting[source].delete();
  u_apb.gap_percent = 0;
  u_dram.latency_min = 40;
  u_dram.latency_max = 40;
  u_dram.ready_percent = 100;
  u_dram.gap_percent = 0;
  u_dram.reorder = 1'b0;
  foreach (u_dram.hold[index]) u_dram.hold[index] = 1'b0;
  u_dram.error_addr_armed = 1'b0;
  reset_all();
  u_dram.memory.clear_log();
  scoreboard = new(u_dram.memory, layout);
  scoreboard.row_interval = row_irq;
  rows_paused = 1'b0;
  error_response_seen = 1'b0;
  program_registers(1'b0);
  check_irq_outputs = 1'b1;
  events_logging = 1'b1;
  $display("pass %0d from cycle %0d", pass, cycle);
endtask

task automatic events_end_pass(string part, events_state_t states[$], longint unsigned first,
                               longint unsigned rows_until);
  events_stop_poll();
  events_logging = 1'b0;
  check_irq_outputs = 1'b0;
  events_sequence(part, states, first, cycle);
  events_check_order(first, cycle);
  events_check_rows(first, rows_until, row_irq);
  events_check_records();
  $display("%s: %0d reads checked against %0d events", part, events_reads.size(),
           events_checks.size());
endtask

// Frames 0 and 1 end alone. Frame 2 is held in the back end by its flow responses, frame 3
// ends its input behind it and is dropped by frame 4's start, and frame 4 waits until the
// responses are let go.
task automatic events_frames(int pass, logic [31:0] group[$]);
  events_state_t states[$];
  int check;
  int stream;
  longint unsigned first;
  longint unsigned release_cycle;
  events_begin_pass(pass);
  first = cycle;
  events_start_poll(group, pass % EVENTS_PHASES);

  states.push_back(events_state("idle", 0, 0, 0, 0, 0, 0));
  for (int number = 0; number < 2; number++) begin
    states.push_back(events_state(
                     $sformatf("frame %0d in the front end", number), number + 1, 1, 0, 0, 1, number
                     ));
    states.push_back(events_state(
                     $sformatf("frame %0d in both ends", number), number + 1, 1, 1, 0, 1, number));
    states.push_back(events_state(
                     $sformatf("frame %0d in the back end", number), number + 1, 0, 1, 0, 1, 1));
    states.push_back(events_state(
                     $sformatf("idle after frame %0d", number), number + 1, 0, 0, 0, 0, 1));
  end
  states.push_back(events_state("frame 2 in the front end", 3, 1, 0, 0, 1, 1));
  states.push_back(events_state("frame 2 in both ends", 3, 1, 1, 0, 1, 1));
  states.push_back(events_state("frame 2 in the back end", 3, 0, 1, 0, 1, 1));
  states.push_back(events_state("frame 3 in the front end", 4, 1, 1, 0, 1, 1));
  states.push_back(events_state("frame 3 pending", 4, 0, 1, 1, 1, 1));
  states.push_back(events_state("frame 4 in the front end, frame 3 dropped", 5, 1, 1, 0, 1, 0));
  states.push_back(events_state("frame 4 pending", 5, 0, 1, 1, 1, 1));
  states.push_back(events_state("frame 4 in the back end", 5, 0, 1, 0, 1, 1));
  states.push_back(events_state("idle after frame 4", 5, 0, 0, 0, 0, 1));

  // frame 0 without a reference
  check = events_expect("frame 0 ends without a reference", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, 32'h0, record(0, DOF_OUTCOME_NO_REFERENCE));
  events_change(check, DOF_FRAMES_NO_REF_OFFSET, '1, 0, 1);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, 32'h0, DOF_STATS_FRAME_VALID_MASK);
  events_steady(check, DOF_FRAMES_STARTED_OFFSET, '1, 1);
  events_steady(check, DOF_VALID_COUNT_OFFSET, '1, 0);
  events_done(check, DOF_ROW_PROGRESS_OFFSET, '1, test_case.height);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff, DOF_STATUS_REF_VALID_MASK);
  stream = queue_case_frame(0, 2);
  scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);

  // frame 1 against it
  check = events_expect("frame 1 ends complete", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(0, DOF_OUTCOME_NO_REFERENCE), record(
                1, DOF_OUTCOME_COMPLETE));
  events_change(check, DOF_FRAMES_COMPLETE_OFFSET, '1, 0, 1);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK,
                DOF_STATS_FRAME_VALID_MASK | 1);
  events_change(check, DOF_VALID_COUNT_OFFSET, '1, 0, events_stats(1, 0));
  events_change(check, DOF_TILE_MEAN_OFFSET(0), '1, 0, events_stats(1, 1));
  events_steady(check, DOF_FRAMES_NO_REF_OFFSET, '1, 1);
  events_done(check, DOF_ROW_PROGRESS_OFFSET, '1, field(1, DOF_ROW_PROGRESS_FRAME_SHIFT
              ) | test_case.height);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff, DOF_STATUS_REF_VALID_MASK);
  stream = queue_case_frame(1, 2);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);

  // frame 2 held in the back end, frame 3 pending and dropped by frame 4
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
  check = events_expect("frame 3 dropped by frame 4", 2);
  events_change(check, DOF_FRAMES_DROPPED_OFFSET, '1, 0, 1);
  events_change(check, DOF_FRAMES_STARTED_OFFSET, '1, 4, 5);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(1, DOF_OUTCOME_COMPLETE), record(
                3, DOF_OUTCOME_DROPPED));
  events_steady(check, DOF_FRAMES_COMPLETE_OFFSET, '1, 1);
  events_steady(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 1);
  events_done(check, DOF_STATUS_OFFSET,
              DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_PENDING_MASK | DOF_STATUS_REF_VALID_MASK,
              field(5, DOF_STATUS_NEXT_FRAME_SHIFT));
  stream = queue_case_frame(2, 2);
  scoreboard.expect_rows(stream, 2, test_case.width, test_case.height);
  void'(queue_case_frame(3, 1));
  stream = queue_case_frame(4, 3);
  scoreboard.expect_rows(stream, 4, test_case.width, test_case.height);
  events_wait(check, DOF_INT_DROPPED_MASK);
  events_wait_stream();
  repeat (4 * line_period) @(posedge clk);

  check = events_expect("frame 2 ends complete behind the drop", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(3, DOF_OUTCOME_DROPPED), record(
                2, DOF_OUTCOME_COMPLETE));
  events_change(check, DOF_FRAMES_COMPLETE_OFFSET, '1, 1, 2);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 1,
                DOF_STATS_FRAME_VALID_MASK | 2);
  events_change(check, DOF_VALID_COUNT_OFFSET, '1, events_stats(1, 0), events_stats(2, 0));
  events_change(check, DOF_TILE_MEAN_OFFSET(0), '1, events_stats(1, 1), events_stats(2, 1));
  events_steady(check, DOF_FRAMES_DROPPED_OFFSET, '1, 1);
  events_steady(check, DOF_FRAMES_STARTED_OFFSET, '1, 5);
  release_cycle = cycle;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);

  check = events_expect("frame 4 ends without a reference", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(2, DOF_OUTCOME_COMPLETE), record(
                4, DOF_OUTCOME_NO_REFERENCE));
  events_change(check, DOF_FRAMES_NO_REF_OFFSET, '1, 1, 2);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 2,
                DOF_STATS_FRAME_VALID_MASK | 4);
  events_change(check, DOF_VALID_COUNT_OFFSET, '1, events_stats(2, 0), 0);
  events_change(check, DOF_TILE_MEAN_OFFSET(0), '1, events_stats(2, 1), 0);
  events_steady(check, DOF_FRAMES_COMPLETE_OFFSET, '1, 2);
  events_done(check, DOF_ROW_PROGRESS_OFFSET, '1, field(4, DOF_ROW_PROGRESS_FRAME_SHIFT
              ) | test_case.height);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff, DOF_STATUS_REF_VALID_MASK);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
  events_wait_idle("after frame 4");

  events_end_pass($sformatf("frames pass %0d", pass), states, first, cycle);
  check_counters_all(5, 2, 0, 0, 1, 2, 0, $sformatf("after frames pass %0d", pass));
  check_error_bits(0, $sformatf("after frames pass %0d", pass));
  $display("frames pass %0d: flow responses let go at cycle %0d", pass, release_cycle);
endtask

// Frame 0 alone, frame 1 cut by frame 2, a rejected start, frames 3 and 4 aborted together
// while frame 3's flow responses are held, and frame 5 aborted by an SLVERR on its first
// pyramid write.
task automatic events_errors(int pass, logic [31:0] group[$]);
  events_state_t states[$];
  faults_t faults;
  int check;
  int stream;
  longint unsigned first;
  longint unsigned rows_until;
  addr_t error_addr;
  logic [31:0] error_info;
  int aborted;
  events_begin_pass(pass);
  first = cycle;
  events_start_poll(group, pass % EVENTS_PHASES);

  states.push_back(events_state("idle", 0, 0, 0, 0, 0, 0));
  states.push_back(events_state("frame 0 in the front end", 1, 1, EVENTS_FREE, 0, 1, 0));
  states.push_back(events_state("frame 0 in the back end", 1, 0, 1, 0, 1, 1));
  states.push_back(events_state("idle after frame 0", 1, 0, 0, 0, 0, 1));
  states.push_back(events_state("frame 1 in the front end", 2, 1, EVENTS_FREE, 0, 1, 1));
  states.push_back(events_state("frame 1 cut", 2, EVENTS_FREE, 1, 0, 1, 0));
  states.push_back(events_state("frame 2 in the front end", 3, 1, EVENTS_FREE, 0, 1, 0));
  states.push_back(events_state("frame 2 pending", 3, 0, 1, 1, 1, 1));
  states.push_back(events_state("frame 2 in the back end", 3, 0, 1, 0, 1, 1));
  states.push_back(events_state("idle after frame 2", 3, 0, 0, 0, 0, 1));
  states.push_back(events_state("start rejected", 3, 0, 0, 0, 0, 0));
  states.push_back(events_state("frame 3 in the front end", 4, 1, EVENTS_FREE, 0, 1, 0));
  states.push_back(events_state("frame 3 in the back end", 4, 0, 1, 0, 1, 1));
  states.push_back(events_state("frame 4 in the front end", 5, 1, 1, 0, 1, 1));
  states.push_back(events_state(
                   "drain of frames 3 and 4", 5, EVENTS_FREE, EVENTS_FREE, EVENTS_FREE, 1, 0, 1));
  states.push_back(events_state("drain ended", 5, 0, 0, 0, EVENTS_FREE, 0));
  states.push_back(events_state("idle after the abort", 5, 0, 0, 0, 0, 0));
  states.push_back(events_state("frame 5 in the front end", 6, 1, EVENTS_FREE, 0, 1, 0));
  states.push_back(events_state(
                   "frame 5 in both ends, error taken",
                   6,
                   EVENTS_FREE,
                   EVENTS_FREE,
                   EVENTS_FREE,
                   1,
                   0,
                   EVENTS_FREE
                   ));
  states.push_back(events_state("idle after the error", 6, 0, 0, 0, 0, 0));

  check = events_expect("frame 0 ends without a reference", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, 32'h0, record(0, DOF_OUTCOME_NO_REFERENCE));
  events_change(check, DOF_FRAMES_NO_REF_OFFSET, '1, 0, 1);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, 32'h0, DOF_STATS_FRAME_VALID_MASK);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff, DOF_STATUS_REF_VALID_MASK);
  stream = queue_case_frame(0, 2);
  scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);

  // frame 1 cut after three rows and five pixels by frame 2
  check = events_expect("frame 1 truncated by frame 2", 2);
  events_done(check, DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK | DOF_STATUS_DRAINING_MASK, 0);
  faults = clean();
  faults.cut_rows = 3;
  faults.cut_pixels = 5;
  stream = queue_stream(test_case, 1, 2, faults);
  scoreboard.expect_rows(stream, 1, test_case.width, 4);
  stream = queue_stream(test_case, 2, 0, clean());
  scoreboard.expect_rows(stream, 2, test_case.width, test_case.height);
  events_wait(check, DOF_INT_TRUNCATED_MASK);

  check = events_expect("frame 1 ends truncated", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(0, DOF_OUTCOME_NO_REFERENCE), record(
                1, DOF_OUTCOME_TRUNCATED));
  events_change(check, DOF_FRAMES_TRUNCATED_OFFSET, '1, 0, 1);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK,
                DOF_STATS_FRAME_VALID_MASK | 1);
  events_steady(check, DOF_FRAMES_NO_REF_OFFSET, '1, 1);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);

  check = events_expect("frame 2 ends without a reference", 0);
  events_change(check, DOF_LAST_FRAME_OFFSET, '1, record(1, DOF_OUTCOME_TRUNCATED), record(
                2, DOF_OUTCOME_NO_REFERENCE));
  events_change(check, DOF_FRAMES_NO_REF_OFFSET, '1, 1, 2);
  events_change(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 1,
                DOF_STATS_FRAME_VALID_MASK | 2);
  events_done(check, DOF_VALID_COUNT_OFFSET, '1, 0);
  events_done(check, DOF_TILE_MEAN_OFFSET(0), '1, 0);
  events_steady(check, DOF_FRAMES_TRUNCATED_OFFSET, '1, 1);
  events_done(check, DOF_ROW_PROGRESS_OFFSET, '1, field(2, DOF_ROW_PROGRESS_FRAME_SHIFT
              ) | test_case.height);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff, DOF_STATUS_REF_VALID_MASK);
  events_wait(check, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
  events_wait_idle("after frame 2");
  rows_until = cycle;
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);

  // a start rejected for LEVELS 0
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  check = events_expect("start rejected", 2);
  events_change(check, DOF_FRAMES_REJECTED_OFFSET, '1, 0, 1);
  events_steady(check, DOF_FRAMES_STARTED_OFFSET, '1, 3);
  events_steady(check, DOF_LAST_FRAME_OFFSET, '1, record(2, DOF_OUTCOME_NO_REFERENCE));
  events_done(check, DOF_STATUS_OFFSET,
              DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_REF_VALID_MASK | DOF_STATUS_BUSY_MASK |
                  DOF_STATUS_FRONT_BUSY_MASK,
              field(3, DOF_STATUS_NEXT_FRAME_SHIFT));
  void'(queue_case_frame(3, 2));
  events_wait(check, 0);
  events_wait_stream();
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);

  // frames 3 and 4 aborted together, with frame 3's flow responses held through the ABORT
  rows_paused = 1'b1;
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
  stream = queue_case_frame(4, 2);
  stream = queue_case_frame(5, 1);
  wait_row_accepted(stream, 2);
  check = events_expect("frames 3 and 4 aborted", 0);
  events_hold(check, DOF_LAST_FRAME_OFFSET, '1, record(2, DOF_OUTCOME_NO_REFERENCE), -EVENTS_WINDOW,
              -2);
  events_hold(check, DOF_LAST_FRAME_OFFSET, '1, record(3, DOF_OUTCOME_ABORTED), -1, -1);
  events_hold(check, DOF_LAST_FRAME_OFFSET, '1, record(4, DOF_OUTCOME_ABORTED), 0, EVENTS_WINDOW);
  events_hold(check, DOF_FRAMES_ABORTED_OFFSET, '1, 0, -EVENTS_WINDOW, -2);
  events_hold(check, DOF_FRAMES_ABORTED_OFFSET, '1, 1, -1, -1);
  events_hold(check, DOF_FRAMES_ABORTED_OFFSET, '1, 2, 0, EVENTS_WINDOW);
  events_steady(check, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 2);
  events_steady(check, DOF_FRAMES_STARTED_OFFSET, '1, 5);
  events_done(check, DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK, 0);
  events_done(check, DOF_STATUS_OFFSET, 32'h0000_00ff & ~DOF_STATUS_DROPPING_MASK, 0, 1);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  $display("ABORT done at cycle %0d", u_apb.done_cycle);
  events_wait_stream();
  u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b0;
  events_wait(check, DOF_INT_ALL_MASK);
  events_wait_idle("after the abort");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);

  // frame 5 and an SLVERR on its first pyramid write
  error_addr = layout.pyr_addr(1, 0, 0, 0);
  error_info = DOF_AXI_ERR_INFO_VALID_MASK |
      field(DOF_AXI_ID_PYRAMID, DOF_AXI_ERR_INFO_CLIENT_SHIFT) |
      field(2, DOF_AXI_ERR_INFO_RESP_SHIFT) | field(1, DOF_AXI_ERR_INFO_COUNT_SHIFT);
  u_dram.error_addr = error_addr;
  u_dram.error_id = int'(DOF_AXI_ID_PYRAMID);
  u_dram.error_resp = 2'b10;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  check = events_expect("SLVERR on frame 5", 2);
  events_change(check, DOF_AXI_ERR_INFO_OFFSET, '1, 0, error_info);
  events_change(check, DOF_AXI_ERR_ADDR_LO_OFFSET, '1, 0, error_addr[31:0]);
  events_done(check, DOF_STATUS_OFFSET, DOF_STATUS_REF_VALID_MASK, 0);
  aborted = events_expect("frame 5 aborted by the error", 0);
  events_change(aborted, DOF_LAST_FRAME_OFFSET, '1, record(4, DOF_OUTCOME_ABORTED), record(
                5, DOF_OUTCOME_ABORTED));
  events_change(aborted, DOF_FRAMES_ABORTED_OFFSET, '1, 2, 3);
  events_steady(aborted, DOF_STATS_FRAME_OFFSET, '1, DOF_STATS_FRAME_VALID_MASK | 2);
  events_done(aborted, DOF_AXI_ERR_INFO_OFFSET, '1, error_info);
  events_done(aborted, DOF_STATUS_OFFSET, DOF_STATUS_DRAINING_MASK | DOF_STATUS_REF_VALID_MASK, 0);
  void'(queue_case_frame(6, 2));
  events_wait(check, 0);
  events_wait(aborted, DOF_INT_ALL_MASK);
  events_wait_stream();
  events_wait_idle("after the error");
  u_dram.error_id = -1;

  events_end_pass($sformatf("errors pass %0d", pass), states, first, rows_until);
  check_counters_all(6, 0, 1, 3, 0, 2, 1, $sformatf("after errors pass %0d", pass));
endtask

// the three registers read beside STATUS in one pass
function automatic void events_group(string part, int index, ref logic [31:0] group[$]);
  group.delete();
  if (part == "frames") begin
    case (index % 3)
      0: group = '{DOF_LAST_FRAME_OFFSET, DOF_FRAMES_STARTED_OFFSET, DOF_ROW_PROGRESS_OFFSET};
      1: group = '{DOF_STATS_FRAME_OFFSET, DOF_VALID_COUNT_OFFSET, DOF_TILE_MEAN_OFFSET(0)};
      default:
      group = '{DOF_FRAMES_COMPLETE_OFFSET, DOF_FRAMES_NO_REF_OFFSET, DOF_FRAMES_DROPPED_OFFSET};
    endcase
  end else begin
    case (index % 4)
      0: group = '{DOF_LAST_FRAME_OFFSET, DOF_FRAMES_STARTED_OFFSET, DOF_ROW_PROGRESS_OFFSET};
      1: group = '{DOF_STATS_FRAME_OFFSET, DOF_FRAMES_TRUNCATED_OFFSET, DOF_FRAMES_NO_REF_OFFSET};
      2: group = '{DOF_FRAMES_ABORTED_OFFSET, DOF_FRAMES_REJECTED_OFFSET, DOF_AXI_ERR_INFO_OFFSET};
      default: group = '{DOF_AXI_ERR_ADDR_LO_OFFSET, DOF_VALID_COUNT_OFFSET, DOF_INT_STATUS_OFFSET};
    endcase
  end
endfunction

// Each pass starts the reads one cycle later, so that over EVENTS_PHASES passes every register
// of a group is read at every offset of its eight-cycle round.
task automatic test_status_events();
  string part;
  int passes;
  logic [31:0] group[$];
  part = "frames";
  void'($value$plusargs("part=%s", part));
  events_trace = $test$plusargs("events_trace");
  void'($value$plusargs("events_print=%d", events_print));
  row_irq = 4;
  setup_case();
  line_period = test_case.width + 32;
  passes = EVENTS_PHASES * ((part == "frames") ? 3 : 4);
  void'($value$plusargs("passes=%d", passes));
  for (int pass = 0; pass < passes; pass++) begin
    events_group(part, pass / EVENTS_PHASES, group);
    if (part == "frames") events_frames(pass, group);
    else events_errors(pass, group);
  end
endtask
