module tb;
  import dof_pkg::*;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned HEIGHT = 8;
  localparam int unsigned FRAME_BEATS = WIDTH * HEIGHT;
  localparam int unsigned SETTLE = 24;
  localparam int unsigned OFFSETS = 40;
  localparam int unsigned READ_LATENCY = 8;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [AXI_ADDR_W-1:0] SOURCE_BASE = AXI_ADDR_W'(40'h10_0000);
  localparam logic [IN_W-1:0] CLEAN_BASE = IN_W'(12'h100);

  typedef struct {
    logic [IN_W-1:0] data;
    bit              user;
    bit              last;
    bit              abort;
    int unsigned     gap;
  } stream_beat_t;

  typedef struct {
    dof_outcome_e outcome;
    int unsigned  rows;
    int unsigned  cycle;
  } end_t;

  logic clk;
  logic rst_n;

  dof_cmd_t cmd;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic s_axis_tuser;
  logic s_axis_tlast;
  logic frame_start;
  logic frame_accept;
  logic frame_reject;
  dof_cfg_t cfg_front;
  logic start_taken;
  logic source_req_valid;
  dof_read_req_t source_req;
  logic source_rsp_valid;
  logic source_rsp_ready;
  dof_read_rsp_t source_rsp;
  logic pixel_valid;
  logic pixel_ready;
  dof_pixel_t pixel;
  logic frame_end;
  dof_outcome_e frame_outcome;
  logic [HEIGHT_W-1:0] frame_rows;
  dof_stream_events_t events;

  // register file and AXI master
  logic abort_now;
  logic abort_armed;
  logic abort_write;
  logic abort_command;
  logic halt;
  int unsigned halt_left;
  int unsigned drain_cycles;
  logic start_now;
  logic start_held;
  logic source_memory;
  logic reject_next;
  logic dropping;

  dof_ingest dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_enable     (rst_n),
      .cmd             (cmd),
      .drain           (halt),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .frame_start     (frame_start),
      .frame_accept    (frame_accept),
      .frame_reject    (frame_reject),
      .cfg_front       (cfg_front),
      .pending         (1'b0),
      .start_taken     (start_taken),
      .source_req_valid(source_req_valid),
      .source_req_ready(1'b1),
      .source_req      (source_req),
      .source_rsp_valid(source_rsp_valid),
      .source_rsp_ready(source_rsp_ready),
      .source_rsp      (source_rsp),
      .pixel_valid     (pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel           (pixel),
      .frame_end       (frame_end),
      .frame_outcome   (frame_outcome),
      .frame_rows      (frame_rows),
      .events          (events),
      .bp_cycles       (),
      .dropping        (dropping)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  // A rejected start drops the input behind its start beat from the second
  // cycle after the reject, whether its beat found the front end idle or not.
  logic [1:0] reject_trail = '0;

  always @(posedge clk) begin
    reject_trail <= {reject_trail[0], frame_reject && !halt && !cmd.abort_frame};
    if (reject_trail[1] && !dropping) begin
      fail("input of a rejected start not dropped two cycles after the reject");
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %0d: %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // The ABORT write reaches the port mask in its own cycle and the state
  // machine one cycle later, and the master halts from the cycle after that,
  // as in the register file and the AXI master.
  assign abort_write = abort_now || abort_armed && s_axis_tvalid && s_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_command <= 1'b0;
      halt <= 1'b0;
      halt_left <= 0;
      start_held <= 1'b0;
      frame_accept <= 1'b0;
      frame_reject <= 1'b0;
    end else begin
      abort_command <= abort_write;
      if (abort_command) begin
        halt <= 1'b1;
        halt_left <= drain_cycles;
      end else if (halt_left > 1) begin
        halt_left <= halt_left - 1;
      end else begin
        halt <= 1'b0;
        halt_left <= 0;
      end
      if (start_now && source_memory) begin
        start_held <= 1'b1;
      end else if (abort_write || start_taken) begin
        start_held <= 1'b0;
      end
      frame_accept <= frame_start && !reject_next;
      frame_reject <= frame_start && reject_next;
    end
  end

  always_comb begin
    cmd = '0;
    cmd.enable = 1'b1;
    cmd.source_memory = source_memory;
    cmd.start = start_held;
    cmd.abort_frame = abort_command;
    cmd.abort_write = abort_write;
  end

  always_comb begin
    cfg_front = '0;
    cfg_front.width = WIDTH_W'(WIDTH);
    cfg_front.height = HEIGHT_W'(HEIGHT);
    cfg_front.input_12bit = 1'b1;
    cfg_front.src_base = SOURCE_BASE;
    cfg_front.src_pitch = PITCH_W'(256);
  end

  // Output stalls apply in the sweeps only, whose checks do not depend on how
  // far the front end has got when the abort arrives.
  int unsigned ready_percent;
  bit stalling = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pixel_ready <= 1'b1;
    else pixel_ready <= !stalling || $urandom_range(99) < ready_percent;
  end

  // stream source
  stream_beat_t beats[$];

  always @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) void'(beats.pop_front());
    if (beats.size() != 0 && beats[0].gap != 0) begin
      beats[0].gap--;
      s_axis_tvalid <= 1'b0;
      abort_armed   <= 1'b0;
    end else if (beats.size() != 0) begin
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= beats[0].data;
      s_axis_tuser  <= beats[0].user;
      s_axis_tlast  <= beats[0].last;
      abort_armed   <= beats[0].abort;
    end else begin
      s_axis_tvalid <= 1'b0;
      abort_armed   <= 1'b0;
    end
  end

  // Row reads are answered in order after a fixed latency. A halted master
  // drops them, like the AXI master during a drain.
  int unsigned read_beats[$];
  int unsigned read_due  [$];
  int unsigned read_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_rsp_valid <= 1'b0;
      source_rsp <= '0;
      read_beats.delete();
      read_due.delete();
      read_beat = 0;
    end else if (halt) begin
      source_rsp_valid <= 1'b0;
      read_beats.delete();
      read_due.delete();
      read_beat = 0;
    end else begin
      if (source_req_valid) begin
        read_beats.push_back((32'(source_req.bytes) + 63) / 64 * 64 / BEAT_BYTES);
        read_due.push_back(cycle + READ_LATENCY);
      end
      if (source_rsp_valid && source_rsp_ready) begin
        read_beat++;
        if (read_beat == read_beats[0]) begin
          void'(read_beats.pop_front());
          void'(read_due.pop_front());
          read_beat = 0;
        end
      end
      if ((!source_rsp_valid || source_rsp_ready) && read_beats.size() != 0
          && read_due[0] <= cycle) begin
        dof_read_rsp_t beat;
        for (int lane = 0; lane < int'(AXI_DATA_W / IN_W); lane++) begin
          beat.data[lane*IN_W+:IN_W] = IN_W'(12'h500 + read_beat * (AXI_DATA_W / IN_W) + lane);
        end
        beat.last = read_beat + 1 == read_beats[0];
        source_rsp <= beat;
        source_rsp_valid <= 1'b1;
      end else if (source_rsp_ready) begin
        source_rsp_valid <= 1'b0;
      end
    end
  end

  // monitor
  int unsigned accepted = 0;
  int unsigned accepted_at_abort = 0;
  int unsigned abort_cycle = 0;
  int unsigned drain_end_cycle = 0;
  int unsigned stray = 0;
  int unsigned extra_rows = 0;
  int unsigned short_lines = 0;
  int unsigned long_lines = 0;
  int unsigned truncations = 0;
  int unsigned requests[$];
  int unsigned answers = 0;
  end_t ends[$];
  logic [PIX_W-1:0] first_pixels[$];
  int unsigned state_hits[string];
  int unsigned head_hits[string];
  bit in_frame = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_write) begin
        abort_cycle = cycle;
        accepted_at_abort = accepted;
      end
      if (s_axis_tvalid && s_axis_tready) accepted++;
      if (halt && halt_left <= 1 && !abort_command) drain_end_cycle = cycle;
      // the state and the head in the cycle in which the abort reaches the state machine
      if (abort_command) begin
        state_hits[dut.state.name()]++;
        if (dut.head_valid) head_hits[dut.state.name()]++;
      end
      if (events.early_pixels) stray++;
      if (events.extra_rows) extra_rows++;
      if (events.short_line) short_lines++;
      if (events.long_line) long_lines++;
      if (events.truncated) truncations++;
      if (frame_start) requests.push_back(cycle);
      if (frame_accept) answers++;
      if (frame_end) begin
        end_t record;
        record.outcome = frame_outcome;
        record.rows = int'(frame_rows);
        record.cycle = cycle;
        ends.push_back(record);
      end
      if (pixel_valid && pixel_ready) begin
        if (pixel.first) begin
          first_pixels.push_back(pixel.pixel);
          in_frame = 1'b1;
        end else if (!in_frame) begin
          fail($sformatf("pixel %03h outside a frame", pixel.pixel));
        end
        if (pixel.frame_end) in_frame = 1'b0;
      end
    end
    cycle <= cycle + 1;
  end

  // stimulus
  function automatic stream_beat_t make_beat(logic [IN_W-1:0] data, bit user, bit last);
    stream_beat_t beat;
    beat.data  = data;
    beat.user  = user;
    beat.last  = last;
    beat.abort = 1'b0;
    beat.gap   = 0;
    return beat;
  endfunction

  task automatic push_row(logic [IN_W-1:0] base, bit user, int unsigned length);
    for (int unsigned x = 0; x < length; x++) begin
      beats.push_back(make_beat(base + IN_W'(x), user && x == 0, x == length - 1));
    end
  endtask

  task automatic push_rows(logic [IN_W-1:0] base, bit user, int unsigned count);
    for (int unsigned y = 0; y < count; y++) begin
      push_row(base + IN_W'(16 * y), user && y == 0, WIDTH);
    end
  endtask

  // the ABORT write completes in the cycle that the beat is accepted
  task automatic push_abort_beat(logic [IN_W-1:0] data, bit user, bit last);
    stream_beat_t beat;
    beat = make_beat(data, user, last);
    beat.abort = 1'b1;
    beats.push_back(beat);
  endtask

  // a whole frame whose start beat meets the ABORT write
  task automatic push_frame_abort_at_start();
    push_abort_beat(IN_W'(12'h200), 1'b1, 1'b0);
    push_row(IN_W'(12'h201), 1'b0, WIDTH - 1);
    push_rows(IN_W'(12'h210), 1'b0, HEIGHT - 1);
  endtask

  task automatic wait_sent();
    while (beats.size() != 0 || s_axis_tvalid) @(posedge clk);
  endtask

  task automatic pulse_abort();
    @(posedge clk);
    abort_now <= 1'b1;
    @(posedge clk);
    abort_now <= 1'b0;
  endtask

  task automatic pulse_start();
    @(posedge clk);
    start_now <= 1'b1;
    @(posedge clk);
    start_now <= 1'b0;
  endtask

  task automatic wait_drain();
    repeat (3) @(posedge clk);
    while (halt || abort_command) @(posedge clk);
    repeat (SETTLE) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n <= 1'b0;
    beats.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    in_frame = 1'b0;
    repeat (SETTLE) @(posedge clk);
  endtask

  // counts at the start of a case
  typedef struct {
    int unsigned stray;
    int unsigned extra_rows;
    int unsigned short_lines;
    int unsigned long_lines;
    int unsigned truncations;
    int unsigned requests;
    int unsigned answers;
    int unsigned ends;
    int unsigned firsts;
  } mark_t;

  function automatic mark_t take_mark();
    mark_t mark;
    mark.stray = stray;
    mark.extra_rows = extra_rows;
    mark.short_lines = short_lines;
    mark.long_lines = long_lines;
    mark.truncations = truncations;
    mark.requests = requests.size();
    mark.answers = answers;
    mark.ends = ends.size();
    mark.firsts = first_pixels.size();
    return mark;
  endfunction

  task automatic expect_events(string name, mark_t mark, int unsigned want_stray,
                               int unsigned want_extra, int unsigned want_short,
                               int unsigned want_long, int unsigned want_truncations);
    if (stray - mark.stray != want_stray)
      fail($sformatf("%s: %0d stray beats, expected %0d", name, stray - mark.stray, want_stray));
    if (extra_rows - mark.extra_rows != want_extra)
      fail($sformatf(
           "%s: %0d extra rows, expected %0d", name, extra_rows - mark.extra_rows, want_extra));
    if (short_lines - mark.short_lines != want_short)
      fail($sformatf(
           "%s: %0d short lines, expected %0d", name, short_lines - mark.short_lines, want_short));
    if (long_lines - mark.long_lines != want_long)
      fail($sformatf(
           "%s: %0d long lines, expected %0d", name, long_lines - mark.long_lines, want_long));
    if (truncations - mark.truncations != want_truncations)
      fail($sformatf(
           "%s: %0d truncations, expected %0d",
           name,
           truncations - mark.truncations,
           want_truncations
           ));
  endtask

  // frames of a case: outcomes in order, or none
  task automatic expect_frames(string name, mark_t mark, dof_outcome_e want[$]);
    if (answers - mark.answers != want.size())
      fail($sformatf(
           "%s: %0d frames accepted, expected %0d", name, answers - mark.answers, want.size()));
    if (ends.size() - mark.ends != want.size()) begin
      fail($sformatf("%s: %0d frame ends, expected %0d", name, ends.size() - mark.ends, want.size()
           ));
      return;
    end
    foreach (want[index]) begin
      if (ends[mark.ends+index].outcome != want[index]) begin
        fail($sformatf(
             "%s: frame %0d ended with outcome %0d, expected %0d",
             name,
             index,
             ends[mark.ends+index].outcome,
             want[index]
             ));
      end
    end
  endtask

  // A clean frame after the drain starts, completes with every row, and
  // counts no event.
  task automatic clean_stream_frame(string name);
    mark_t mark;
    dof_outcome_e want[$];
    mark = take_mark();
    push_rows(CLEAN_BASE, 1'b1, HEIGHT);
    wait_sent();
    while (ends.size() == mark.ends && cycle < WATCHDOG) @(posedge clk);
    repeat (SETTLE) @(posedge clk);
    want.push_back(OUTCOME_COMPLETE);
    expect_frames({name, ", clean frame"}, mark, want);
    expect_events({name, ", clean frame"}, mark, 0, 0, 0, 0, 0);
    if (ends.size() != 0 && ends[$].rows != HEIGHT)
      fail($sformatf("%s: clean frame of %0d rows", name, ends[$].rows));
    if (first_pixels.size() != mark.firsts + 1 || first_pixels[$] != PIX_W'(CLEAN_BASE))
      fail($sformatf("%s: clean frame did not start with its own first pixel", name));
  endtask

  task automatic clean_source_frame(string name);
    mark_t mark;
    dof_outcome_e want[$];
    mark = take_mark();
    pulse_start();
    while (ends.size() == mark.ends && cycle < WATCHDOG) @(posedge clk);
    repeat (SETTLE) @(posedge clk);
    want.push_back(OUTCOME_COMPLETE);
    expect_frames({name, ", clean source frame"}, mark, want);
    expect_events({name, ", clean source frame"}, mark, 0, 0, 0, 0, 0);
  endtask

  // Beats accepted from the write cycle on are stray, and a frame that the
  // front end still holds when the abort arrives ends aborted.
  task automatic exact_cases();
    mark_t mark;
    dof_outcome_e none[$];
    dof_outcome_e aborted[$];
    dof_outcome_e complete[$];
    aborted.push_back(OUTCOME_ABORTED);
    complete.push_back(OUTCOME_COMPLETE);

    // no frame since reset
    reset_dut();
    mark = take_mark();
    push_frame_abort_at_start();
    wait_sent();
    wait_drain();
    expect_frames("start beat after reset", mark, none);
    expect_events("start beat after reset", mark, FRAME_BEATS, 0, 0, 0, 0);
    clean_stream_frame("start beat after reset");

    // dropping after an abort
    pulse_abort();
    wait_drain();
    mark = take_mark();
    push_frame_abort_at_start();
    wait_sent();
    wait_drain();
    expect_frames("start beat while dropping", mark, none);
    expect_events("start beat while dropping", mark, FRAME_BEATS, 0, 0, 0, 0);
    clean_stream_frame("start beat while dropping");

    // dropping after a rejected start
    mark = take_mark();
    reject_next <= 1'b1;
    push_rows(IN_W'(12'h600), 1'b1, 1);
    wait_sent();
    repeat (SETTLE) @(posedge clk);
    reject_next <= 1'b0;
    push_frame_abort_at_start();
    wait_sent();
    wait_drain();
    expect_frames("start beat after a rejected frame", mark, none);
    expect_events("start beat after a rejected frame", mark, WIDTH + FRAME_BEATS, 0, 0, 0, 0);
    clean_stream_frame("start beat after a rejected frame");

    // after the last row: a start beat, a plain beat, a row after an extra row
    mark = take_mark();
    push_frame_abort_at_start();
    wait_sent();
    wait_drain();
    expect_frames("start beat after a complete frame", mark, none);
    expect_events("start beat after a complete frame", mark, FRAME_BEATS, 0, 0, 0, 0);
    clean_stream_frame("start beat after a complete frame");

    mark = take_mark();
    push_abort_beat(IN_W'(12'h200), 1'b0, 1'b0);
    push_row(IN_W'(12'h201), 1'b0, WIDTH - 1);
    wait_sent();
    wait_drain();
    expect_frames("extra row beat after a complete frame", mark, none);
    expect_events("extra row beat after a complete frame", mark, WIDTH, 0, 0, 0, 0);
    clean_stream_frame("extra row beat after a complete frame");

    mark = take_mark();
    push_row(IN_W'(12'h700), 1'b0, WIDTH);
    wait_sent();
    repeat (SETTLE) @(posedge clk);
    push_abort_beat(IN_W'(12'h200), 1'b0, 1'b0);
    push_row(IN_W'(12'h201), 1'b0, WIDTH - 1);
    wait_sent();
    wait_drain();
    expect_frames("row after an extra row", mark, none);
    expect_events("row after an extra row", mark, WIDTH, 1, 0, 0, 0);
    clean_stream_frame("row after an extra row");

    // the rest of a long last row
    mark = take_mark();
    push_rows(IN_W'(12'h300), 1'b1, HEIGHT - 1);
    for (int unsigned x = 0; x < WIDTH + 1; x++)
      beats.push_back(make_beat(IN_W'(12'h380 + x), 0, 0));
    wait_sent();
    repeat (SETTLE) @(posedge clk);
    push_abort_beat(IN_W'(12'h391), 1'b0, 1'b0);
    beats.push_back(make_beat(IN_W'(12'h392), 1'b0, 1'b0));
    beats.push_back(make_beat(IN_W'(12'h393), 1'b0, 1'b1));
    push_row(IN_W'(12'h200), 1'b0, WIDTH);
    wait_sent();
    wait_drain();
    expect_frames("rest of a long last row", mark, complete);
    expect_events("rest of a long last row", mark, 3 + WIDTH, 0, 0, 1, 0);
    clean_stream_frame("rest of a long last row");

    // inside a frame: mid-row, at a row start, in the padding of a short line
    mark = take_mark();
    push_rows(IN_W'(12'h300), 1'b1, 2);
    for (int unsigned x = 0; x < 5; x++) beats.push_back(make_beat(IN_W'(12'h320 + x), 0, 0));
    wait_sent();
    repeat (SETTLE) @(posedge clk);
    push_abort_beat(IN_W'(12'h325), 1'b0, 1'b0);
    for (int unsigned x = 6; x < WIDTH; x++) begin
      beats.push_back(make_beat(IN_W'(12'h320 + x), 1'b0, x == WIDTH - 1));
    end
    push_rows(IN_W'(12'h330), 1'b0, HEIGHT - 3);
    wait_sent();
    wait_drain();
    expect_frames("pixel in mid-row", mark, aborted);
    expect_events("pixel in mid-row", mark, FRAME_BEATS - 2 * WIDTH - 5, 0, 0, 0, 0);
    clean_stream_frame("pixel in mid-row");

    mark = take_mark();
    push_rows(IN_W'(12'h300), 1'b1, 2);
    wait_sent();
    repeat (SETTLE) @(posedge clk);
    push_abort_beat(IN_W'(12'h320), 1'b0, 1'b0);
    push_row(IN_W'(12'h321), 1'b0, WIDTH - 1);
    push_rows(IN_W'(12'h330), 1'b0, HEIGHT - 3);
    wait_sent();
    wait_drain();
    expect_frames("pixel at a row start", mark, aborted);
    expect_events("pixel at a row start", mark, FRAME_BEATS - 2 * WIDTH, 0, 0, 0, 0);
    clean_stream_frame("pixel at a row start");

    mark = take_mark();
    push_rows(IN_W'(12'h300), 1'b1, 1);
    push_row(IN_W'(12'h310), 1'b0, 3);
    wait_sent();
    repeat (6) @(posedge clk);
    push_abort_beat(IN_W'(12'h320), 1'b0, 1'b0);
    push_row(IN_W'(12'h321), 1'b0, WIDTH - 1);
    push_rows(IN_W'(12'h330), 1'b0, HEIGHT - 3);
    wait_sent();
    wait_drain();
    expect_frames("pixel during the padding", mark, aborted);
    expect_events("pixel during the padding", mark, FRAME_BEATS - 2 * WIDTH, 0, 1, 0, 0);
    clean_stream_frame("pixel during the padding");
  endtask

  // The abort lands on each beat of a stream in turn. Beats accepted from
  // the write cycle on are stray, and those accepted before it may be stray
  // too, because the front end can still hold them. A start beat accepted in
  // the write cycle or later starts no frame. A frame whose last pixel left
  // before the abort reached the state machine keeps its outcome, and every
  // other frame ends aborted.
  task automatic sweep(string pattern);
    int unsigned drain_kept = drain_cycles;
    // the drain lasts past the last beat, so no start beat of the stream ends it
    drain_cycles = 4 * FRAME_BEATS;
    stalling = 1'b1;
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      mark_t mark;
      string name;
      int unsigned total;
      int unsigned from_abort;
      int unsigned least;
      int unsigned cut_index;
      name = $sformatf("%s, abort on beat %0d", pattern, offset);
      mark = take_mark();
      if (pattern == "cut at a row start") begin
        push_rows(IN_W'(12'h300), 1'b1, 1);
        cut_index = WIDTH;
        push_rows(IN_W'(12'h400), 1'b1, HEIGHT);
      end else if (pattern == "cut in mid-row") begin
        push_rows(IN_W'(12'h300), 1'b1, 1);
        for (int unsigned x = 0; x < 3; x++) beats.push_back(make_beat(IN_W'(12'h310 + x), 0, 0));
        cut_index = WIDTH + 3;
        push_rows(IN_W'(12'h400), 1'b1, HEIGHT);
      end else begin
        push_rows(IN_W'(12'h300), 1'b1, 1);
        push_row(IN_W'(12'h310), 1'b0, 3);
        cut_index = 0;
        push_rows(IN_W'(12'h330), 1'b0, HEIGHT - 2);
      end
      total = beats.size();
      beats[offset].abort = 1'b1;
      wait_sent();
      wait_drain();
      from_abort = accepted - accepted_at_abort;
      least = from_abort;
      if (stray - mark.stray < least || stray - mark.stray > total) begin
        fail($sformatf(
             "%s: %0d stray beats, expected %0d to %0d", name, stray - mark.stray, least, total));
      end
      if (offset == 0 && stray - mark.stray != total)
        fail($sformatf("%s: %0d stray beats, expected all %0d", name, stray - mark.stray, total));
      if (extra_rows != mark.extra_rows || long_lines != mark.long_lines)
        fail($sformatf("%s: extra row or long line counted", name));
      if (short_lines - mark.short_lines > ((cut_index == 0 && offset > WIDTH + 2) ? 1 : 0))
        fail($sformatf("%s: %0d short lines", name, short_lines - mark.short_lines));
      if (truncations - mark.truncations > ((cut_index != 0 && offset > cut_index) ? 1 : 0))
        fail($sformatf("%s: %0d truncations", name, truncations - mark.truncations));
      if (offset == 0 && requests.size() != mark.requests)
        fail($sformatf("%s: start beat in the write cycle started a frame", name));
      if (cut_index != 0 && offset <= cut_index && requests.size() - mark.requests > 1)
        fail($sformatf("%s: cutting start beat in or after the write cycle started a frame", name));
      for (int unsigned index = mark.requests; index < requests.size(); index++) begin
        if (requests[index] > abort_cycle + 2)
          fail($sformatf(
               "%s: frame requested %0d cycles after the abort write",
               name,
               requests[index] - abort_cycle
               ));
      end
      if (answers - mark.answers != ends.size() - mark.ends) begin
        fail($sformatf(
             "%s: %0d frames accepted and %0d ended",
             name,
             answers - mark.answers,
             ends.size() - mark.ends
             ));
      end
      for (int unsigned index = mark.ends; index < ends.size(); index++) begin
        if (ends[index].cycle > abort_cycle + 1 && ends[index].outcome != OUTCOME_ABORTED)
          fail($sformatf(
               "%s: frame in flight at the abort ended with outcome %0d", name, ends[index].outcome
               ));
        if (ends[index].outcome == OUTCOME_COMPLETE)
          fail($sformatf("%s: a cut or aborted frame ended complete", name));
      end
      clean_stream_frame(name);
    end
    drain_cycles = drain_kept;
    stalling = 1'b0;
  endtask

  // Memory-source frames, with the ABORT written 0 to OFFSETS cycles after
  // START. A START taken before the write cycle runs a frame that ends
  // aborted, and one still held in the write cycle is discarded unless it
  // came in the same write.
  task automatic source_sweep();
    source_memory <= 1'b1;
    repeat (SETTLE) @(posedge clk);
    for (int unsigned offset = 0; offset < OFFSETS; offset++) begin
      mark_t mark;
      string name;
      name = $sformatf("memory source, abort %0d cycles after START", offset);
      mark = take_mark();
      @(posedge clk);
      start_now <= 1'b1;
      repeat (offset) begin
        @(posedge clk);
        start_now <= 1'b0;
      end
      abort_now <= 1'b1;
      @(posedge clk);
      start_now <= 1'b0;
      abort_now <= 1'b0;
      wait_drain();
      if (offset == 0) begin
        // START and ABORT in one write: the start is taken after the drain
        while (ends.size() == mark.ends && cycle < WATCHDOG) @(posedge clk);
        repeat (SETTLE) @(posedge clk);
        if (answers - mark.answers != 1 || ends.size() - mark.ends != 1
            || ends[$].outcome != OUTCOME_COMPLETE)
          fail($sformatf("%s: the start held over the drain did not run a complete frame", name));
        else if (requests[mark.requests] <= drain_end_cycle)
          fail($sformatf("%s: the held start was taken during the drain", name));
      end else begin
        if (answers - mark.answers != ends.size() - mark.ends || answers - mark.answers > 1)
          fail($sformatf(
               "%s: %0d frames accepted and %0d ended",
               name,
               answers - mark.answers,
               ends.size() - mark.ends
               ));
        for (int unsigned index = mark.ends; index < ends.size(); index++) begin
          if (ends[index].outcome != OUTCOME_ABORTED)
            fail($sformatf("%s: frame ended with outcome %0d", name, ends[index].outcome));
        end
        for (int unsigned index = mark.requests; index < requests.size(); index++) begin
          if (requests[index] > abort_cycle)
            fail($sformatf(
                 "%s: frame requested %0d cycles after the abort write",
                 name,
                 requests[index] - abort_cycle
                 ));
        end
      end
      expect_events(name, mark, 0, 0, 0, 0, 0);
      clean_source_frame(name);
    end
  endtask

  initial begin
    string states[$] = '{"SEEK", "DROP", "TAIL", "START", "ACTIVE", "PAD", "MARK", "FETCH"};
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 6;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = 1'b0;
    s_axis_tlast = 1'b0;
    abort_armed = 1'b0;
    abort_now = 1'b0;
    start_now = 1'b0;
    source_memory = 1'b0;
    reject_next = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    exact_cases();
    sweep("cut at a row start");
    sweep("cut in mid-row");
    sweep("short line");
    source_sweep();

    foreach (states[index]) begin
      if (!state_hits.exists(states[index]))
        fail($sformatf("the abort never reached the front end in %s", states[index]));
    end
    foreach (state_hits[name]) begin
      $display("abort in %-6s %4d times, %4d with a beat at the head", name, state_hits[name],
               head_hits.exists(name) ? head_hits[name] : 0);
    end
    if (errors != 0) $fatal(1, "ingest abort cycle test failed: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
