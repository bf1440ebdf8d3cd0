// STATUS read back to back around an ABORT, an AXI error, ENABLE cleared, a truncation and rst_n

// A read round holds four reads, STATUS every other one. Written events go in at each slot of
// the round, and each pass starts the reads one cycle later than the pass before.
localparam int FLAGS_ROUND = 4;
localparam int FLAGS_PHASES = 8;

// The error pass reads six registers in its round, so that one takes twelve passes.
localparam int FLAGS_ERROR_PHASES = 12;

// The effect of an event must show in some STATUS read within this many cycles. The bound is
// the testbench's own and far above any register stage.
localparam int FLAGS_EFFECT_LIMIT = 16;

localparam logic [31:0] FLAGS_ABORT_FIELDS = DOF_STATUS_START_HELD_MASK |
    DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK | DOF_STATUS_DRAINING_MASK;
localparam logic [31:0] FLAGS_ERROR_FIELDS = DOF_STATUS_REF_VALID_MASK |
    DOF_STATUS_PRIOR_VALID_MASK | DOF_STATUS_DRAINING_MASK;
localparam logic [31:0] FLAGS_REFERENCE = DOF_STATUS_REF_VALID_MASK | DOF_STATUS_PRIOR_VALID_MASK;

logic [11:0] flags_round[$];
bit flags_polling = 1'b0;
bit flags_running = 1'b0;
bit flags_armed = 1'b0;
int flags_slot = -1;
logic [11:0] flags_offset = '0;
logic [31:0] flags_data = '0;
longint unsigned flags_done = 0;
logic [31:0] flags_last[int];
longint unsigned flags_last_cycle[int];
string flags_part = "abort";
string flags_where = "";
int flags_pass_failures = 0;

// first error response of a pass
bit flags_error_watch = 1'b0;
bit flags_error_seen = 1'b0;
longint unsigned flags_error_cycle = 0;

always @(posedge clk) begin
  if (flags_error_watch && !flags_error_seen && rst_n &&
      ((m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) ||
       (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]))) begin
    flags_error_seen  = 1'b1;
    flags_error_cycle = cycle;
    if (events_trace) $display("error response %0d", cycle);
  end
end

// Transactions open at the memory port, counted from the handshakes there. Changes are kept
// only while an error pass watches for its response, and a flow write request in that time
// shows that the back end has taken frame 1.
int flags_open = 0;
int flags_open_base = 0;
longint unsigned flags_open_cycles[$];
int flags_open_counts[$];
bit flags_flow_seen = 1'b0;

