// ABORT in the cycle of a stream beat, in every phase of the front end

typedef enum int {
  BEAT_PIXEL,
  BEAT_EXTRA
} beat_kind_e;

typedef struct {
  int stream;
  int row;
  int column;
  beat_kind_e kind;
  bit user;
  bit last;
  bit short_end;
  longint unsigned cycle;
} planned_beat_t;

// Every beat of these tests is queued through beat_push, so the plan pops in step with the
// beats that the port accepts.
planned_beat_t beat_plan  [$];
planned_beat_t beats_taken[$];

always @(posedge clk) begin
  planned_beat_t beat;
  if (s_axis_tvalid && s_axis_tready && beat_plan.size() != 0) begin
    beat = beat_plan.pop_front();
    beat.cycle = cycle;
    if (s_axis_tuser !== beat.user || s_axis_tlast !== beat.last) begin
      fail($sformatf(
           "beat plan out of step at cycle %0d: tuser %b tlast %b, planned %b %b",
           cycle,
           s_axis_tuser,
           s_axis_tlast,
           beat.user,
           beat.last
           ));
    end
    beats_taken.push_back(beat);
  end
end

function automatic void beat_push(logic [15:0] data, int unsigned gap, planned_beat_t beat);
  u_stream.push(data, beat.user, beat.last, gap, (beat.kind == BEAT_PIXEL) ? beat.stream : -1,
                beat.row);
  beat_plan.push_back(beat);
endfunction

// One frame of a case. Row row_gap_row waits row_gap cycles instead of hblank. A short row
// ends after short_length pixels, cut_rows ends the frame early with cut_pixels pixels of the
// next row, and extra_rows full rows follow the frame.
typedef struct {
  int unsigned first_gap;
  int unsigned hblank;
  int row_gap_row;
  int unsigned row_gap;
  int short_row;
  int short_length;
  int cut_rows;
  int cut_pixels;
  int extra_rows;
} beat_shape_t;

function automatic beat_shape_t beat_shape(int unsigned first_gap, int unsigned hblank);
  beat_shape_t shape;
  shape.first_gap = first_gap;
  shape.hblank = hblank;
  shape.row_gap_row = -1;
  shape.row_gap = 0;
  shape.short_row = -1;
  shape.short_length = 0;
  shape.cut_rows = -1;
  shape.cut_pixels = 0;
  shape.extra_rows = 0;
  return shape;
endfunction

function automatic int beat_queue_frame(dof_tb_case frame_case, int case_frame, beat_shape_t shape);
  planned_beat_t beat;
  int unsigned gap;
  int stream;
  int rows;
  int length;
  stream = next_stream++;
  rows = (shape.cut_rows >= 0) ? shape.cut_rows + 1 : frame_case.height;
  beat.stream = stream;
  beat.kind = BEAT_PIXEL;
  beat.cycle = 0;
  for (int row = 0; row < rows; row++) begin
    length = frame_case.width;
    if (row == shape.short_row) length = shape.short_length;
    if (row == shape.cut_rows) length = shape.cut_pixels;
    gap = (row == 0) ? shape.first_gap : (row == shape.row_gap_row) ? shape.row_gap : shape.hblank;
    for (int column = 0; column < length; column++) begin
      beat.row = row;
      beat.column = column;
      beat.kind = BEAT_PIXEL;
      beat.user = row == 0 && column == 0;
      beat.last = column == length - 1 && row != shape.cut_rows;
      beat.short_end = beat.last && length < frame_case.width;
      beat_push(frame_case.frame[case_frame].pixels[row*frame_case.width+column],
                (column == 0) ? gap : 0, beat);
    end
  end
  for (int row = 0; row < shape.extra_rows; row++) begin
    for (int column = 0; column < frame_case.width; column++) begin
      beat.row = frame_case.height + row;
      beat.column = column;
      beat.kind = BEAT_EXTRA;
      beat.user = 1'b0;
      beat.last = column == frame_case.width - 1;
      beat.short_end = 1'b0;
      beat_push(frame_case.frame[case_frame].pixels[column],
                (column == 0) ? ((row == 0 && shape.row_gap_row == frame_case.height) ?
                                 shape.row_gap : shape.hblank) : 0,
                beat);
    end
  end
  return stream;
endfunction

