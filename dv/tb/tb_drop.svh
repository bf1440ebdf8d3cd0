// cut, dropped and aborted frames in quick succession

// Beats of one frame go straight into the source, so that a frame can follow the one before
// it without blanking. A frame of zero rows and one pixel is a lone start beat.
function automatic int drop_queue(dof_tb_case frame_case, int case_frame, int unsigned first_gap,
                                  int unsigned hblank, int rows, int cut_pixels = 0,
                                  int short_row = -1, int short_length = 0);
  logic [15:0] pixels[$];
  int stream;
  int width;
  int length;
  stream = next_stream++;
  pixels = frame_case.frame[case_frame].pixels;
  width  = frame_case.width;
  for (int row = 0; row < rows; row++) begin
    length = (row == short_row) ? short_length : width;
    for (int column = 0; column < length; column++) begin
      u_stream.push(pixels[row*width+column], row == 0 && column == 0, column == length - 1,
                    (column != 0) ? 0 : (row == 0) ? first_gap : hblank, stream, row);
    end
  end
  for (int column = 0; column < cut_pixels; column++) begin
    u_stream.push(pixels[rows*width+column], rows == 0 && column == 0, 1'b0,
                  (column != 0) ? 0 : (rows == 0) ? first_gap : hblank, stream, rows);
  end
  return stream;
endfunction

// a frame without a reference cut after rows and pixels, its interrupted line padded
function automatic dof_tb_expect drop_expect_cut(dof_tb_case frame_case, int stream, int case_frame,
                                                 int number, logic [31:0] outcome, int rows,
                                                 int cut_pixels);
  dof_tb_expect frame;
  int width;
  width = frame_case.width;
  frame = new(frame_case, layout, case_frame, number, int'(outcome), 1'b1);
  frame.stream = stream;
  if (cut_pixels > 0) begin
    for (int column = cut_pixels; column < width; column++) begin
      frame.pixels[rows*width+column] = frame.pixels[rows*width+cut_pixels-1];
    end
    rows++;
  end
  frame.rows = rows;
  frame.name = $sformatf("%s frame %0d cut to %0d rows (number %0d)", frame_case.name, case_frame,
                         rows, number);
  return frame;
endfunction

// fixed memory latency, unless the run sets one
function automatic void drop_fast_memory(int unsigned latency);
  if (!$test$plusargs("lat_min") && !$test$plusargs("fixed_latency")) begin
    u_dram.latency_min   = latency;
    u_dram.latency_max   = latency;
    u_dram.ready_percent = 100;
    u_dram.gap_percent   = 0;
  end
  $display("dram latency now %0d to %0d", u_dram.latency_min, u_dram.latency_max);
endfunction

// Every LAST_FRAME value that the poll caught must be one of the records of the test. Records
// a few cycles apart can fall between two reads, so a missing one is only reported.
function automatic void drop_check_records(logic [31:0] records[$]);
  bit known;
  foreach (last_frame_seen[index]) begin
    known = last_frame_seen[index] == 32'h0;
    foreach (records[record_index]) if (records[record_index] === last_frame_seen[index]) known = 1;
    if (!known)
      fail($sformatf(
           "LAST_FRAME read 0x%08h, which no frame of the test ends with", last_frame_seen[index]));
  end
  foreach (records[index]) begin
    $display("LAST_FRAME 0x%08h %s", records[index], (find_last_frame(records[index]
             ) >= 0) ? "seen" : "not caught by the poll");
  end
endfunction

// records, counters and the idle engine at the end
task automatic drop_check_errors(logic [31:0] allowed, logic [31:0] required, string when);
  logic [31:0] status;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & required) != required ||
      (status & DOF_INT_ERROR_MASK & ~(allowed | required)) != 0) begin
    fail($sformatf(
         "INT_STATUS 0x%08h %s, error bits 0x%08h required and 0x%08h allowed",
         status,
         when,
         required,
         allowed
         ));
  end
endtask

