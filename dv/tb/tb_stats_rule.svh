// frame statistics against the tile rule, read whole while frames follow each other

// expected VALID_COUNT and tile means by frame number, for the frames that end with statistics
logic [31:0] stats_expected[int][$];
int stats_whole_reads[int];
longint unsigned stats_first_seen[int];
longint unsigned stats_irq_rise[int];
int stats_torn_reads = 0;
bit stats_mismatch_shown[int];
bit stats_poll_on = 1'b0;
bit stats_poll_running = 1'b0;
longint unsigned stats_last_rise = 0;
longint unsigned stats_rise_cycle = 0;
logic stats_irq_before = 1'b0;

always @(posedge clk) begin
  if (irq_frame === 1'b1 && stats_irq_before !== 1'b1) stats_rise_cycle = cycle;
  stats_irq_before <= irq_frame;
end

// case frames whose means tell the rounding apart
int stats_floor_tiles = 0;
int stats_tie_tiles = 0;
int stats_empty_tiles = 0;

function automatic longint stats_floor_div(longint numerator, longint denominator);
  longint quotient;
  quotient = numerator / denominator;
  if (numerator % denominator != 0 && numerator < 0) quotient -= 1;
  return quotient;
endfunction

// VALID_COUNT and the 64 tile means of the level-0 words of rows rows, with tile rows taken
// from the configured height
function automatic void stats_compute(ref logic [31:0] words[$], input int width, input int rows,
                                      input int height, ref logic [31:0] result[$],
                                      input bit tally = 1'b0);
  longint sum_x[64];
  longint sum_y[64];
  longint sums[2];
  longint count[64];
  bit covered[64];
  longint valid;
  longint means[2];
  logic [31:0] word;
  logic [5:0] tile;
  for (int index = 0; index < 64; index++) begin
    sum_x[index] = 0;
    sum_y[index] = 0;
    count[index] = 0;
    covered[index] = 1'b0;
  end
  valid = 0;

  for (int y = 0; y < rows; y++) begin
    for (int x = 0; x < width; x++) begin
      tile = 6'((8 * y / height) * 8 + 8 * x / width);
      covered[tile] = 1'b1;
      word = words[y*width+x];
      if (word[31:24] == 8'd0) continue;
      valid++;
      count[tile]++;
      sum_x[tile] += longint'($signed(word[12:0]));
      sum_y[tile] += longint'($signed(word[23:13]));
    end
  end

  result.delete();
  result.push_back(32'(valid));
  for (int index = 0; index < 64; index++) begin
    sums = '{sum_x[index], sum_y[index]};
    foreach (sums[component]) begin
      means[component] = (count[index] == 0) ? 0 :
          stats_floor_div(2 * sums[component] + count[index], 2 * count[index]);
      if (tally && sums[component] < 0 && count[index] != 0) begin
        if ((2 * sums[component] + count[index]) % (2 * count[index]) != 0) stats_floor_tiles++;
        if ((2 * sums[component]) % count[index] == 0 &&
            ((2 * sums[component]) / count[index]) % 2 != 0) begin
          stats_tie_tiles++;
        end
      end
    end
    if (tally && valid != 0 && covered[index] && count[index] == 0) stats_empty_tiles++;
    result.push_back({16'(means[1]), 16'(means[0])});
  end
endfunction

// The model's statistics of a frame against the rule applied to the model's words. A
// difference is a fault of the model or of this rule, and every later check would be void.
function automatic void stats_check_model(dof_tb_expect frame, bit tally);
  logic [31:0] words[$];
  logic [31:0] rule[$];
  words = frame.words;
  stats_compute(words, frame.layout.width, frame.rows, frame.source.height, rule, tally);
  for (int index = 0; index < 65; index++) begin
    if (rule[index] !== frame.stats[index]) begin
      fail($sformatf(
           "%s: the model gives %s 0x%08h, the rule 0x%08h",
           frame.name,
           (index == 0) ? "VALID_COUNT" : $sformatf(
               "TILE_MEAN(%0d)", index - 1
           ),
           frame.stats[index],
           rule[index]
           ));
      return;
    end
  end
endfunction

function automatic void stats_register(dof_tb_expect frame, bit tally = 1'b0);
  logic [31:0] zeros[$];
  stats_check_model(frame, tally);
  for (int index = 0; index < 65; index++) zeros.push_back(32'h0);
  stats_expected[frame.number] = frame.zero ? zeros : frame.stats;
endfunction

// STATS_FRAME, VALID_COUNT, every TILE_MEAN, then STATS_FRAME again
task automatic stats_read(output logic [31:0] first, output logic [31:0] last,
                          ref logic [31:0] values[$]);
  logic [31:0] value;
  values.delete();
  reg_read(DOF_STATS_FRAME_OFFSET, first);
  stats_note_seen(first, u_apb.done_cycle);
  reg_read(DOF_VALID_COUNT_OFFSET, value);
  values.push_back(value);
  for (int tile = 0; tile < int'(DOF_TILES); tile++) begin
    reg_read(DOF_TILE_MEAN_OFFSET(tile), value);
    values.push_back(value);
  end
  reg_read(DOF_STATS_FRAME_OFFSET, last);
  stats_note_seen(last, u_apb.done_cycle);
endtask

function automatic void stats_note_seen(logic [31:0] stats_frame, longint unsigned done);
  int number;
  if ((stats_frame & DOF_STATS_FRAME_VALID_MASK) == 0) return;
  number = int'(stats_frame[15:0]);
  if (!stats_first_seen.exists(number) || done < stats_first_seen[number]) begin
    stats_first_seen[number] = done;
  end
endfunction

// one read whose STATS_FRAME did not change, against the frame that it names
function automatic void stats_compare(logic [31:0] stats_frame, logic [31:0] values[$],
                                      string when);
  logic [31:0] want[$];
  int number;
  number = int'(stats_frame[15:0]);
  if ((stats_frame & DOF_STATS_FRAME_VALID_MASK) == 0) begin
    if (stats_frame !== 32'h0) fail($sformatf("STATS_FRAME 0x%08h %s", stats_frame, when));
    for (int index = 0; index < 65; index++) want.push_back(32'h0);
  end else if (!stats_expected.exists(number)) begin
    fail($sformatf("STATS_FRAME 0x%08h %s names a frame that ends without statistics",
                   stats_frame, when));
    return;
  end else begin
    want = stats_expected[number];
  end
  for (int index = 0; index < 65; index++) begin
    if (values[index] !== want[index]) begin
      // later reads of the same frame would repeat the message
      if (stats_mismatch_shown.exists(number) && when == "in the background") return;
      stats_mismatch_shown[number] = 1'b1;
      fail($sformatf(
           "%s reads 0x%08h under STATS_FRAME 0x%08h %s, expected 0x%08h",
           (index == 0) ? "VALID_COUNT" : $sformatf(
               "TILE_MEAN(%0d)", index - 1
           ),
           values[index],
           stats_frame,
           when,
           want[index]
           ));
      return;
    end
  end
  if ((stats_frame & DOF_STATS_FRAME_VALID_MASK) != 0) begin
    stats_whole_reads[number] = stats_whole_reads.exists(number) ? stats_whole_reads[number] + 1 : 1;
  end
endfunction

// Whole reads run back to back until stopped. A read during which STATS_FRAME changed is
// dropped, as software would drop it.
task automatic stats_poll();
  logic [31:0] first;
  logic [31:0] last;
  logic [31:0] values[$];
  stats_poll_running = 1'b1;
  while (stats_poll_on) begin
    stats_read(first, last, values);
    if (first !== last) stats_torn_reads++;
    else stats_compare(first, values, "in the background");
  end
  stats_poll_running = 1'b0;
endtask

task automatic stats_start_poll();
  stats_poll_on = 1'b1;
  fork
    stats_poll();
  join_none
endtask

task automatic stats_stop_poll();
  stats_poll_on = 1'b0;
  while (stats_poll_running) @(posedge clk);
endtask

// statistics held now must be those of frame number, read whole
task automatic stats_expect_held(int number, string when);
  logic [31:0] first;
  logic [31:0] last;
  logic [31:0] values[$];
  stats_read(first, last, values);
  if (first !== last || first !== (DOF_STATS_FRAME_VALID_MASK | 32'(number[15:0]))) begin
    fail($sformatf(
         "STATS_FRAME reads 0x%08h and 0x%08h %s, expected frame %0d", first, last, when, number));
    return;
  end
  stats_compare(first, values, when);
endtask

// One frame's end: LAST_FRAME, STATS_FRAME at irq_frame and the delay from the last flow
// response. held is the frame whose statistics an aborted frame must leave in place.
task automatic stats_frame_end(dof_tb_expect frame, int held = -1);
  logic [31:0] stats_frame;
  logic [31:0] last_frame;
  logic [31:0] status;
  logic [31:0] want;
  longint unsigned limit;
  longint unsigned rise;
  longint unsigned start;
  longint unsigned last_response;
  bit waited;
  int record_index;
  bit with_stats;
  with_stats = frame.outcome != int'(DOF_OUTCOME_ABORTED);

  // STATS_FRAME read while waiting, so that a replacement ahead of the interrupt shows
  limit = cycle + frame_limit(2 * frame.source.height);
  start = cycle;
  waited = irq_frame !== 1'b1;
  while (irq_frame !== 1'b1 && cycle < limit) begin
    reg_read(DOF_STATS_FRAME_OFFSET, stats_frame);
    stats_note_seen(stats_frame, u_apb.done_cycle);
  end

  // the rise is taken at the next edge, which the loop may leave before
  @(posedge clk);
  @(negedge clk);
  waited = waited && stats_rise_cycle >= start;
  rise = waited ? stats_rise_cycle : cycle;
  stats_last_rise = rise;
  if (irq_frame !== 1'b1) begin
    fail($sformatf("%s: no FRAME interrupt within %0d cycles", frame.name, frame_limit(
                   2 * frame.source.height)));
    finish_test();
  end
  if (waited && with_stats) stats_irq_rise[frame.number] = rise;

  reg_read(DOF_STATS_FRAME_OFFSET, stats_frame);
  stats_note_seen(stats_frame, u_apb.done_cycle);
  reg_read(DOF_LAST_FRAME_OFFSET, last_frame);
  reg_read(DOF_INT_STATUS_OFFSET, status);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
  repeat (2) @(posedge clk);
  $display("%s ended at cycle %0d, LAST_FRAME 0x%08h, STATS_FRAME 0x%08h, INT_STATUS 0x%08h",
           frame.name, rise, last_frame, stats_frame, status);

  if (last_frame !== record(frame.number, 32'(frame.outcome))) begin
    fail($sformatf("LAST_FRAME 0x%08h at the end of %s, expected outcome %0d", last_frame,
                   frame.name, frame.outcome));
  end
  if ((status & DOF_INT_FRAME_MASK) == 0) fail("irq_frame high without INT_STATUS.FRAME");
  want = with_stats ? DOF_STATS_FRAME_VALID_MASK | 32'(frame.number[15:0]) :
      (held < 0) ? 32'h0 : DOF_STATS_FRAME_VALID_MASK | 32'(held[15:0]);
  if (stats_frame !== want) begin
    fail($sformatf(
         "STATS_FRAME 0x%08h at the FRAME interrupt of %s with LAST_FRAME 0x%08h, expected 0x%08h",
         stats_frame,
         frame.name,
         last_frame,
         want
         ));
  end
  if (!with_stats) return;

  record_index = scoreboard.find_finished(frame.stream, frame.number);
  if (record_index < 0) begin
    fail($sformatf("%s ended before all its flow rows were acknowledged", frame.name));
  end else begin
    last_response = scoreboard.finished[record_index].done[frame.rows-1];
    $display("%s: irq_frame %0d cycles after the last flow write response%s", frame.name,
             rise - last_response, waited ? "" : " or less");
    if (frame.stream >= 0 && u_stream.row_end.exists(frame.stream) &&
        u_stream.row_end[frame.stream].exists(frame.rows - 1)) begin
      $display("%s: irq_frame %0d cycles after its last input row", frame.name,
               rise - u_stream.row_end[frame.stream][frame.rows-1]);
    end
    // the event sets INT_STATUS one cycle before irq_frame, which is seen a cycle later
    if (rise > last_response + 8192 + 2) begin
      fail($sformatf("%s: irq_frame %0d cycles after the last flow write response", frame.name,
                     rise - last_response));
    end
  end
  check_words(frame);
  check_frame_pyramid(frame);
endtask

// Every frame with statistics was read whole at least once, and none was visible before its
// interrupt. The interrupt follows INT_STATUS by a flop, and a read returns the value at the
// start of its completing cycle, so the first read that shows a frame completes one cycle
// before irq_frame is seen high at the earliest.
function automatic void stats_check_reads();
  int slack;
  foreach (stats_expected[number]) begin
    slack = 0;
    if (!stats_whole_reads.exists(number)) begin
      fail($sformatf("the statistics of frame %0d were never read whole", number));
      continue;
    end
    if (stats_irq_rise.exists(number) && stats_first_seen.exists(number)) begin
      slack = int'(longint'(stats_irq_rise[number]) - longint'(stats_first_seen[number]));
      if (slack > 2) begin
        fail($sformatf("STATS_FRAME showed frame %0d %0d cycles before irq_frame rose", number,
                       slack));
      end
    end
    $display("statistics of frame %0d read whole %0d times, %0s", number,
             stats_whole_reads[number], !(stats_irq_rise.exists(number) && stats_first_seen.exists(
             number)) ? "first read not timed" : (slack > 0) ? $sformatf(
             "first read %0d cycles before irq_frame rose", slack) : $sformatf(
             "first read %0d cycles after irq_frame rose", -slack));
  end
  $display("%0d reads dropped because STATS_FRAME changed during them", stats_torn_reads);
endfunction

// Flow write addresses and data refused for cycles once the frame's middle row has arrived,
// so that the post unit's row buffers fill and the rows in them then end back to back. The
// other IDs keep the common rates.
task automatic stats_hold_flow(int stream, int rows, int unsigned cycles);
  wait_row_accepted(stream, rows / 2);
  $display("flow writes refused at cycle %0d for %0d cycles", cycle, cycles);
  foreach (u_dram.class_ready_percent[id]) begin
    u_dram.class_ready_percent[id] = u_dram.ready_percent;
    u_dram.class_gap_percent[id] = u_dram.gap_percent;
  end
  u_dram.class_ready_percent[DOF_AXI_ID_FLOW] = 0;
  u_dram.class_rates = 1'b1;
  repeat (cycles) @(posedge clk);
  u_dram.class_rates = 1'b0;
endtask

// Every frame of the case with the given blanking, the first without a reference. With
// +hold_flow every second frame from frame 2 on has its flow writes held up.
task automatic test_stats_rule();
  dof_tb_expect frames[$];
  int unsigned hold_cycles;
  int stream;
  int overlapped;
  hold_cycles = 0;
  void'($value$plusargs("hold_flow=%d", hold_cycles));
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;

  for (int index = 0; index < test_case.frames; index++) begin
    stream =
        queue_stream(test_case, index, (index == 0) ? first_vblank_lines : vblank_lines, clean());
    frames.push_back(expect_end(test_case, layout, stream, index, index,
                                (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE));
    stats_register(frames[index], 1'b1);
    if (hold_cycles != 0 && index >= 2 && index % 2 == 0) begin
      fork
        automatic int held_stream = stream;
        stats_hold_flow(held_stream, test_case.height, hold_cycles);
      join_none
    end
  end
  $display("tiles of the case: %0d negative means that a truncating division would miss, %0d negative halves, %0d empty tiles in frames with valid words",
           stats_floor_tiles, stats_tie_tiles, stats_empty_tiles);
  if (stats_floor_tiles == 0 || stats_tie_tiles == 0 || stats_empty_tiles == 0) begin
    fail($sformatf("case %s lacks a tile that tells the rounding or the empty tile apart",
                   case_name));
  end

  stats_start_poll();
  overlapped = 0;
  foreach (frames[index]) begin
    stats_frame_end(frames[index]);
    if (index + 1 < frames.size() && u_stream.first_accept.exists(frames[index+1].stream) &&
        u_stream.first_accept[frames[index+1].stream] < stats_last_rise) begin
      overlapped++;
    end
  end
  $display("%0d of %0d frames ended after the next frame's first beat", overlapped,
           frames.size() - 1);

  wait_idle();
  stats_stop_poll();
  stats_expect_held(frames[$].number, "at the end");
  stats_check_reads();
  check_log_empty();
  check_counters_all(frames.size(), frames.size() - 1, 0, 0, 0, 1, 0, "at the end");
endtask

// A frame of the case aborted once ROW_PROGRESS shows rows of it complete. The statistics of
// frame held must stay in place.
task automatic stats_abort(int case_frame, int number, int rows, int held);
  dof_tb_expect frame;
  logic [31:0] value;
  longint unsigned limit;
  int stream;
  rows_paused = 1'b1;
  stream = queue_stream(test_case, case_frame, vblank_lines, clean());
  frame = expect_end(test_case, layout, stream, case_frame, number, DOF_OUTCOME_ABORTED);
  limit = cycle + frame_limit(test_case.height);
  do begin
    reg_read(DOF_ROW_PROGRESS_OFFSET, value);
  end while (!(int'(value[31:16]) == number && int'(value[11:0]) >= rows) && cycle < limit);
  if (!(int'(value[31:16]) == number && int'(value[11:0]) >= rows)) begin
    fail($sformatf("ROW_PROGRESS 0x%08h, frame %0d never showed %0d rows", value, number, rows));
  end
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  $display("ABORT at cycle %0d with ROW_PROGRESS 0x%08h", u_apb.done_cycle, value);
  wait_stream_done();
  stats_frame_end(frame, held);
  wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, $sformatf("of frame %0d", number
                 ));
  stats_expect_held(held, $sformatf("after the drain of the aborted frame %0d", number));
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
endtask

task automatic stats_complete(int case_frame, int number, int unsigned blank_lines,
                              logic [31:0] outcome);
  dof_tb_expect frame;
  int stream;
  stream = queue_stream(test_case, case_frame, blank_lines, clean());
  frame = expect_end(test_case, layout, stream, case_frame, number, outcome);
  stats_register(frame);
  stats_frame_end(frame);
endtask

// Frames that end without statistics leave them in place, and a truncated frame clears the
// tiles below its cut. Frame 2 is cut after a complete frame. Frame 5 is aborted once most of
// its tile rows are complete, and frame 6 without a reference is cut after two rows. Frame 9
// is aborted inside tile row 0, whose sums must not reach frame 10. Frame 13, a lone start
// beat, is dropped while pending behind frame 12. The case needs a cut of frame 2.
task automatic test_stats_keep();
  dof_tb_expect frame;
  dof_tb_expect after;
  dof_tb_expect dropped;
  logic [31:0] value;
  faults_t faults;
  longint unsigned limit;
  int stream;
  setup_recovery(1'b0);
  if (test_case.cut_frame != 2 || test_case.frames < 3) begin
    fail($sformatf("case %s has no cut of frame 2", case_name));
    return;
  end
  stats_start_poll();

  // frames 0 and 1, frame 2 cut inside tile row 3, frame 3 without a reference, frame 4
  stats_complete(0, 0, first_vblank_lines, DOF_OUTCOME_NO_REFERENCE);
  stats_complete(1, 1, vblank_lines, DOF_OUTCOME_COMPLETE);
  stats_expect_held(1, "after frame 1");
  faults = clean();
  faults.cut_rows = test_case.cut_rows;
  stream = queue_stream(test_case, 2, vblank_lines, faults);
  frame = expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_TRUNCATED, 1'b1);
  stats_register(frame);
  stream = queue_stream(test_case, 0, vblank_lines, clean());
  after = expect_end(test_case, layout, stream, 0, 3, DOF_OUTCOME_NO_REFERENCE);
  stats_register(after);
  stats_frame_end(frame);
  stats_expect_held(2, "after the truncated frame 2");
  stats_frame_end(after);
  stats_complete(1, 4, vblank_lines, DOF_OUTCOME_COMPLETE);

  // frame 5 aborted, frame 6 without a reference cut after two rows, frame 7, frame 8
  stats_abort(2, 5, 8, 4);
  faults = clean();
  faults.cut_rows = 2;
  stream = queue_stream(test_case, 0, vblank_lines, faults);
  frame = drop_expect_cut(test_case, stream, 0, 6, DOF_OUTCOME_TRUNCATED, 2, 0);
  scoreboard.expect_rows(stream, frame.number, test_case.width, frame.rows, layout);
  stats_register(frame);
  stream = queue_stream(test_case, 0, vblank_lines, clean());
  after = expect_end(test_case, layout, stream, 0, 7, DOF_OUTCOME_NO_REFERENCE);
  stats_register(after);
  stats_frame_end(frame);
  stats_expect_held(6, "after the truncated frame 6 without a reference");
  stats_frame_end(after);
  stats_complete(1, 8, vblank_lines, DOF_OUTCOME_COMPLETE);

  // frame 9 aborted in tile row 0, frame 10 without a reference, frame 11
  stats_abort(2, 9, 1, 8);
  stats_complete(0, 10, vblank_lines, DOF_OUTCOME_NO_REFERENCE);
  stats_complete(1, 11, vblank_lines, DOF_OUTCOME_COMPLETE);

  // frame 12 complete, frame 13 a lone start beat dropped while pending by frame 14
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame = expect_end(test_case, layout, stream, 2, 12, DOF_OUTCOME_COMPLETE);
  stats_register(frame);
  stream = drop_queue(test_case, 0, 9, 0, 0, 1);
  dropped = drop_expect_cut(test_case, stream, 0, 13, DOF_OUTCOME_DROPPED, 0, 1);
  stream = queue_stream(test_case, 0, 0, clean());
  after = expect_end(test_case, layout, stream, 0, 14, DOF_OUTCOME_NO_REFERENCE);
  stats_register(after);
  limit = cycle + frame_limit(test_case.height);
  do begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
  end while (value !== record(dropped.number, DOF_OUTCOME_DROPPED) && cycle < limit &&
             irq_frame !== 1'b1);
  if (value === record(dropped.number, DOF_OUTCOME_DROPPED)) begin
    stats_expect_held(11, "after the drop of frame 13 while frame 12 is in the back end");
    reg_expect(DOF_LAST_FRAME_OFFSET, record(dropped.number, DOF_OUTCOME_DROPPED),
               "LAST_FRAME after the statistics read");
  end else begin
    fail($sformatf("LAST_FRAME 0x%08h, frame 13 not dropped while frame 12 is in the back end",
                   value));
  end
  stats_frame_end(frame);
  check_frame_pyramid(dropped);
  stats_frame_end(after);
  stats_complete(1, 15, vblank_lines, DOF_OUTCOME_COMPLETE);

  wait_idle();
  stats_stop_poll();
  stats_expect_held(15, "at the end");
  stats_check_reads();
  check_log_empty();
  check_counters_all(16, 6, 2, 2, 1, 5, 0, "at the end");
endtask

// ABORT a set number of cycles after the last flow write response of frame 1, with frame 2 in
// the front end and a memory of a few cycles of latency, so that the abort lands while the
// statistics of frame 1 are still being computed or just after. Frame 1 must end complete with
// its statistics and frame 2 aborted. Every offset runs from its own engine reset.
task automatic test_stats_abort_window();
  dof_tb_expect first;
  dof_tb_expect middle;
  logic [31:0] data;
  logic error;
  longint unsigned limit;
  longint unsigned last_response;
  longint unsigned abort_cycle;
  int offsets[$];
  int record_index;
  int stream;
  // the scoreboard sees a response three cycles after it, so that is the earliest offset
  offsets = '{3, 4, 6, 8, 10, 12, 16, 24};
  setup_case();

  foreach (offsets[index]) begin
    $display("abort %0d cycles after the last flow write response of frame 1", offsets[index]);
    reset_all();
    program_registers(1'b0);
    scoreboard.reset_rows();
    u_dram.memory.clear_log();
    rows_paused = 1'b0;
    stats_expected.delete();

    stream = queue_stream(test_case, 0, first_vblank_lines, clean());
    first = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
    stats_register(first);
    stream = queue_stream(test_case, 1, vblank_lines, clean());
    middle = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE);
    stats_register(middle);
    void'(queue_stream(test_case, 2, 2, clean()));
    stats_frame_end(first);

    limit = cycle + frame_limit(test_case.height);
    record_index = -1;
    while (record_index < 0 && cycle < limit) begin
      @(negedge clk);
      record_index = scoreboard.find_finished(middle.stream, middle.number);
    end
    if (record_index < 0) begin
      fail("frame 1 never completed its flow rows");
      finish_test();
    end
    rows_paused = 1'b1;
    last_response = scoreboard.finished[record_index].done[middle.rows-1];
    while (cycle + 1 < last_response + longint'(offsets[index])) @(negedge clk);
    u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, data, error);
    abort_cycle = u_apb.done_cycle;
    $display("ABORT done %0d cycles after the last flow write response",
             abort_cycle - last_response);

    wait_stream_done();
    wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, "after frame 1");
    $display("irq_frame rose %0d cycles after the ABORT",
             longint'(stats_rise_cycle) - longint'(abort_cycle));
    reg_expect(DOF_LAST_FRAME_OFFSET, record(2, DOF_OUTCOME_ABORTED), "LAST_FRAME after the drain");
    check_counters_all(3, 1, 0, 1, 0, 1, 0, "after the drain");
    stats_expect_held(1, "after the drain");
    check_words(middle);
    check_frame_pyramid(middle);
  end
endtask