function automatic int beat_clean_frame(int case_frame, int unsigned blank_lines);
  return beat_queue_frame(test_case, case_frame,
                          beat_shape(blank_lines * line_period, line_period - test_case.width));
endfunction

function automatic int beat_taken_index(int stream, int row, int column);
  foreach (beats_taken[index]) begin
    if (beats_taken[index].stream == stream && beats_taken[index].row == row &&
        beats_taken[index].column == column) begin
      return index;
    end
  end
  return -1;
endfunction

// The ABORT write completes offset cycles after the planned beat is accepted. The write is
// timed from a gap in the stream before the beat, so it lands as planned only while tready
// stays high up to the beat, which is checked once the beat has been accepted.
task automatic beat_timed_abort(int stream, int row, int column, int offset,
                                output longint unsigned abort_cycle,
                                output longint unsigned beat_cycle);
  logic [31:0] unused;
  logic error;
  longint unsigned target;
  longint unsigned wait_states;
  longint ahead;
  longint margin;
  bit later;
  int found;
  int taken;
  @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  // wait for the last gap before the beat that still leaves time for the write
  forever begin
    @(negedge clk);
    found = -1;
    later = 1'b0;
    if (!s_axis_tvalid && u_stream.gap_left != 0 && beat_plan.size() == u_stream.beats.size()) begin
      ahead = longint'(u_stream.gap_left) + 1;
      foreach (beat_plan[index]) begin
        if (index != 0) ahead += 1 + longint'(u_stream.beats[index].gap);
        if (beat_plan[index].stream == stream && beat_plan[index].row == row &&
            beat_plan[index].column == column) begin
          found = index;
          break;
        end
      end
      if (found > 0) begin
        margin = offset;
        for (int index = found; index > 0; index--) begin
          if (u_stream.beats[index].gap > 1 &&
              margin + longint'(u_stream.beats[index].gap) > longint'(wait_states) + 7) begin
            later = 1'b1;
          end
          margin += 1 + longint'(u_stream.beats[index].gap);
        end
      end
    end
    if (found >= 0 && !later && ahead + offset > longint'(wait_states) + 7) break;
  end
  target = longint'(cycle) + ahead + offset;
  while (cycle + 1 + wait_states < target) @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  if (error) fail("ABORT write returned pslverr");
  abort_cycle = u_apb.done_cycle;

  while (beat_taken_index(stream, row, column) < 0) @(posedge clk);
  taken = beat_taken_index(stream, row, column);
  beat_cycle = beats_taken[taken].cycle;
  if (longint'(abort_cycle) - longint'(beat_cycle) != offset) begin
    fail($sformatf(
         "ABORT completed at cycle %0d, %0d from the beat of row %0d column %0d, wanted %0d",
         abort_cycle,
         longint'(abort_cycle) - longint'(beat_cycle),
         row,
         column,
         offset
         ));
  end
endtask

typedef struct {
  int started;
  int complete;
  int truncated;
  int aborted;
  int dropped;
  int no_reference;
  int rejected;
  int short_lines;
  int long_lines;
  int extra_rows;
  int unsigned stray;
} beat_counts_t;

task automatic beat_read_counts(output beat_counts_t counts);
  logic [31:0] value;
  reg_read(DOF_FRAMES_STARTED_OFFSET, value);
  counts.started = int'(value);
  reg_read(DOF_FRAMES_COMPLETE_OFFSET, value);
  counts.complete = int'(value);
  reg_read(DOF_FRAMES_TRUNCATED_OFFSET, value);
  counts.truncated = int'(value);
  reg_read(DOF_FRAMES_ABORTED_OFFSET, value);
  counts.aborted = int'(value);
  reg_read(DOF_FRAMES_DROPPED_OFFSET, value);
  counts.dropped = int'(value);
  reg_read(DOF_FRAMES_NO_REF_OFFSET, value);
  counts.no_reference = int'(value);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, value);
  counts.rejected = int'(value);
  reg_read(DOF_SHORT_LINES_OFFSET, value);
  counts.short_lines = int'(value);
  reg_read(DOF_LONG_LINES_OFFSET, value);
  counts.long_lines = int'(value);
  reg_read(DOF_EXTRA_ROWS_OFFSET, value);
  counts.extra_rows = int'(value);
  reg_read(DOF_STRAY_PIXELS_OFFSET, value);
  counts.stray = value;
endtask

function automatic void beat_compare(string name, int actual, int expected, string when);
  if (actual != expected) begin
    fail($sformatf("%s grew by %0d %s, expected %0d", name, actual, when, expected));
  end
endfunction

// counters as read before the abort, compared as growth
beat_counts_t beat_before;

task automatic beat_check_counts(beat_counts_t expected, string when);
  beat_counts_t now;
  beat_read_counts(now);
  beat_compare("FRAMES_STARTED", now.started - beat_before.started, expected.started, when);
  beat_compare("FRAMES_COMPLETE", now.complete - beat_before.complete, expected.complete, when);
  beat_compare("FRAMES_TRUNCATED", now.truncated - beat_before.truncated, expected.truncated, when);
  beat_compare("FRAMES_ABORTED", now.aborted - beat_before.aborted, expected.aborted, when);
  beat_compare("FRAMES_DROPPED", now.dropped - beat_before.dropped, expected.dropped, when);
  beat_compare("FRAMES_NO_REF", now.no_reference - beat_before.no_reference, expected.no_reference,
               when);
  beat_compare("FRAMES_REJECTED", now.rejected - beat_before.rejected, expected.rejected, when);
  beat_compare("SHORT_LINES", now.short_lines - beat_before.short_lines, expected.short_lines,
               when);
  beat_compare("LONG_LINES", now.long_lines - beat_before.long_lines, expected.long_lines, when);
  beat_compare("EXTRA_ROWS", now.extra_rows - beat_before.extra_rows, expected.extra_rows, when);
  beat_compare("STRAY_PIXELS", int'(now.stray - beat_before.stray), int'(expected.stray), when);
  beat_before = now;
endtask

task automatic beat_wait_quiet(string when);
  logic [31:0] quiet_mask;
  logic [31:0] status;
  longint unsigned limit;
  quiet_mask = DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK;
  limit = cycle + frame_limit(2 * test_case.height);
  while (!u_stream.idle() && cycle < limit) @(posedge clk);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & quiet_mask) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the abort %s", status, when));
      finish_test();
    end
    repeat (8) @(posedge clk);
  end
  repeat (8) @(posedge clk);