task automatic drop_finish(int started, int complete, int truncated, int aborted, int dropped,
                           int no_reference, int short_lines, int unsigned stray, bit reference,
                           logic [31:0] allowed_errors, logic [31:0] required_errors);
  wait_idle();
  check_log_empty();
  check_counters_all(started, complete, truncated, aborted, dropped, no_reference, 0, "at the end");
  check_stream_counters(short_lines, 0, 0, stray, "at the end");
  drop_check_errors(allowed_errors, required_errors, "at the end");
  reg_expect(DOF_STATUS_OFFSET, (reference ? DOF_STATUS_REF_VALID_MASK : 32'h0) | field(
             started, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS at the end");
endtask

task automatic drop_start_poll();
  last_frame_seen.delete();
  u_apb.gap_percent = 0;
  watch_last_frame  = 1'b1;
  fork
    poll_last_frame();
  join_none
endtask

// Frame 0 whole, two lone start beats, the first 10 cycles after frame 0's last pixel, then
// frame 3 at once. Frames 1 and 2 are dropped while frame 0 is in the back end, and the band
// reads of frame 1 are still in flight when frame 2 is dropped.
task automatic test_drop_two_beats();
  dof_tb_expect frames[$];
  dof_tb_expect dropped[$];
  logic [31:0] records[$];
  int hblank;
  int stream;
  setup_recovery(1'b0);
  drop_fast_memory(40);
  hblank = 0;

  stream = drop_queue(test_case, 0, first_vblank_lines * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  // a gap of 9 idle cycles puts the beat 10 cycles after the last pixel
  stream = drop_queue(test_case, 1, 9, hblank, 0, 1);
  dropped.push_back(drop_expect_cut(test_case, stream, 1, 1, DOF_OUTCOME_DROPPED, 0, 1));
  stream = drop_queue(test_case, 2, 0, hblank, 0, 1);
  dropped.push_back(drop_expect_cut(test_case, stream, 2, 2, DOF_OUTCOME_DROPPED, 0, 1));
  stream = drop_queue(test_case, 3, 0, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 3, 3, DOF_OUTCOME_NO_REFERENCE));

  drop_start_poll();
  check_end(frames[0]);
  foreach (dropped[index]) check_frame_pyramid(dropped[index]);
  check_end(frames[1]);
  watch_last_frame = 1'b0;

  // the frame after it is queued once it has ended, so that it is never pending
  stream = drop_queue(test_case, 4, 2 * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 4, 4, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  records = '{
      record(0, DOF_OUTCOME_NO_REFERENCE),
      record(1, DOF_OUTCOME_DROPPED),
      record(2, DOF_OUTCOME_DROPPED),
      record(3, DOF_OUTCOME_NO_REFERENCE)
  };
  drop_check_records(records);
  drop_finish(5, 1, 0, 0, 2, 2, 0, 0, 1'b1, DOF_INT_TRUNCATED_MASK, DOF_INT_DROPPED_MASK);
endtask

// Frame 0 whole, three lone start beats back to back, then frame 4 at once. Each one-row
// frame is dropped before its band entry is ready.
task automatic test_drop_three_beats();
  dof_tb_expect frames[$];
  dof_tb_expect dropped[$];
  logic [31:0] records[$];
  int hblank;
  int stream;
  setup_recovery(1'b0);
  drop_fast_memory(40);
  hblank = 0;

  stream = drop_queue(test_case, 0, first_vblank_lines * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  for (int number = 1; number <= 3; number++) begin
    stream = drop_queue(test_case, number, (number == 1) ? 9 : 0, hblank, 0, 1);
    dropped.push_back(drop_expect_cut(test_case, stream, number, number, DOF_OUTCOME_DROPPED, 0, 1
                      ));
  end
  stream = drop_queue(test_case, 4, 0, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 4, 4, DOF_OUTCOME_NO_REFERENCE));

  drop_start_poll();
  check_end(frames[0]);
  foreach (dropped[index]) check_frame_pyramid(dropped[index]);
  check_end(frames[1]);
  watch_last_frame = 1'b0;

  // the frame after it is queued once it has ended, so that it is never pending
  stream = drop_queue(test_case, 5, 2 * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 5, 5, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  records = '{
      record(0, DOF_OUTCOME_NO_REFERENCE),
      record(1, DOF_OUTCOME_DROPPED),
      record(2, DOF_OUTCOME_DROPPED),
      record(3, DOF_OUTCOME_DROPPED),
      record(4, DOF_OUTCOME_NO_REFERENCE)
  };
  drop_check_records(records);
  drop_finish(6, 1, 0, 0, 3, 2, 0, 0, 1'b1, DOF_INT_TRUNCATED_MASK, DOF_INT_DROPPED_MASK);
endtask

// Five frames 20 cycles apart, frames 1 and 3 cut after six rows and three pixels. Frames 1
// to 3 are dropped while frame 0 is in the back end, so frame 4 starts with frame 0 still
// there.
task automatic test_drop_four_starts();
  dof_tb_expect frames[$];
  dof_tb_expect dropped[$];
  logic [31:0] records[$];
  int hblank;
  int stream;
  int rows;
  int pixels;
  setup_recovery(1'b0);
  drop_fast_memory(40);
  hblank = 0;

  stream = drop_queue(test_case, 0, first_vblank_lines * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  for (int number = 1; number <= 3; number++) begin
    rows   = (number == 2) ? test_case.height : 6;
    pixels = (number == 2) ? 0 : 3;
    stream = drop_queue(test_case, number, 20, hblank, rows, pixels);
    dropped.push_back(drop_expect_cut(
                      test_case, stream, number, number, DOF_OUTCOME_DROPPED, rows, pixels));
  end
  stream = drop_queue(test_case, 4, 20, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 4, 4, DOF_OUTCOME_NO_REFERENCE));

  drop_start_poll();
  check_end(frames[0]);
  foreach (dropped[index]) check_frame_pyramid(dropped[index]);
  check_end(frames[1]);
  watch_last_frame = 1'b0;

  // the frame after it is queued once it has ended, so that it is never pending
  stream = drop_queue(test_case, 5, 2 * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 5, 5, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  records = '{
      record(0, DOF_OUTCOME_NO_REFERENCE),
      record(1, DOF_OUTCOME_DROPPED),
      record(2, DOF_OUTCOME_DROPPED),
      record(3, DOF_OUTCOME_DROPPED),
      record(4, DOF_OUTCOME_NO_REFERENCE)
  };
  drop_check_records(records);
  drop_finish(6, 1, 0, 0, 3, 2, 0, 0, 1'b1, DOF_INT_TRUNCATED_MASK, DOF_INT_DROPPED_MASK);
endtask

// ABORT while the front end pads the short row 2 of frame 2, whose later rows must be counted
// as stray. Frame 1 is cut after four rows by frame 2 about 20,000 cycles later.
task automatic test_drop_abort_padding();
  dof_tb_expect frames[$];
  dof_tb_expect cut;
  logic [31:0] status;
  logic [31:0] unused;
  logic [31:0] stray;
  logic [31:0] short_lines;
  logic error;
  longint unsigned row_start;
  longint unsigned abort_cycle;
  longint unsigned tlast_cycle;
  int hblank;
  int short_length;
  int stream;
  int cut_stream;
  int abort_stream;
  bit cut_ended;
  int index;

  // An ABORT one cycle after the tlast beat can still find that beat in the front end's input,
  // before the padding starts, so the default lands it two cycles later.
  int offset = 3;
  setup_recovery(1'b0);
  drop_fast_memory(4);
  hblank = line_period - test_case.width;
  short_length = test_case.width / 2;
  if (test_case.cut_frame != 1 || test_case.cut_rows != 4) begin
    fail($sformatf("case %s has no cut of frame 1 after 4 rows", case_name));
    return;
  end

  stream = drop_queue(test_case, 0, first_vblank_lines * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  cut_stream = drop_queue(test_case, 1, vblank_lines * line_period, hblank, 4);
  cut = expect_end(test_case, layout, cut_stream, 1, 1, DOF_OUTCOME_TRUNCATED, 1'b1);
  void'($value$plusargs("pad_offset=%d", offset));
  abort_stream = drop_queue(test_case, 2, 20000, 20, test_case.height, 0, 2, short_length);
  check_end(frames[0]);

  // abort timed from the short row's first beat
  u_apb.gap_percent = 0;
  forever begin
    @(negedge clk);
    if (s_axis_tvalid && u_stream.current.frame == abort_stream && u_stream.current.row == 2) break;
  end
  row_start = cycle;
  while (cycle + 1 < row_start + longint'(short_length) + longint'(offset) - 1) @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  if (error) fail("ABORT write returned pslverr");
  abort_cycle = u_apb.done_cycle;
  rows_paused = 1'b1;
  wait_row_accepted(abort_stream, 2);
  tlast_cycle = u_stream.row_end[abort_stream][2];
  $display("short row tlast accepted at cycle %0d, ABORT took effect at cycle %0d", tlast_cycle,
           abort_cycle);
  if (abort_cycle != tlast_cycle + 64'(offset)) begin
    fail($sformatf(
         "the ABORT took effect %0d cycles after the tlast beat, wanted %0d",
         longint'(abort_cycle) - longint'(tlast_cycle),
         offset
         ));
  end

  // frame 1 ends truncated when its last flow row has completed by the abort's cycle
  index = scoreboard.find_finished(cut_stream, 1);
  cut_ended = index >= 0 && scoreboard.finished[index].done[3] <= abort_cycle;
  $display("frame 1 %s before the abort", cut_ended ? "ended" : "did not end");

  // the padding has ended by row 4
  while (!(s_axis_tvalid && u_stream.current.frame == abort_stream && u_stream.current.row >= 4)) begin
    @(posedge clk);
  end
  while (u_stream.busy()) begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & DOF_STATUS_FRONT_BUSY_MASK) != 0) begin
      fail($sformatf(
           "STATUS 0x%08h at cycle %0d, while the aborted frame's later rows arrive", status, cycle
           ));
      break;
    end
  end
  wait_stream_done();
  wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK,
                 "in the padding of a short line");
  // Beats of the short row that the front end still held at the abort may count as well. Its
  // tlast beat is then dropped too, and the row is not counted as a short line.
  reg_read(DOF_STRAY_PIXELS_OFFSET, stray);
  reg_read(DOF_SHORT_LINES_OFFSET, short_lines);
  $display("STRAY_PIXELS %0d, %0d beats from the abort on, SHORT_LINES %0d", stray, beats_since(
           abort_cycle), short_lines);
  if (stray < beats_since(
          abort_cycle
      ) || stray > beats_since(
          u_stream.first_accept[abort_stream]
      )) begin
    fail($sformatf(
         "STRAY_PIXELS %0d after the rows that follow the abort, expected %0d to %0d",
         stray,
         beats_since(
             abort_cycle
         ),
         beats_since(
             u_stream.first_accept[abort_stream]
         )
         ));
  end
  if (short_lines > 1 || (short_lines == 0 && stray == beats_since(abort_cycle))) begin
    fail($sformatf("SHORT_LINES %0d with %0d stray beats after the abort", short_lines, stray));
  end
  reg_expect(DOF_LAST_FRAME_OFFSET, record(2, DOF_OUTCOME_ABORTED), "LAST_FRAME after the abort");
  reg_expect(DOF_STATUS_OFFSET, field(3, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the abort and the stray rows");
  check_counters_all(3, 0, cut_ended ? 1 : 0, cut_ended ? 1 : 2, 0, 1, 0, "after the abort");
  if (cut_ended) begin
    check_words(cut);
    check_frame_statistics(cut);
    check_frame_pyramid(cut);
  end
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);

  stream = drop_queue(test_case, 3, 2 * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 3, 3, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[1]);
  stream = drop_queue(test_case, 4, 2 * line_period, hblank, test_case.height);
  frames.push_back(expect_end(test_case, layout, stream, 4, 4, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  drop_finish(5, 1, cut_ended ? 1 : 0, cut_ended ? 1 : 2, 0, 2, short_lines, stray, 1'b1, 32'h0,
              32'h0);
endtask

// expected counters of the sweep
typedef struct {
  int started;
  int complete;
  int truncated;
  int aborted;
  int dropped;
  int no_reference;
  int unsigned stray;
} drop_counts_t;

drop_counts_t drop_counts;

// case and FLOW_CFG of a round, while idle
task automatic drop_use_case(string name, inout int case_frame);
  logic [31:0] flow_cfg;
  wait_idle();
  check_log_empty();
  test_case = load_case(name);
  if (test_case == null) finish_test();
  void'(read_random_settings({case_root, "/", name, "/cfg"}));
  case_frame = 1 + (case_frame - 1) % (test_case.frames - 1);
  layout = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  layout.add_regions(u_dram.memory);
  scoreboard.layout = layout;
  line_period = case_line_period(test_case);
  program_config(test_case, layout, 1'b0);
  flow_cfg = dp_flow_cfg(case_frame);
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg);
  $display("sweep case %s, FLOW_CFG 0x%08h of frame %0d, line period %0d", test_case.summary(),
           flow_cfg, case_frame, line_period);
endtask

// records after a round
task automatic drop_check_counts(logic [31:0] last_frame, bit reference, string when);
  wait_idle();
  check_counters_all(drop_counts.started, drop_counts.complete, drop_counts.truncated,
                     drop_counts.aborted, drop_counts.dropped, drop_counts.no_reference, 0, when);
  reg_expect(DOF_STRAY_PIXELS_OFFSET, drop_counts.stray, {"STRAY_PIXELS ", when});
  reg_expect(DOF_LAST_FRAME_OFFSET, last_frame, {"LAST_FRAME ", when});
  reg_expect(DOF_STATUS_OFFSET, (reference ? DOF_STATUS_REF_VALID_MASK : 32'h0) | field(
             drop_counts.started, DOF_STATUS_NEXT_FRAME_SHIFT), {"STATUS ", when});
endtask

typedef enum int {
  DROP_NO_ABORT,
  DROP_ABORT_ANYWHERE,
  DROP_ABORT_IN_PADDING
} drop_abort_e;

// A head frame H, whole or cut by the first short frame, one to five short frames and a whole
// frame P, sent back to back. Every short frame must be dropped while H is in the back end. H
// has no reference, so that its words are 0. P and then Q, against P, end the round.
task automatic drop_round(string name, int case_frame, int burst, bit reference,
                          drop_abort_e abort_kind, int unsigned latency);
  dof_tb_expect head;
  dof_tb_expect cut[$];
  dof_tb_expect whole;
  dof_tb_expect valid;
  logic [31:0] unused;
  logic [31:0] stray;
  logic error;
  longint unsigned abort_cycle;
  longint unsigned last_start;
  longint unsigned target;
  string when;
  int width;
  int height;
  int stream;
  int head_stream;
  int clean_stream;
  int head_rows;
  int head_pixels;
  int rows;
  int pixels;
  int gap;
  int short_row;
  int offset;
  int index;
  int first_number;
  int dropped_before;
  int started_before;
  bit head_ended;
  logic [31:0] counts[2];
  drop_use_case(name, case_frame);
  u_dram.latency_min = latency;
  u_dram.latency_max = latency + latency / 2;
  width = test_case.width;
  height = test_case.height;
  when = $sformatf(
      "after the round of %s frame %0d, %0d short frames, %s reference, %s",
      name,
      case_frame,
      burst,
      reference ? "with" : "without",
      abort_kind.name()
  );
  $display("round: %s", when);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);

  // head frame, one pixel per cycle
  first_number = drop_counts.started;
  head_rows = reference ? height : 1 + $urandom % (height - 1);
  head_pixels = reference ? 0 : $urandom % width;
  head_stream = drop_queue(test_case, case_frame - 1, 8, 0, head_rows, head_pixels);
  $display("head frame %0d: %0d rows and %0d pixels", first_number, head_rows, head_pixels);
  if (reference) begin
    head = expect_end(test_case, layout, head_stream, case_frame - 1, first_number,
                      DOF_OUTCOME_NO_REFERENCE);
  end else begin
    head = drop_expect_cut(
        test_case,
        head_stream,
        case_frame - 1,
        first_number,
        DOF_OUTCOME_TRUNCATED,
        head_rows,
        head_pixels
    );
    scoreboard.expect_rows(head_stream, first_number, width, head.rows, layout);
  end
  drop_counts.started++;

  // short frames of up to two rows, back to back or a few cycles apart
  for (int frame = 0; frame < burst; frame++) begin
    rows = $urandom % 3;
    // A row of WIDTH pixels without tlast is left out, because the specification does not
    // say whether a start beat after it ends a long line.
    pixels = (rows == 0) ? 1 + $urandom % (width - 1) : $urandom % width;
    gap = ($urandom % 2 == 0) ? 0 : $urandom % 16;
    stream = drop_queue(test_case, (case_frame + frame) % test_case.frames, gap, 0, rows, pixels);
    $display("short frame %0d: %0d rows and %0d pixels after %0d idle cycles", drop_counts.started,
             rows, pixels, gap);
    cut.push_back(drop_expect_cut(
                  test_case,
                  stream,
                  (case_frame + frame) % test_case.frames,
                  drop_counts.started,
                  DOF_OUTCOME_DROPPED,
                  rows,
                  pixels
                  ));
    drop_counts.started++;
  end

  // P, with a short row 2 for an abort in its padding
  short_row = (abort_kind == DROP_ABORT_IN_PADDING) ? 2 : -1;
  clean_stream =
      drop_queue(test_case, case_frame - 1, $urandom % 8, 0, height, 0, short_row, width / 2);
  whole = expect_end(test_case, layout, clean_stream, case_frame - 1, drop_counts.started,
                     DOF_OUTCOME_NO_REFERENCE);
  drop_counts.started++;

  if (abort_kind != DROP_NO_ABORT) begin
    u_apb.gap_percent = 0;
    if (abort_kind == DROP_ABORT_IN_PADDING) begin
      offset = 1 + $urandom % (width / 2);
      forever begin
        @(negedge clk);
        if (s_axis_tvalid && u_stream.current.frame == clean_stream && u_stream.current.row == 2)
          break;
      end
      target = cycle + 64'(width / 2) - 1 + 64'(offset);
    end else begin
      // in H, or from the first short frame on
      offset = head_rows * width + head_pixels;
      if ($urandom % 2 == 0) offset = $urandom % offset;
      else offset += $urandom % (u_stream.beats.size() - offset + 16);
      target = cycle + 16 + longint'(offset);
    end
    while (cycle + 1 < target) @(negedge clk);

    // The source stops before an ABORT at a random cycle, because a start beat accepted once a
    // short drain has ended would begin a frame that never receives its rows.
    if (abort_kind == DROP_ABORT_ANYWHERE) u_stream.flush();
    u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
    if (error) fail("ABORT write returned pslverr");
    abort_cycle = u_apb.done_cycle;
    rows_paused = 1'b1;
    u_apb.gap_percent = 25;
    wait_stream_done();
    wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK,
                   when);

    // Frames in flight end aborted. H ends truncated or without a reference when its last
    // flow row completed by the abort's cycle. Short frames dropped before the abort stay
    // dropped, and a start beat still held at the abort starts no frame.
    index = scoreboard.find_finished(head_stream, first_number);
    head_ended = index >= 0 && scoreboard.finished[index].done[head.rows-1] <= abort_cycle;
    started_before = drop_counts.started;
    reg_read(DOF_FRAMES_STARTED_OFFSET, counts[0]);
    reg_read(DOF_FRAMES_DROPPED_OFFSET, counts[1]);
    reg_read(DOF_STRAY_PIXELS_OFFSET, stray);
    drop_counts.started = int'(counts[0]);
    dropped_before = drop_counts.dropped;
    drop_counts.dropped = int'(counts[1]);
    $display(
        "ABORT %0d cycles into the round at cycle %0d: %0d of %0d frames started, %0d dropped, H %s",
        offset, abort_cycle, drop_counts.started - first_number, started_before - first_number,
        drop_counts.dropped - dropped_before, head_ended ? "ended" : "aborted");
    if (drop_counts.started > started_before || drop_counts.started <= first_number) begin
      fail($sformatf(
           "FRAMES_STARTED %0d %s, expected %0d to %0d",
           drop_counts.started,
           when,
           first_number + 1,
           started_before
           ));
    end
    if (drop_counts.dropped - dropped_before > drop_counts.started - first_number - 1) begin
      fail($sformatf(
           "%0d frames dropped of %0d started %s",
           drop_counts.dropped - dropped_before,
           drop_counts.started - first_number,
           when
           ));
    end
    if (head_ended) begin
      if (reference) drop_counts.no_reference++;
      else drop_counts.truncated++;
      check_words(head);
    end
    drop_counts.aborted += drop_counts.started - first_number - (drop_counts.dropped -
                                                                 dropped_before) -
        (head_ended ? 1 : 0);
    if (stray - drop_counts.stray < beats_since(
            abort_cycle
        ) || stray - drop_counts.stray > beats_since(
            u_stream.first_accept[head_stream]
        )) begin
      fail($sformatf(
           "STRAY_PIXELS grew by %0d %s, expected %0d to %0d",
           stray - drop_counts.stray,
           when,
           beats_since(
               abort_cycle
           ),
           beats_since(
               u_stream.first_accept[head_stream]
           )
           ));
    end
    drop_counts.stray = stray;
    drop_check_counts(record(drop_counts.started - 1, DOF_OUTCOME_ABORTED), 1'b0, {
                      "after the abort ", when});
    u_dram.memory.clear_log();
    scoreboard.reset_rows();
    rows_paused = 1'b0;
    reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
    repeat (2) @(posedge clk);

    // P again after the drain
    clean_stream = drop_queue(test_case, case_frame - 1, 2 * line_period, 0, height);
    whole = expect_end(
        test_case,
        layout,
        clean_stream,
        case_frame - 1,
        drop_counts.started,
        DOF_OUTCOME_NO_REFERENCE
    );
    drop_counts.started++;
  end else begin
    check_end(head);
    if (reference) drop_counts.no_reference++;
    else drop_counts.truncated++;

    // H in the back end until P started, so that every short frame was pending at a start
    last_start = u_stream.first_accept[clean_stream];
    index = scoreboard.find_finished(head_stream, first_number);
    if (index >= 0 && scoreboard.finished[index].done[head.rows-1] < last_start) begin
      fail($sformatf(
           "H left the back end at cycle %0d, before P started at %0d, %s",
           scoreboard.finished[index].done[head.rows-1],
           last_start,
           when
           ));
    end
    foreach (cut[frame]) check_frame_pyramid(cut[frame]);
    drop_counts.dropped += burst;
  end

  check_end(whole);
  drop_counts.no_reference++;
  stream = drop_queue(test_case, case_frame, 2 * line_period, line_period - width, height);
  valid =
      expect_end(test_case, layout, stream, case_frame, drop_counts.started, DOF_OUTCOME_COMPLETE);
  drop_counts.started++;
  check_end(valid);
  drop_counts.complete++;
  drop_check_counts(record(valid.number, DOF_OUTCOME_COMPLETE), 1'b1, when);
  check_log_empty();

  // interrupt bits since the abort was cleared, or of the whole round
  if (abort_kind != DROP_NO_ABORT) drop_check_errors(32'h0, 32'h0, when);
  else begin
    drop_check_errors(DOF_INT_TRUNCATED_MASK,
                      DOF_INT_DROPPED_MASK | (reference ? 32'h0 : DOF_INT_TRUNCATED_MASK), when);
  end
endtask

// The drop_ cases bring the rounds with one iteration.
// case of each round, from a function rather than an array of strings, because the Verilator
// build aborted in free() on leaving a round whose name came from an array element
function automatic string drop_sweep_case(int index);
  case (index)
    0: return "sweep_32x12_l1";
    1: return "sweep_32x12_l2";
    2: return "sweep_33x9_l3";
    3: return "sweep_16x8_l4";
    4: return "drop_32x8_l2";
    5: return "sweep_32x12_l3";
    6: return "sweep_17x9_l4";
    7: return "drop_16x8_l1";
    default: return "sweep_32x12_l4";
  endcase
endfunction

task automatic test_drop_sweep();
  string name;
  int rounds;
  int most;
  drop_abort_e kind;
  rounds = 14;
  most = 5;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("most_drops=%d", most));
  row_irq = 0;
  setup_recovery(1'b0);
  drop_counts = '{default: 0};
  u_dram.ready_percent = 90;
  u_dram.gap_percent = 10;
  for (int round = 0; round < rounds; round++) begin
    kind = (round % 3 != 2) ? DROP_NO_ABORT : (round % 2 == 0) ? DROP_ABORT_ANYWHERE :
        DROP_ABORT_IN_PADDING;
    name = drop_sweep_case(round % 9);
    drop_round(name, 1 + $urandom % 8, 1 + $urandom % most, round % 2 == 0, kind,
               200 + $urandom % 200);
  end
endtask