always @(posedge clk) begin
  int open;
  open = flags_open;
  if (!rst_n) begin
    open = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) open++;
    if (m_axi_arvalid && m_axi_arready) open++;
    if (m_axi_bvalid && m_axi_bready) open--;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) open--;
  end
  if (flags_error_watch && m_axi_awvalid && m_axi_awready &&
      m_axi_awid == 2'(DOF_AXI_ID_FLOW)) begin
    flags_flow_seen = 1'b1;
  end
  if (open != flags_open && flags_error_watch) begin
    flags_open_cycles.push_back(cycle);
    flags_open_counts.push_back(open);
  end
  flags_open = open;
end

function automatic int flags_open_at(longint unsigned at);
  int open;
  open = flags_open_base;
  foreach (flags_open_cycles[index]) begin
    if (flags_open_cycles[index] > at) break;
    open = flags_open_counts[index];
  end
  return open;
endfunction

function automatic string flags_build();
  return $sformatf(
      "MAX_WIDTH %0d MAX_LEVELS %0d V_RANGE %0d WARP_ROWS %0d",
      dof_pkg::MAX_WIDTH,
      dof_pkg::MAX_LEVELS,
      dof_pkg::V_RANGE,
      dof_pkg::WARP_ROWS
  );
endfunction

function automatic string flags_name(logic [11:0] offset);
  case (32'(offset))
    DOF_CTRL_OFFSET: return "CTRL";
    DOF_CMD_OFFSET: return "CMD";
    DOF_LINE_CYCLES_OFFSET: return "LINE_CYCLES";
    DOF_BP_CYCLES_OFFSET: return "BP_CYCLES";
    default: return events_register_name(offset);
  endcase
endfunction

function automatic string flags_fields(logic [31:0] data, logic [31:0] mask);
  string text;
  text = "";
  if (mask[DOF_STATUS_BUSY_SHIFT])
    text = {text, $sformatf(" BUSY %0d", data[DOF_STATUS_BUSY_SHIFT])};
  if (mask[DOF_STATUS_FRONT_BUSY_SHIFT]) begin
    text = {text, $sformatf(" FRONT_BUSY %0d", data[DOF_STATUS_FRONT_BUSY_SHIFT])};
  end
  if (mask[DOF_STATUS_BACK_BUSY_SHIFT]) begin
    text = {text, $sformatf(" BACK_BUSY %0d", data[DOF_STATUS_BACK_BUSY_SHIFT])};
  end
  if (mask[DOF_STATUS_PENDING_SHIFT]) begin
    text = {text, $sformatf(" PENDING %0d", data[DOF_STATUS_PENDING_SHIFT])};
  end
  if (mask[DOF_STATUS_START_HELD_SHIFT]) begin
    text = {text, $sformatf(" START_HELD %0d", data[DOF_STATUS_START_HELD_SHIFT])};
  end
  if (mask[DOF_STATUS_REF_VALID_SHIFT]) begin
    text = {text, $sformatf(" REF_VALID %0d", data[DOF_STATUS_REF_VALID_SHIFT])};
  end
  if (mask[DOF_STATUS_DRAINING_SHIFT]) begin
    text = {text, $sformatf(" DRAINING %0d", data[DOF_STATUS_DRAINING_SHIFT])};
  end
  if (mask[DOF_STATUS_PRIOR_VALID_SHIFT]) begin
    text = {text, $sformatf(" PRIOR_VALID %0d", data[DOF_STATUS_PRIOR_VALID_SHIFT])};
  end
  if (text.len() == 0) return "";
  return text.substr(1, text.len() - 1);
endfunction

// one line per failure, with the run, the read and the fields
function automatic void flags_fail(events_read_t read, string rule, string expected, string actual);
  flags_pass_failures++;
  events_fail($sformatf(
              "test %s event %s case %s, build %s, seed %0d, %s: %s 0x%08h read at cycle %0d: %s: expected %s, read %s",
              test_name,
              flags_part,
              case_name,
              flags_build(),
              seed,
              flags_where,
              flags_name(
                  read.offset
              ),
              read.data,
              read.cycle,
              rule,
              expected,
              actual
              ));
endfunction

function automatic void flags_fail_plain(string message);
  flags_pass_failures++;
  events_fail($sformatf(
              "test %s event %s case %s, build %s, seed %0d, %s: %s",
              test_name,
              flags_part,
              case_name,
              flags_build(),
              seed,
              flags_where,
              message
              ));
endfunction

// polling, with one write at a chosen slot of the round
task automatic flags_poll(int delay);
  logic [31:0] data;
  logic error;
  int index;
  logic [11:0] offset;
  index = 0;
  flags_running = 1'b1;
  @(negedge clk);
  repeat (delay) @(negedge clk);
  while (flags_polling) begin
    if (flags_armed && (flags_slot < 0 || index % flags_round.size() == flags_slot)) begin
      u_apb.access(flags_offset, 1'b1, flags_data, 4'hf, 1'b1, data, error);
      flags_done  = u_apb.done_cycle;
      flags_armed = 1'b0;
      if (error) flags_fail_plain($sformatf("write of 0x%03h returned pslverr", flags_offset));
      if (events_trace) begin
        $display("write %0d %s 0x%08h", flags_done, flags_name(flags_offset), flags_data);
      end
    end
    offset = flags_round[index%flags_round.size()];
    u_apb.access(offset, 1'b0, '0, 4'h0, 1'b1, data, error);
    if (error) flags_fail_plain($sformatf("read of 0x%03h returned pslverr", offset));
    flags_last[int'(offset)] = data;
    flags_last_cycle[int'(offset)] = u_apb.done_cycle;
    index++;
  end
  flags_running = 1'b0;
endtask

task automatic flags_start_poll(logic [31:0] round[$], int delay);
  flags_round.delete();
  foreach (round[index]) flags_round.push_back(round[index][11:0]);
  flags_last.delete();
  flags_last_cycle.delete();
  flags_armed   = 1'b0;
  flags_polling = 1'b1;
  fork
    flags_poll(delay);
  join_none
endtask

task automatic flags_stop_poll();
  flags_polling = 1'b0;
  while (flags_running) @(posedge clk);
endtask

// a write in the read stream, before the read of slot (or the next read for a slot below 0)
task automatic flags_write(logic [31:0] offset, logic [31:0] data, int slot,
                           output longint unsigned done);
  flags_offset = offset[11:0];
  flags_data   = data;
  flags_slot   = slot;
  flags_armed  = 1'b1;
  while (flags_armed) @(posedge clk);
  done = flags_done;
endtask

// waits for a read of offset, completing after the call, whose masked value is value
task automatic flags_wait(logic [31:0] offset, logic [31:0] mask, logic [31:0] value, string what,
                          longint unsigned limit = 20000);
  longint unsigned from;
  longint unsigned deadline;
  from = cycle;
  deadline = cycle + limit;
  forever begin
    @(posedge clk);
    if (flags_last_cycle.exists(
            int'(offset)
        ) && flags_last_cycle[int'(offset)] >= from &&
            (flags_last[int'(offset)] & mask) == (value & mask)) begin
      break;
    end
    if (cycle > deadline) begin
      flags_fail_plain($sformatf(
                       "%s never read 0x%08h under mask 0x%08h within %0d cycles, last 0x%08h",
                       flags_name(
                           offset[11:0]
                       ),
                       value & mask,
                       mask,
                       limit,
                       flags_last.exists(
                           int'(offset)
                       ) ? flags_last[int'(offset)] : 32'h0
                       ));
      flags_stop_poll();
      finish_test();
    end
  end
endtask

task automatic flags_wait_idle(string what);
  flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, what);
endtask

// a pass from reset, with no row scoreboard: the flow words are checked by other tests
task automatic flags_begin_pass(int pass, bit memory_source);
  events_begin_pass(pass);
  rows_paused = 1'b1;
  flags_pass_failures = 0;
  flags_error_watch = 1'b0;
  flags_error_seen = 1'b0;
  u_dram.error_id = -1;
  if (memory_source) begin
    reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
    load_source_frame(0);
  end
endtask

task automatic flags_end_pass(longint unsigned first);
  flags_stop_poll();
  events_logging = 1'b0;
  check_irq_outputs = 1'b0;
  u_stream.flush();
  foreach (u_dram.hold[index]) u_dram.hold[index] = 1'b0;
  events_check_order(first, cycle);
  $display("%s: %0d reads, %0d failures", flags_where, events_reads.size(), flags_pass_failures);
endtask

// reads of one register within [first, last], in order
function automatic void flags_reads(logic [31:0] offset, longint unsigned first,
                                    longint unsigned last, ref events_read_t reads[$]);
  reads.delete();
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != offset[11:0]) continue;
    if (events_reads[index].cycle < first || events_reads[index].cycle > last) continue;
    reads.push_back(events_reads[index]);
  end
endfunction

// Every STATUS read from ready up to the event shows the earlier state. The first read after
// it that shows any field of the event changed shows every field of the later state, and comes
// within the limit, or with first_read set, is the first read after the event. A read that
// shows the event after whole_until may also show the drain already ended, so its DRAINING is
// left to the caller. Returns the cycle of that read, or 0.
function automatic longint unsigned flags_check_event(
    string name, longint unsigned ready, longint unsigned event_cycle, logic [31:0] fields,
    logic [31:0] earlier, logic [31:0] later, bit first_read, longint unsigned whole_until);
  events_read_t reads[$];
  logic [31:0] changed;
  logic [31:0] compared;
  flags_reads(DOF_STATUS_OFFSET, ready, event_cycle, reads);
  if (reads.size() == 0) begin
    flags_fail_plain(
        $sformatf(
        "no STATUS read between cycle %0d and the %s at cycle %0d", ready, name, event_cycle));
  end
  foreach (reads[index]) begin
    if ((reads[index].data & fields) != (earlier & fields)) begin
      flags_fail(reads[index], $sformatf("read before the %s at cycle %0d", name, event_cycle),
                 flags_fields(earlier, fields), flags_fields(reads[index].data, fields));
      break;
    end
  end
  changed = (earlier ^ later) & fields;
  flags_reads(DOF_STATUS_OFFSET, event_cycle + 1, cycle, reads);
  foreach (reads[index]) begin
    if ((reads[index].data & changed) == (earlier & changed)) begin
      if (first_read && index == 0) begin
        flags_fail(reads[index], $sformatf("first read after the %s at cycle %0d", name, event_cycle
                   ), flags_fields(later, fields), flags_fields(reads[index].data, fields));
      end
      continue;
    end
    compared = fields;
    if (reads[index].cycle > whole_until) compared &= ~DOF_STATUS_DRAINING_MASK;
    if ((reads[index].data & compared) != (later & compared)) begin
      flags_fail(reads[index], $sformatf(
                 "first read that shows the %s at cycle %0d (%0d cycles later)",
                 name,
                 event_cycle,
                 reads[index].cycle - event_cycle
                 ), flags_fields(later, compared), flags_fields(reads[index].data, compared));
    end else if (reads[index].cycle > event_cycle + FLAGS_EFFECT_LIMIT) begin
      flags_fail(reads[index], $sformatf(
                 "first read that shows the %s at cycle %0d, later than %0d cycles",
                 name,
                 event_cycle,
                 FLAGS_EFFECT_LIMIT
                 ), flags_fields(later, compared), flags_fields(reads[index].data, compared));
    end
    if (events_trace) begin
      $display("%s: %s at %0d first shown at %0d", flags_where, name, event_cycle,
               reads[index].cycle);
    end
    return reads[index].cycle;
  end
  flags_fail_plain($sformatf("no STATUS read after the %s at cycle %0d shows it", name, event_cycle
                   ));
  return 0;
endfunction

// the read of any register that follows cycle back to back, or 0
function automatic longint unsigned flags_next_read(longint unsigned after);
  foreach (events_reads[index]) begin
    if (events_reads[index].cycle > after) return events_reads[index].cycle;
  end
  return 0;
endfunction

// every read of offset within [first, last] shows value under mask
function automatic void flags_check_steady(logic [31:0] offset, longint unsigned first,
                                           longint unsigned last, logic [31:0] mask,
                                           logic [31:0] value, string rule);
  events_read_t reads[$];
  flags_reads(offset, first, last, reads);
  foreach (reads[index]) begin
    if ((reads[index].data & mask) == (value & mask)) continue;
    if (offset == DOF_STATUS_OFFSET) begin
      flags_fail(reads[index], rule, flags_fields(value, mask), flags_fields(reads[index].data, mask
                 ));
    end else begin
      flags_fail(reads[index], rule, $sformatf("0x%08h under mask 0x%08h", value & mask, mask),
                 $sformatf("0x%08h", reads[index].data & mask));
    end
    return;
  end
endfunction

// The drain ends in the first STATUS read without DRAINING, and every aborted frame is counted
// in FRAMES_ABORTED by then, except the one that the back end may still hold. That frame is
// counted later, but before the first STATUS read without BUSY, so every FRAMES_ABORTED read
// from that one on counts every frame. No STATUS read from the first FRAMES_ABORTED read with
// every frame on shows DRAINING.
function automatic void flags_check_drain_end(longint unsigned shown, int aborted);
  events_read_t reads[$];
  longint unsigned drain_end;
  longint unsigned idle;
  longint unsigned counted;
  drain_end = 0;
  idle = 0;
  counted = 0;
  flags_reads(DOF_STATUS_OFFSET, shown, cycle, reads);
  foreach (reads[index]) begin
    if (drain_end == 0 && !reads[index].data[DOF_STATUS_DRAINING_SHIFT]) begin
      drain_end = reads[index].cycle;
    end
    if (drain_end != 0 && !reads[index].data[DOF_STATUS_BUSY_SHIFT]) begin
      idle = reads[index].cycle;
      break;
    end
  end
  flags_reads(DOF_FRAMES_ABORTED_OFFSET, shown, cycle, reads);
  foreach (reads[index]) begin
    if (reads[index].data[15:0] == 16'(aborted)) begin
      counted = reads[index].cycle;
      break;
    end
  end
  if (drain_end == 0) begin
    flags_fail_plain("no STATUS read after the drain shows DRAINING 0");
    return;
  end
  if (idle == 0) begin
    flags_fail_plain($sformatf(
                     "no STATUS read after the drain end at cycle %0d shows BUSY 0", drain_end));
    return;
  end
  if (counted == 0) begin
    flags_fail_plain($sformatf("no FRAMES_ABORTED read after the drain shows %0d", aborted));
    return;
  end

  // one frame at most left to the back end
  if (counted > drain_end) begin
    flags_check_steady(
        DOF_FRAMES_ABORTED_OFFSET, drain_end, counted - 1, 32'h0000_ffff, aborted - 1, $sformatf(
        "FRAMES_ABORTED read after STATUS showed the drain ended at cycle %0d", drain_end));
  end
  flags_check_steady(
      DOF_FRAMES_ABORTED_OFFSET, counted, cycle, 32'h0000_ffff, aborted, $sformatf(
      "FRAMES_ABORTED read after it first counted every aborted frame at cycle %0d", counted));
  flags_check_steady(
      DOF_FRAMES_ABORTED_OFFSET, idle, cycle, 32'h0000_ffff, aborted, $sformatf(
      "FRAMES_ABORTED read after STATUS first showed BUSY 0 after the drain at cycle %0d", idle));
  flags_check_steady(
      DOF_STATUS_OFFSET, counted, cycle, DOF_STATUS_DRAINING_MASK, 32'h0, $sformatf(
      "STATUS read after FRAMES_ABORTED counted every aborted frame at cycle %0d", counted));
endfunction

function automatic logic [31:0] flags_prior();
  return (test_case.prior_enable != 0) ? DOF_STATUS_PRIOR_VALID_MASK : 32'h0;
endfunction

// frame 0 through to its end, which sets the reference flag
task automatic flags_first_frame(bit memory_source);
  longint unsigned done;
  if (memory_source) flags_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, -1, done);
  else void'(queue_case_frame(0, 2));
  flags_wait(DOF_STATUS_OFFSET,
             DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_BUSY_MASK |
                 DOF_STATUS_DRAINING_MASK | DOF_STATUS_REF_VALID_MASK,
             field(1, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_REF_VALID_MASK, "frame 0 ended");
endtask

localparam int FLAGS_ABORT_STATES = 4;

function automatic string flags_abort_state(int state);
  case (state)
    0: return "frame in the front end";
    1: return "frame in the back end";
    2: return "frame pending";
    default: return "memory START held";
  endcase
endfunction

// ABORT against one frame state, written before the read of one slot of the round
task automatic flags_abort_pass(int pass, int state);
  logic [31:0] round[$];
  longint unsigned first;
  longint unsigned ready;
  longint unsigned done;
  longint unsigned shown;
  longint unsigned back_to_back;
  logic [31:0] earlier;
  logic [31:0] later;
  int stream;
  int slot;
  int aborted;
  bit memory_source;
  memory_source = state == 3;
  slot = pass % FLAGS_ROUND;
  flags_where = $sformatf("pass %0d, %s, ABORT before read %0d of the round", pass,
                          flags_abort_state(state), slot);
  flags_begin_pass(pass, memory_source);
  first = cycle;
  round = '{
      DOF_STATUS_OFFSET,
      DOF_FRAMES_ABORTED_OFFSET,
      DOF_STATUS_OFFSET,
      DOF_FRAMES_STARTED_OFFSET
  };
  flags_start_poll(round, pass % FLAGS_PHASES);
  flags_first_frame(memory_source);

  // frame 1 into the chosen state
  earlier = DOF_STATUS_REF_VALID_MASK | flags_prior();
  aborted = 1;
  case (state)
    0: begin
      stream = queue_case_frame(1, 2);
      wait_row_accepted(stream, test_case.height / 2);
      flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_FRONT_BUSY_MASK | FLAGS_REFERENCE,
                 DOF_STATUS_FRONT_BUSY_MASK | earlier, "frame 1 in the front end");
    end
    1: begin
      u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
      stream = queue_case_frame(1, 2);
      flags_wait(DOF_STATUS_OFFSET,
                 DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_FRONT_BUSY_MASK |
                     DOF_STATUS_BACK_BUSY_MASK | FLAGS_REFERENCE,
                 field(2, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_BACK_BUSY_MASK | earlier,
                 "frame 1 in the back end alone");
    end
    2: begin
      u_dram.hold[int'(DOF_AXI_ID_FLOW)] = 1'b1;
      void'(queue_case_frame(1, 2));
      void'(queue_case_frame(2, 2));
      aborted = 2;
      flags_wait(DOF_STATUS_OFFSET,
                 DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_FRONT_BUSY_MASK |
                     DOF_STATUS_PENDING_MASK | FLAGS_REFERENCE,
                 field(3, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_PENDING_MASK | earlier,
                 "frame 2 pending");
    end
    default: begin
      u_dram.hold[int'(DOF_AXI_ID_SOURCE)] = 1'b1;
      flags_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, -1, done);
      flags_wait(
          DOF_STATUS_OFFSET,
          DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK,
          field(2, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_FRONT_BUSY_MASK,
          "frame 1 in the front end");
      flags_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK, -1, done);
      earlier |= DOF_STATUS_START_HELD_MASK;
      flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_START_HELD_MASK | FLAGS_REFERENCE, earlier,
                 "START held behind frame 1");
    end
  endcase
  ready = flags_last_cycle[int'(DOF_STATUS_OFFSET)];

  // the ABORT, then the held responses let go so that the drain can end
  flags_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK, slot, done);
  repeat (48) @(posedge clk);
  foreach (u_dram.hold[index]) u_dram.hold[index] = 1'b0;
  flags_wait_idle("drain after the ABORT");
  repeat (24) @(posedge clk);

  flags_end_pass(first);
  later = DOF_STATUS_DRAINING_MASK;
  back_to_back = flags_next_read(done);
  if (back_to_back == 0) flags_fail_plain($sformatf("no read after the ABORT at cycle %0d", done));
  shown = flags_check_event("ABORT", ready, done, FLAGS_ABORT_FIELDS, earlier, later, 1'b1,
                            back_to_back);
  if (shown != 0) begin
    flags_check_steady(DOF_STATUS_OFFSET, shown, cycle,
                       FLAGS_REFERENCE | DOF_STATUS_START_HELD_MASK, 32'h0,
                       "read after the ABORT with no frame started since");
    flags_check_drain_end(shown, aborted);
  end
endtask

// An SLVERR on a pyramid write of frame 1 in its front end, or on a flow write of frame 1 in
// the back end. The memory latency is fixed, so the response comes at the same cycle in every
// pass and the reads start one cycle later in each.
task automatic flags_error_pass(int pass, int state);
  logic [31:0] round[$];
  longint unsigned first;
  longint unsigned ready;
  longint unsigned shown;
  longint unsigned captured;
  events_read_t reads[$];
  logic [31:0] earlier;
  int stream;
  flags_where = $sformatf(
      "pass %0d, SLVERR on a %s write of frame 1, reads delayed %0d",
      pass,
      (state == 0) ? string'("pyramid") : string'("flow"),
      pass % FLAGS_ERROR_PHASES
  );
  flags_begin_pass(pass, 1'b0);
  first = cycle;
  round = '{
      DOF_STATUS_OFFSET,
      DOF_AXI_ERR_INFO_OFFSET,
      DOF_STATUS_OFFSET,
      DOF_INT_STATUS_OFFSET,
      DOF_STATUS_OFFSET,
      DOF_FRAMES_ABORTED_OFFSET
  };
  flags_start_poll(round, pass % FLAGS_ERROR_PHASES);
  flags_first_frame(1'b0);
  earlier = DOF_STATUS_REF_VALID_MASK | flags_prior();

  if (state == 0) begin
    u_dram.error_addr = layout.pyr_addr(1, 0, 0, test_case.height / 2);
    u_dram.error_id   = int'(DOF_AXI_ID_PYRAMID);
  end else begin
    u_dram.error_addr = layout.flow_addr(0, 2);
    u_dram.error_id   = int'(DOF_AXI_ID_FLOW);
  end
  u_dram.error_resp = 2'b10;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  flags_open_base = flags_open;
  flags_open_cycles.delete();
  flags_open_counts.delete();
  flags_flow_seen = 1'b0;
  flags_error_watch = 1'b1;
  stream = queue_case_frame(1, 2);
  flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_NEXT_FRAME_MASK | FLAGS_ERROR_FIELDS, field(
             2, DOF_STATUS_NEXT_FRAME_SHIFT) | earlier, "frame 1 started");
  ready = flags_last_cycle[int'(DOF_STATUS_OFFSET)];
  if (flags_error_seen) flags_fail_plain("the error response came before frame 1 was seen started");
  while (!flags_error_seen && cycle < ready + 20000) @(posedge clk);
  if (!flags_error_seen) begin
    flags_fail_plain("the error response never came");
    flags_stop_poll();
    finish_test();
  end
  flags_wait_idle("drain after the error");
  events_wait_stream();
  repeat (24) @(posedge clk);

  flags_end_pass(first);

  // the drain may end before the first read that shows the error
  captured = flags_first_capture(ready);
  shown = flags_check_event(
      "error response",
      ready,
      flags_error_cycle,
      FLAGS_ERROR_FIELDS,
      earlier,
      DOF_STATUS_DRAINING_MASK,
      1'b0,
      0
  );
  if (shown != 0) begin
    flags_reads(DOF_STATUS_OFFSET, shown, shown, reads);
    flags_check_error_drain(reads[0], 1);
    flags_check_steady(DOF_STATUS_OFFSET, shown, cycle, FLAGS_REFERENCE, 32'h0,
                       "read after the error response with no frame started since");
    flags_check_drain_end(shown, 1);
    flags_check_capture(shown, captured);
  end
endtask

// The read that first shows the error reads DRAINING 1 unless the drain has ended by then:
// no transaction open at the memory port since the cycle before the read, and the aborted
// frames counted in FRAMES_ABORTED by the next read of it. Frame 1 may be counted later if
// the back end has taken it and the read shows BACK_BUSY.
function automatic void flags_check_error_drain(events_read_t read, int aborted);
  events_read_t reads[$];
  int open;
  int recorded;
  if (read.data[DOF_STATUS_DRAINING_SHIFT]) return;
  open = flags_open_at(read.cycle - 1);
  if (open != 0) begin
    flags_fail(read, $sformatf(
               "first read that shows the error response at cycle %0d, %0d transactions open",
               flags_error_cycle,
               open
               ), "DRAINING 1", "DRAINING 0");
  end
  recorded = aborted;
  if (flags_flow_seen && read.data[DOF_STATUS_BACK_BUSY_SHIFT]) recorded--;
  if (recorded == 0) return;
  flags_reads(DOF_FRAMES_ABORTED_OFFSET, read.cycle + 1, cycle, reads);
  if (reads.size() == 0) begin
    flags_fail(read, "first read that shows the error response with DRAINING 0",
               "a later FRAMES_ABORTED read", "none");
  end else if (int'(reads[0].data[15:0]) < recorded) begin
    flags_fail(
        reads[0], $sformatf(
        "FRAMES_ABORTED read after STATUS showed the error with DRAINING 0 at cycle %0d", read.cycle
        ), $sformatf("%0d or more", recorded), $sformatf("%0d", reads[0].data[15:0]));
  end
endfunction

// first read from ready on of AXI_ERR_INFO.VALID or INT_STATUS.AXI_ERROR at 1, or 0
function automatic longint unsigned flags_first_capture(longint unsigned ready);
  events_read_t reads[$];
  longint unsigned captured;
  logic [31:0] offsets[2];
  logic [31:0] masks[2];
  offsets = '{DOF_AXI_ERR_INFO_OFFSET, DOF_INT_STATUS_OFFSET};
  masks = '{DOF_AXI_ERR_INFO_VALID_MASK, DOF_INT_AXI_ERROR_MASK};
  captured = 0;
  for (int index = 0; index < 2; index++) begin
    flags_reads(offsets[index], ready, cycle, reads);
    foreach (reads[read_index]) begin
      if ((reads[read_index].data & masks[index]) == 0) continue;
      if (captured == 0 || reads[read_index].cycle < captured) captured = reads[read_index].cycle;
      break;
    end
  end
  return captured;
endfunction

// The error capture and its interrupt bit change in the STATUS read that first shows the error:
// AXI_ERR_INFO.VALID and INT_STATUS.AXI_ERROR read 1 from that read on, and no STATUS read
// before it comes after a read that shows either of them.
function automatic void flags_check_capture(longint unsigned shown, longint unsigned captured);
  flags_check_steady(DOF_AXI_ERR_INFO_OFFSET, shown, cycle, DOF_AXI_ERR_INFO_VALID_MASK,
                     DOF_AXI_ERR_INFO_VALID_MASK, $sformatf(
                     "read after STATUS first showed the error at cycle %0d", shown));
  flags_check_steady(DOF_INT_STATUS_OFFSET, shown, cycle, DOF_INT_AXI_ERROR_MASK,
                     DOF_INT_AXI_ERROR_MASK, $sformatf(
                     "read after STATUS first showed the error at cycle %0d", shown));
  if (captured == 0) begin
    flags_fail_plain("no read shows the error captured");
  end else if (captured < shown) begin
    flags_check_steady(DOF_STATUS_OFFSET, captured, shown - 1, FLAGS_ERROR_FIELDS,
                       DOF_STATUS_DRAINING_MASK, $sformatf(
                       "read after the error capture first showed at cycle %0d", captured));
  end
endfunction

// ENABLE cleared with both flags set, the engine idle or frame 1 in its front end. While
// ENABLE is 0, no read that completes after the CTRL write shows either flag.
task automatic flags_enable_pass(int pass, int state);
  logic [31:0] round[$];
  longint unsigned first;
  longint unsigned cleared;
  longint unsigned restored;
  int stream;
  int slot;
  slot = pass % FLAGS_ROUND;
  flags_where = $sformatf(
      "pass %0d, %s, ENABLE cleared before read %0d of the round",
      pass,
      (state == 0) ? string'("engine idle") : string'("frame 1 in the front end"),
      slot
  );
  flags_begin_pass(pass, 1'b0);
  first = cycle;
  round = '{DOF_STATUS_OFFSET, DOF_CTRL_OFFSET, DOF_STATUS_OFFSET, DOF_FRAMES_STARTED_OFFSET};
  flags_start_poll(round, pass % FLAGS_PHASES);
  flags_first_frame(1'b0);
  stream = queue_case_frame(1, 2);
  if (state == 0) begin
    flags_wait(DOF_STATUS_OFFSET,
               DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_BUSY_MASK | FLAGS_REFERENCE, field(
               2, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_REF_VALID_MASK | flags_prior(),
               "frame 1 ended");
  end else begin
    wait_row_accepted(stream, test_case.height / 2);
    flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_FRONT_BUSY_MASK | FLAGS_REFERENCE,
               DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_REF_VALID_MASK | flags_prior(),
               "frame 1 in the front end");
  end
  if (test_case.prior_enable == 0) flags_fail_plain("the case does not set PRIOR_ENABLE");

  flags_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0), slot, cleared);
  flags_wait_idle("frame 1 ended with ENABLE 0");
  events_wait_stream();
  repeat (32) @(posedge clk);
  flags_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0), -1, restored);
  repeat (16) @(posedge clk);

  flags_end_pass(first);
  flags_reads_last_before(cleared);
  flags_check_steady(DOF_STATUS_OFFSET, cleared + 1, restored, FLAGS_REFERENCE, 32'h0, $sformatf(
                     "read after ENABLE was cleared at cycle %0d", cleared));
  flags_check_steady(DOF_CTRL_OFFSET, cleared + 1, restored, DOF_CTRL_ENABLE_MASK, 32'h0, $sformatf(
                     "read after ENABLE was cleared at cycle %0d", cleared));
endtask

// the guard of the ENABLE pass: both flags set in the last read before the write
function automatic void flags_reads_last_before(longint unsigned limit);
  events_read_t reads[$];
  flags_reads(DOF_STATUS_OFFSET, 0, limit, reads);
  if (reads.size() == 0) begin
    flags_fail_plain($sformatf("no STATUS read before cycle %0d", limit));
  end else if ((reads[$].data & FLAGS_REFERENCE) != (DOF_STATUS_REF_VALID_MASK | flags_prior())) begin
    flags_fail(reads[$], "last read before the event", flags_fields(
               DOF_STATUS_REF_VALID_MASK | flags_prior(), FLAGS_REFERENCE), flags_fields(
               reads[$].data, FLAGS_REFERENCE));
  end
endfunction

// Frame 1 cut after three rows and five pixels by frame 2. REF_VALID and PRIOR_VALID read 0
// from the read that shows INT_STATUS.TRUNCATED up to the end of frame 2's input, and
// INT_STATUS.TRUNCATED reads 1 from the read that first shows either flag cleared.
task automatic flags_truncate_pass(int pass);
  logic [31:0] round[$];
  longint unsigned first;
  longint unsigned ready;
  longint unsigned flag_cleared;
  longint unsigned flag_reported;
  longint unsigned input_end;
  events_read_t reads[$];
  logic [31:0] earlier;
  faults_t faults;
  int stream;
  flags_where =
      $sformatf("pass %0d, frame 1 truncated, reads delayed %0d", pass, pass % FLAGS_PHASES);
  flags_begin_pass(pass, 1'b0);
  first = cycle;
  round = '{
      DOF_STATUS_OFFSET,
      DOF_INT_STATUS_OFFSET,
      DOF_STATUS_OFFSET,
      DOF_FRAMES_TRUNCATED_OFFSET
  };
  flags_start_poll(round, pass % FLAGS_PHASES);
  flags_first_frame(1'b0);
  earlier = DOF_STATUS_REF_VALID_MASK | flags_prior();
  faults = clean();
  faults.cut_rows = 3;
  faults.cut_pixels = 5;
  void'(queue_stream(test_case, 1, 2, faults));
  stream = queue_stream(test_case, 2, 0, clean());
  flags_wait(DOF_STATUS_OFFSET,
             DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_FRONT_BUSY_MASK | FLAGS_REFERENCE, field(
             2, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_FRONT_BUSY_MASK | earlier,
             "frame 1 in the front end");
  ready = flags_last_cycle[int'(DOF_STATUS_OFFSET)];
  events_wait_stream();
  input_end = u_stream.last_accept[stream];
  flags_wait_idle("frame 2 ended");
  repeat (24) @(posedge clk);
  flags_end_pass(first);

  flag_cleared = 0;
  flags_reads(DOF_STATUS_OFFSET, ready, cycle, reads);
  foreach (reads[index]) begin
    if ((reads[index].data & FLAGS_REFERENCE) == earlier) continue;
    flag_cleared = reads[index].cycle;
    if ((reads[index].data & FLAGS_REFERENCE) != 0) begin
      flags_fail(reads[index], "first read that shows a flag cleared by the cut", flags_fields(
                 32'h0, FLAGS_REFERENCE), flags_fields(reads[index].data, FLAGS_REFERENCE));
    end
    break;
  end
  flag_reported = 0;
  flags_reads(DOF_INT_STATUS_OFFSET, ready, cycle, reads);
  foreach (reads[index]) begin
    if ((reads[index].data & DOF_INT_TRUNCATED_MASK) == 0) continue;
    flag_reported = reads[index].cycle;
    break;
  end
  if (flag_cleared == 0 || flag_reported == 0) begin
    flags_fail_plain($sformatf(
                     "the cut shows in no read (REF_VALID cleared at %0d, TRUNCATED at %0d)",
                     flag_cleared,
                     flag_reported
                     ));
    return;
  end
  if (input_end <= flag_reported) begin
    flags_fail_plain(
        $sformatf(
        "frame 2's input ended at cycle %0d, before TRUNCATED read at %0d", input_end, flag_reported
        ));
  end
  flags_check_steady(DOF_STATUS_OFFSET, flag_reported, input_end, FLAGS_REFERENCE, 32'h0, $sformatf(
                     "read after INT_STATUS showed TRUNCATED at cycle %0d", flag_reported));
  flags_check_steady(
      DOF_INT_STATUS_OFFSET, flag_cleared, cycle, DOF_INT_TRUNCATED_MASK, DOF_INT_TRUNCATED_MASK,
      $sformatf("read after STATUS showed the flags cleared by the cut at cycle %0d", flag_cleared
      ));
endtask

// rst_n with frame 1 in the engine and frame 0's LINE_CYCLES held, or during the drain of an
// ABORT of frame 1, which its held pyramid write responses keep open. The frames of these cases meet no stream backpressure, so BP_CYCLES reads 0
// before the fall as well. Every read that completes after the pin falls, up to the end
// of the pass, shows the reset state, because the stream has stopped.
task automatic flags_reset_pass(int pass, int state);
  logic [31:0] round[$];
  longint unsigned first;
  longint unsigned fall;
  longint unsigned limit;
  longint unsigned done;
  events_read_t reads[$];
  logic [31:0] busy;
  int streams[2];
  flags_where = $sformatf(
      "pass %0d, rst_n %s, reads delayed %0d",
      pass,
      (state == 0) ? string'("with frame 1 in the engine") : string'("during a drain"),
      pass % FLAGS_PHASES
  );
  flags_begin_pass(pass, 1'b0);
  first = cycle;
  round = '{DOF_STATUS_OFFSET, DOF_LINE_CYCLES_OFFSET, DOF_STATUS_OFFSET, DOF_BP_CYCLES_OFFSET};
  flags_start_poll(round, pass % FLAGS_PHASES);

  for (int frame = 0; frame < 2; frame++) begin
    if (frame == 1 && state != 0) u_dram.hold[int'(DOF_AXI_ID_PYRAMID)] = 1'b1;
    streams[frame] = queue_case_frame(frame, 2);
    if (frame == 0) begin
      flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_BUSY_MASK | DOF_STATUS_NEXT_FRAME_MASK, field(
                 1, DOF_STATUS_NEXT_FRAME_SHIFT), "frame 0 ended");
      limit = cycle + 8192;
      while (!(flags_last.exists(
          int'(DOF_LINE_CYCLES_OFFSET)
      ) && flags_last[int'(DOF_LINE_CYCLES_OFFSET)] != 0) && cycle < limit) begin
        @(posedge clk);
      end
    end
  end
  wait_row_accepted(streams[1], test_case.height / 2);
  if (state == 0) begin
    busy = DOF_STATUS_BUSY_MASK;
  end else begin
    flags_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK, -1, done);
    flags_wait(DOF_STATUS_OFFSET, DOF_STATUS_DRAINING_MASK, DOF_STATUS_DRAINING_MASK,
               "drain of frame 1");
    busy = DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK;
  end
  flags_wait(DOF_BP_CYCLES_OFFSET, 32'h0, 32'h0, "BP_CYCLES read");

  // the pin falls at a falling edge, with the stream stopped at the same edge
  @(negedge clk);
  u_stream.flush();
  rst_n = 1'b0;
  fall  = cycle;
  repeat (RESET_CYCLES) @(negedge clk);
  rst_n = 1'b1;
  foreach (u_dram.hold[index]) u_dram.hold[index] = 1'b0;
  repeat (64) @(posedge clk);
  flags_end_pass(first);

  // the engine was busy and held both rate registers before the fall
  flags_reads(DOF_STATUS_OFFSET, first, fall - 1, reads);
  if (reads.size() == 0 || (reads[$].data & busy) != busy) begin
    flags_fail_plain($sformatf(
                     "STATUS before the fall at cycle %0d reads 0x%08h, without 0x%08h",
                     fall,
                     (reads.size() == 0) ? 32'h0 : reads[$].data,
                     busy
                     ));
  end
  flags_reads(DOF_LINE_CYCLES_OFFSET, first, fall - 1, reads);
  if (reads.size() == 0 || reads[$].data == 0) flags_fail_plain("LINE_CYCLES before the fall is 0");

  foreach (flags_round[index]) begin
    flags_reads(flags_round[index], fall, cycle, reads);
    if (reads.size() == 0) begin
      flags_fail_plain($sformatf("no %s read after the fall", flags_name(flags_round[index])));
    end
    flags_check_steady(flags_round[index], fall, cycle, 32'hffff_ffff, 32'h0, $sformatf(
                       "read after rst_n fell at cycle %0d", fall));
  end
endtask

// Each state runs FLAGS_PHASES passes. A pass starts its reads one cycle later than the one
// before, and a written event goes before the read of slot pass mod FLAGS_ROUND.
task automatic test_status_ref();
  int states;
  int phases;
  flags_part = "abort";
  void'($value$plusargs("event=%s", flags_part));
  events_trace = $test$plusargs("events_trace");
  void'($value$plusargs("events_print=%d", events_print));
  row_irq = 4;
  setup_case();
  line_period = test_case.width + 32;
  phases = (flags_part == "error") ? FLAGS_ERROR_PHASES : FLAGS_PHASES;
  void'($value$plusargs("phases=%d", phases));
  case (flags_part)
    "abort": states = FLAGS_ABORT_STATES;
    "error", "enable", "reset": states = 2;
    "truncate": states = 1;
    default: begin
      fail($sformatf("unknown event %s", flags_part));
      return;
    end
  endcase
  for (int state = 0; state < states; state++) begin
    for (int pass = 0; pass < phases; pass++) begin
      case (flags_part)
        "abort":  flags_abort_pass(pass, state);
        "error":  flags_error_pass(pass, state);
        "enable": flags_enable_pass(pass, state);
        "reset":  flags_reset_pass(pass, state);
        default:  flags_truncate_pass(pass);
      endcase
    end
  end
  $display("status_ref %s: %0d failures", flags_part, events_failures);
endtask