endtask

// INT_STATUS against the expected bits, of which those in free may read either way
task automatic beat_check_interrupts(logic [31:0] expected, logic [31:0] free, string when);
  logic [31:0] status;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & ~free) !== (expected & ~free)) begin
    fail($sformatf("INT_STATUS 0x%08h %s, expected 0x%08h", status, when, expected));
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);
endtask

int beat_number = 0;

// A frame without a reference after the abort, unless one has already run, and a frame against
// it that must equal the model
task automatic beat_recover(bit fresh_done, string when);
  dof_tb_expect fresh;
  dof_tb_expect next;
  int stream;
  if (!fresh_done) begin
    stream = beat_clean_frame(1, 2);
    fresh  = expect_end(test_case, layout, stream, 1, beat_number, DOF_OUTCOME_NO_REFERENCE);
    beat_number++;
  end
  stream = beat_clean_frame(2, vblank_lines);
  next   = expect_end(test_case, layout, stream, 2, beat_number, DOF_OUTCOME_COMPLETE);
  beat_number++;
  if (!fresh_done) check_end(fresh);
  check_end(next);
  wait_idle();
  check_log_empty();
  beat_read_counts(beat_before);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);
  $display("recovered %s", when);
endtask

// The beats of the aborted input that were accepted before the ABORT and still held are
// counted as stray, and every beat from the ABORT on as well. The front end takes beats in
// order, so the held beats are the last ones before the ABORT, and the line ends and line
// starts before them were counted as the frame's lines or as extra rows. A start beat that
// was taken can still hold its pixel in the input buffer, so it may be among them.
function automatic beat_counts_t beat_expected(int first_index, int early_beats, int held,
                                               int memory_starts);
  beat_counts_t expected;
  int taken_beats;
  int starts;
  expected = '{default: 0};
  taken_beats = early_beats - held;
  starts = 0;
  // the first start beat meets an idle front end and is taken at once
  for (int index = first_index; index < first_index + early_beats; index++) begin
    if (beats_taken[index].user && (index == first_index || index < first_index + taken_beats))
    begin
      starts++;
    end
    if (index >= first_index + taken_beats) continue;
    if (beats_taken[index].short_end) expected.short_lines++;
    if (beats_taken[index].kind == BEAT_EXTRA && beats_taken[index].column == 0) begin
      expected.extra_rows++;
    end
  end
  expected.started = starts + memory_starts;
  expected.aborted = starts + memory_starts;
  return expected;
endfunction

// beats from the ABORT on that continue an extra row begun before it
function automatic int beat_continued(int first_index, int early_beats);
  int count;
  count = 0;
  for (int index = first_index + early_beats; index < beats_taken.size(); index++) begin
    if (beats_taken[index].kind != BEAT_EXTRA || beats_taken[index].column == 0) continue;
    for (int line = first_index; line < first_index + early_beats; line++) begin
      if (beats_taken[line].kind == BEAT_EXTRA && beats_taken[line].column == 0 &&
          beats_taken[line].row == beats_taken[index].row) begin
        count++;
      end
    end
  end
  return count;
endfunction

task automatic beat_account(int first_index, longint unsigned abort_cycle, bit late_start,
                            int memory_starts, string when);
  beat_counts_t now;
  beat_counts_t expected;
  beat_counts_t candidate;
  logic [31:0] interrupts;
  logic [31:0] free;
  int early_beats;
  int late_beats;
  int continued;
  int held;
  int stray_after;
  int extra_after;
  early_beats = 0;
  late_beats  = 0;
  for (int index = first_index; index < beats_taken.size(); index++) begin
    if (beats_taken[index].cycle < abort_cycle) early_beats++;
    else late_beats++;
  end
  beat_read_counts(now);
  stray_after = int'(now.stray - beat_before.stray);

  free = 32'h0;
  if (late_start) begin
    // the start beat came after the drain, so nothing was dropped
    held = 0;
    expected = '{default: 0};
    expected.started = 1;
    expected.no_reference = 1;
  end else begin
    // The later beats of an extra row begun before the ABORT may count as beats of that row
    // rather than as stray input, because the specification does not say which. Either is
    // taken, but for every such beat alike.
    continued = beat_continued(first_index, early_beats);
    held = stray_after - late_beats;
    expected = beat_expected(first_index, early_beats, (held < 0) ? 0 : held, memory_starts);
    extra_after = now.extra_rows - beat_before.extra_rows;
    if (continued != 0 && (held < 0 || expected.extra_rows != extra_after)) begin
      candidate = beat_expected(first_index, early_beats, held + continued, memory_starts);
      if (held + continued >= 0 && held + continued <= early_beats &&
          candidate.extra_rows == extra_after) begin
        held += continued;
        expected = candidate;
        $display("the %0d later beats of an extra row begun before the ABORT %s are not stray",
                 continued, when);
      end
    end
    if (held < 0 || held > early_beats) begin
      fail($sformatf(
           "STRAY_PIXELS grew by %0d %s: %0d beats from the ABORT on and %0d before it",
           stray_after,
           when,
           late_beats,
           early_beats
           ));
    end
    expected.stray = stray_after;
  end
  beat_check_counts(expected, when);

  interrupts = (expected.aborted != 0 ? DOF_INT_FRAME_MASK : 32'h0) |
      (expected.stray != 0 ? DOF_INT_STRAY_MASK : 32'h0) |
      (expected.short_lines != 0 ? DOF_INT_LINE_MASK : 32'h0) |
      (expected.extra_rows != 0 ? DOF_INT_EXTRA_ROWS_MASK : 32'h0) |
      (expected.started > 1 ? DOF_INT_TRUNCATED_MASK : 32'h0);
  // a start beat that still waits when the ABORT lands may already have cut the frame
  foreach (beats_taken[index]) begin
    if (index > first_index && beats_taken[index].user && beats_taken[index].cycle < abort_cycle &&
        expected.started < 2) begin
      free |= DOF_INT_TRUNCATED_MASK;
    end
  end
  if (late_start) interrupts = 32'h0;
  beat_check_interrupts(interrupts, free, when);
  $display("ABORT %s at cycle %0d: %0d beats before it and %0d from it on, %0d held, %0d started",
           when, abort_cycle, early_beats, late_beats, held, expected.started);
  beat_number += expected.started;
  reg_expect(DOF_STATUS_OFFSET, field(beat_number, DOF_STATUS_NEXT_FRAME_SHIFT), {
             "STATUS after the abort ", when}, DOF_STATUS_NEXT_FRAME_MASK);
endtask

task automatic beat_wait_drain(string when);
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(2 * test_case.height);
  while (!u_stream.idle() && cycle < limit) @(posedge clk);
  do begin
    reg_read(DOF_STATUS_OFFSET, status);
  end while ((status & DOF_STATUS_DRAINING_MASK) != 0 && cycle < limit);
  if ((status & DOF_STATUS_DRAINING_MASK) != 0) begin
    fail($sformatf("STATUS 0x%08h still shows DRAINING long after the abort %s", status, when));
    finish_test();
  end
  repeat (8) @(posedge clk);
endtask

// One ABORT placed offset cycles after the phase's beat. Case frame 1 is the aborted input,
// and case frames 1 and 2 follow as a frame without a reference and one against the model.
task automatic beat_iteration(string phase, int offset);
  dof_tb_expect fresh;
  beat_shape_t shape;
  longint unsigned abort_cycle;
  longint unsigned beat_cycle;
  logic [31:0] value;
  string when;
  int first_index;
  int frame_stream;
  int target_stream;
  int row;
  int column;
  bit idle_start;
  bit late_start;
  when = $sformatf("%0d cycles after the %s beat", offset, phase);
  shape = beat_shape(2 * line_period, line_period - test_case.width);
  row = 0;
  column = 0;
  case (phase)
    "start": shape.hblank = 0;
    "mid_row": begin
      row = 3;
      column = test_case.width / 2;
    end
    "row_end": begin
      row = 3;
      column = test_case.width - 1;
    end
    "frame_end": begin
      row = test_case.height - 1;
      column = test_case.width - 1;
    end
    "short_pad": begin
      shape.short_row = 3;
      shape.short_length = 4;
      shape.row_gap_row = 4;
      shape.row_gap = 2;
      row = 4;
    end
    "extra_rows": begin
      shape.extra_rows = 2;
      shape.row_gap_row = test_case.height;
      shape.row_gap = 4;
      row = test_case.height;
    end
    "extra_second": begin
      shape.extra_rows = 2;
      shape.row_gap_row = test_case.height;
      shape.row_gap = 4;
      row = test_case.height + 1;
    end
    "start_waits": begin
      shape.cut_rows   = 3;
      shape.cut_pixels = 1;
    end
    default: begin
      fail($sformatf("unknown phase %s", phase));
      finish_test();
    end
  endcase

  first_index   = beats_taken.size();
  frame_stream  = beat_queue_frame(test_case, 1, shape);
  target_stream = frame_stream;
  if (phase == "start_waits") begin
    target_stream = beat_queue_frame(test_case, 1, beat_shape(0, line_period - test_case.width));
  end

  // with the ABORT at or before an idle start the frame may start only after the drain
  idle_start  = phase == "start" && offset <= 0;
  rows_paused = !idle_start;
  if (idle_start) begin
    fresh = expect_end(test_case, layout, frame_stream, 1, beat_number, DOF_OUTCOME_NO_REFERENCE);
  end
  beat_timed_abort(target_stream, row, column, offset, abort_cycle, beat_cycle);

  late_start = 1'b0;
  if (idle_start) begin
    beat_wait_drain(when);
    reg_read(DOF_FRAMES_STARTED_OFFSET, value);
    late_start = offset < 0 && value[15:0] == 16'(beat_before.started + 1);
  end
  if (late_start) check_end(fresh);
  else beat_wait_quiet(when);
  beat_account(first_index, abort_cycle, late_start, 0, when);
  check_error_bits(32'h0, {"after the abort ", when});

  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  beat_recover(late_start, when);
endtask

longint unsigned source_beat_cycles[$];

always @(posedge clk) begin
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rid == 2'(DOF_AXI_ID_SOURCE)) begin
    source_beat_cycles.push_back(cycle);
  end
end

// A memory-source frame whose source read beats are held by the memory from beat source_beat
// on. The ABORT write completes offset cycles after that beat, which the memory presents in
// the cycle after the hold is released, with band reads held until then.
task automatic beat_memory_iteration(int source_beat, int offset);
  logic [31:0] unused;
  logic error;
  longint unsigned release_cycle;
  longint unsigned abort_cycle;
  longint unsigned beat_cycle;
  string when;
  int first_index;
  int first_source;
  int stream;
  when = $sformatf("%0d cycles after source beat %0d", offset, source_beat);
  first_index = beats_taken.size();
  first_source = source_beat_cycles.size();
  rows_paused = 1'b1;
  u_dram.hold[DOF_AXI_ID_SOURCE] = 1'b1;
  start_frame(1, 0, 1'b1, beat_number, stream);

  // let the frame's beats through up to the chosen one
  forever begin
    @(negedge clk);
    if (source_beat_cycles.size() - first_source +
            ((m_axi_rvalid && m_axi_rid == 2'(DOF_AXI_ID_SOURCE)) ? 1 : 0) >= source_beat) begin
      break;
    end
    u_dram.hold[DOF_AXI_ID_SOURCE] = 1'b0;
  end
  u_dram.hold[DOF_AXI_ID_SOURCE] = 1'b1;
  u_dram.hold[DOF_AXI_ID_BAND]   = 1'b1;
  while (!(u_dram.read_beats[DOF_AXI_ID_SOURCE].size() != 0 &&
           u_dram.read_beats[DOF_AXI_ID_SOURCE][0].due + 4 <= u_dram.cycle)) begin
    @(negedge clk);
  end
  repeat (4) @(negedge clk);
  if (m_axi_rvalid) fail($sformatf("read data presented while the memory holds it %s", when));

  if (offset < 0) begin
    fork
      u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
    join_none
    repeat (-offset) @(negedge clk);
    release_cycle = cycle;
    u_dram.hold[DOF_AXI_ID_SOURCE] = 1'b0;
    wait fork;
  end else begin
    release_cycle = cycle;
    u_dram.hold[DOF_AXI_ID_SOURCE] = 1'b0;
    repeat (offset) @(negedge clk);
    u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  end
  if (error) fail("ABORT write returned pslverr");
  abort_cycle = u_apb.done_cycle;
  repeat (4) @(posedge clk);
  u_dram.hold[DOF_AXI_ID_BAND] = 1'b0;

  beat_cycle = 0;
  for (int index = first_source; index < source_beat_cycles.size(); index++) begin
    if (source_beat_cycles[index] > release_cycle) begin
      beat_cycle = source_beat_cycles[index];
      break;
    end
  end
  if (beat_cycle != release_cycle + 1 || longint'(abort_cycle) - longint'(beat_cycle) != offset)
  begin
    fail($sformatf(
         "ABORT completed at cycle %0d, source beat at %0d after its release at %0d, wanted %0d",
         abort_cycle,
         beat_cycle,
         release_cycle,
         offset
         ));
  end

  beat_wait_quiet(when);
  check_no_requests(abort_cycle, cycle, when);
  beat_account(first_index, abort_cycle, 1'b0, 1, when);
  check_error_bits(32'h0, {"after the abort ", when});
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  beat_memory_recover(when);
endtask

task automatic beat_memory_recover(string when);
  dof_tb_expect fresh;
  dof_tb_expect next;
  int stream;
  start_frame(1, 0, 1'b1, beat_number, stream);
  fresh = expect_end(test_case, layout, stream, 1, beat_number, DOF_OUTCOME_NO_REFERENCE);
  beat_number++;
  check_end(fresh);
  start_frame(2, 0, 1'b1, beat_number, stream);
  next = expect_end(test_case, layout, stream, 2, beat_number, DOF_OUTCOME_COMPLETE);
  beat_number++;
  check_end(next);
  wait_idle();
  check_log_empty();
  beat_read_counts(beat_before);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);
  $display("recovered %s", when);
endtask

// +phase names the beat, +first_offset and +last_offset the cycles of the ABORT after it
task automatic test_abort_beat();
  dof_tb_expect frame;
  string phase;
  int first_offset;
  int last_offset;
  int source_beat;
  int stream;
  bit memory_source;
  phase = "start";
  source_beat = 0;
  first_offset = -3;
  last_offset = 3;
  void'($value$plusargs("phase=%s", phase));
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  void'($value$plusargs("source_beat=%d", source_beat));
  memory_source = phase == "memory";
  setup_recovery(memory_source);

  // one whole frame, so that the first ABORT meets an idle engine with a reference
  if (memory_source) start_frame(0, 0, 1'b1, 0, stream);
  else stream = beat_clean_frame(0, first_vblank_lines);
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  beat_number = 1;
  check_end(frame);
  wait_idle();
  check_log_empty();
  beat_read_counts(beat_before);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    if (memory_source) beat_memory_iteration(source_beat, offset);
    else beat_iteration(phase, offset);
  end
endtask
