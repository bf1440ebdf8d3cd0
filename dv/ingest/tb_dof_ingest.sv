module tb
  import dof_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = MAX_WIDTH
);

  localparam int unsigned MAX_FRAMES = 16;
  localparam int unsigned MAX_LINES = 64;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    int unsigned width;
    int unsigned height;
    bit          input_12bit;
    bit          reject;
    int unsigned lines;
    int unsigned length[MAX_LINES];
    int unsigned cut;
  } frame_t;

  typedef struct packed {
    logic [PIX_W-1:0] pixel;
    logic             first;
    logic             line_end;
    logic             frame_end;
    logic             truncated;
  } expect_t;

  typedef struct {
    dof_outcome_e outcome;
    int unsigned  rows;
    int unsigned  frame;
  } end_t;

  logic clk;
  logic rst_n = 1'b1;

  dof_cmd_t cmd;
  logic drain;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic s_axis_tuser;
  logic s_axis_tlast;
  logic frame_start;
  logic frame_accept;
  logic frame_reject;
  dof_cfg_t cfg_front;
  logic source_req_valid;
  dof_read_req_t source_req;
  logic source_rsp_ready;
  logic pixel_valid;
  logic pixel_ready;
  dof_pixel_t pixel;
  logic frame_end;
  dof_outcome_e frame_outcome;
  logic [HEIGHT_W-1:0] frame_rows;
  dof_stream_events_t events;
  logic [31:0] bp_cycles;

  dof_ingest #(
      .LINE_DEPTH(LINE_DEPTH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_enable     (rst_n),
      .cmd             (cmd),
      .drain           (drain),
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
      .start_taken     (),
      .source_req_valid(source_req_valid),
      .source_req_ready(1'b0),
      .source_req      (source_req),
      .source_rsp_valid(1'b0),
      .source_rsp_ready(source_rsp_ready),
      .source_rsp      ('0),
      .pixel_valid     (pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel           (pixel),
      .frame_end       (frame_end),
      .frame_outcome   (frame_outcome),
      .frame_rows      (frame_rows),
      .events          (events),
      .bp_cycles       (bp_cycles)
  );

  frame_t frames[MAX_FRAMES];
  int unsigned frame_count;
  int unsigned seed;
  int unsigned mode;
  int unsigned ready_percent;
  int unsigned framing;
  int unsigned early_beats;
  expect_t expect_queue[$];
  end_t end_queue[$];
  int unsigned expect_owner[$];
  int unsigned abort_enable;
  logic abort_pulse;
  int unsigned out_row;

  // The abort is timed from the output, so it always cuts the chosen frame
  // however far the line buffer runs behind the stream.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pulse <= 1'b0;
    end else begin
      abort_pulse <= abort_enable != 0 && !abort_seen && !abort_pulse && expect_owner.size() != 0
          && expect_owner[0] == abort_index && out_row == 1
          && out_column == ((abort_enable == 2) ? 0 : 3);
    end
  end

  always_comb begin
    cmd = '0;
    cmd.enable = 1'b1;
    cmd.abort_frame = abort_pulse;
  end
  int unsigned abort_index;
  bit abort_seen;
  bit abort_done;
  int unsigned out_column;
  logic [PIX_W-1:0] out_last;
  logic [IN_W-1:0] beat_data[$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned pixels_checked;
  int unsigned ends_checked;
  int unsigned tready_low;
  int unsigned want_short;
  int unsigned want_long;
  int unsigned want_truncated;
  int unsigned want_extra;
  int unsigned want_early;
  int unsigned got_short;
  int unsigned got_long;
  int unsigned got_truncated;
  int unsigned got_extra;
  int unsigned got_early;
  bit stream_done;
  int unsigned starts_on_beat;
  logic start_beat_before;

  // backpressure per frame, counted by the driver on every beat but the start beat
  int sending_frame = -1;
  int unsigned frame_stalls[MAX_FRAMES];
  bit bp_checkable[MAX_FRAMES];
  int unsigned port_starts;
  int unsigned head_starts;
  int unsigned bp_checked;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endtask

  function automatic logic [PIX_W-1:0] normalize(logic [IN_W-1:0] data, bit input_12bit);
    return input_12bit ? data[PIX_W-1:0] : {data[7:0], 4'b0000};
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: %0d pixels checked, %0d still expected", pixels_checked,
               expect_queue.size());
      $fatal(1, "ingest test failed: watchdog");
    end
  end

  // stream scenarios
  task automatic plan();
    int unsigned count;
    frame_count = 0;
    for (int index = 0; index < MAX_FRAMES; index++) begin
      frame_t frame;
      frame.width = 8 + $urandom_range(40);
      frame.height = 2 + $urandom_range(6);
      frame.input_12bit = (mode == 1) ? 1'b0 : (mode == 0) ? 1'b1 : 1'(chance(50));
      frame.reject = 1'b0;
      frame.cut = 0;
      frame.lines = frame.height;
      for (int line = 0; line < MAX_LINES; line++) frame.length[line] = frame.width;
      if (mode == 2) begin
        count = $urandom_range(5);
        frame.reject = index == 3;
        case (count)
          0: frame.length[$urandom_range(frame.height-1)] = 1 + $urandom_range(frame.width - 2);
          1: frame.length[$urandom_range(frame.height-1)] = frame.width + 1 + $urandom_range(9);
          2: begin
            frame.lines = 1 + $urandom_range(frame.height - 2);
            frame.cut   = 1 + $urandom_range(frame.width - 2);
          end
          3: begin
            frame.lines = 1 + $urandom_range(frame.height - 2);
          end
          4: frame.lines = frame.height + 1 + $urandom_range(2);
          default: ;
        endcase
        if (chance(30)) frame.length[0] = frame.width + 3;
      end
      frames[index] = frame;
      frame_count++;
    end
    if (mode == 2) begin
      // a frame cut after a long last line, and a frame cut inside its first line
      frames[6].height = 5;
      frames[6].lines = 2;
      frames[6].length[1] = frames[6].width + 4;
      frames[6].cut = frames[6].width + 2;
      frames[7].lines = 1;
      frames[7].cut = 1;
    end
    if (framing == 1) begin
      // one-pixel first lines, tuser and tlast on one beat, one of them the cut of frame 2
      frames[2].lines = 1 + $urandom_range(frames[2].height - 2);
      frames[2].cut = frames[2].width - 1;
      frames[3].length[0] = 1;
      frames[5].length[0] = 1;
      frames[8].length[0] = 1;
      frames[8].length[1] = 1;
    end
    if (framing == 2) begin
      // cuts in the last row, two by a tuser beat in its last pixel and one after its first pixel
      frames[2].lines = frames[2].height - 1;
      frames[2].cut = frames[2].width - 1;
      frames[4].lines = frames[4].height - 1;
      frames[4].cut = frames[4].width - 1;
      frames[5].length[0] = 1;
      frames[6].lines = frames[6].height - 1;
      frames[6].cut = 1;
    end

    // a clean last frame, since only the next tuser shows that a frame was cut short
    frames[frame_count-1].reject = 1'b0;
    frames[frame_count-1].cut = 0;
    frames[frame_count-1].lines = frames[frame_count-1].height;
    for (int line = 0; line < MAX_LINES; line++) begin
      frames[frame_count-1].length[line] = frames[frame_count-1].width;
    end
  endtask

  function automatic void push_expect(expect_t item, int index);
    expect_queue.push_back(item);
    expect_owner.push_back(index);
  endfunction

  // lone frame end of a truncated frame
  function automatic void push_truncated_end(int index, int unsigned rows);
    expect_t item;
    item = '0;
    item.frame_end = 1'b1;
    item.truncated = 1'b1;
    push_expect(item, index);
    end_queue.push_back('{OUTCOME_TRUNCATED, rows, index});
    want_truncated++;
  endfunction

  // independent model of the stream rules
  task automatic model();
    int unsigned rows;
    want_early = early_beats;
    for (int index = 0; index < frame_count; index++) begin
      frame_t frame;
      logic [PIX_W-1:0] last;
      bit complete;
      int unsigned total;
      frame = frames[index];
      total = frame.lines + ((frame.cut != 0) ? 1 : 0);
      if (frame.reject) begin
        for (int line = 0; line < total; line++) begin
          int unsigned length;
          length = (line == frame.lines) ? frame.cut : frame.length[line];
          repeat (length) void'(beat_data.pop_front());
          want_early += length;
        end
        continue;
      end
      rows = 0;
      complete = 1'b0;
      for (int line = 0; line < total; line++) begin
        int unsigned length;
        bit cut_line;
        logic [PIX_W-1:0] values[$];
        cut_line = line == frame.lines;
        length   = cut_line ? frame.cut : frame.length[line];
        values.delete();
        for (int beat = 0; beat < length; beat++) begin
          values.push_back(normalize(beat_data.pop_front(), frame.input_12bit));
        end
        if (complete) begin
          want_extra++;
          continue;
        end
        if (!cut_line && length < frame.width) want_short++;
        if (length > frame.width) want_long++;
        if (cut_line && length >= frame.width) begin
          // the line ended at the frame width before the cut
          for (int x = 0; x < frame.width; x++) begin
            expect_t item;
            item = '0;
            item.pixel = values[x];
            item.first = rows == 0 && x == 0;
            item.line_end = x == frame.width - 1;
            item.frame_end = item.line_end && rows == frame.height - 1;
            push_expect(item, index);
          end
          rows++;
          if (rows == frame.height) begin
            end_queue.push_back('{OUTCOME_COMPLETE, rows, index});
            complete = 1'b1;
          end else begin
            push_truncated_end(index, rows);
            complete = 1'b1;
          end
          continue;
        end
        for (int x = 0; x < frame.width; x++) begin
          expect_t item;
          item = '0;
          if (x < length) last = values[x];
          item.pixel = last;
          item.first = rows == 0 && x == 0;
          item.line_end = x == frame.width - 1;
          item.frame_end = item.line_end && (cut_line || rows == frame.height - 1);
          item.truncated = item.line_end && cut_line;
          push_expect(item, index);
        end
        rows++;
        if (cut_line) begin
          end_queue.push_back('{OUTCOME_TRUNCATED, rows, index});
          want_truncated++;
          complete = 1'b1;
        end else if (rows == frame.height) begin
          end_queue.push_back('{OUTCOME_COMPLETE, rows, index});
          complete = 1'b1;
        end
      end
      if (!complete) push_truncated_end(index, rows);
    end
  endtask

  // stream driver, one pixel a cycle inside a line
  task automatic send(logic [IN_W-1:0] data, bit user, bit last);
    bit accepted;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= data;
    s_axis_tuser  <= user;
    s_axis_tlast  <= last;
    do begin
      @(negedge clk);
      accepted = s_axis_tready;
      if (!accepted) tready_low++;
      if (!accepted && !user && sending_frame >= 0) frame_stalls[sending_frame]++;
      @(posedge clk);
    end while (!accepted);
  endtask

  task automatic blank(int unsigned cycles);
    s_axis_tvalid <= 1'b0;
    repeat (1 + cycles) @(posedge clk);
  endtask

  initial begin
    logic [IN_W-1:0] sent[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("framing=%d", framing)) framing = 0;
    if (!$value$plusargs("abort=%d", abort_enable)) abort_enable = 0;
    void'($urandom(seed));
    plan();
    for (int index = 0; index < MAX_FRAMES; index++) bp_checkable[index] = 1'b1;
    abort_index = 2 + $urandom_range(3);
    early_beats = (mode == 2) ? 5 : 0;
    for (int index = 0; index < frame_count; index++) begin
      int unsigned total;
      total = frames[index].lines + ((frames[index].cut != 0) ? 1 : 0);
      for (int line = 0; line < total; line++) begin
        int unsigned length;
        length = (line == frames[index].lines) ? frames[index].cut : frames[index].length[line];
        repeat (length) sent.push_back(IN_W'($urandom));
      end
    end
    beat_data = sent;
    model();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    stream_done   = 1'b0;
    @(posedge rst_n);
    repeat (3) @(posedge clk);
    for (int beat = 0; beat < early_beats; beat++) begin
      send(IN_W'($urandom), 1'b0, beat == early_beats - 1);
    end
    blank(20);
    for (int index = 0; index < frame_count; index++) begin
      frame_t frame;
      int unsigned total;
      frame = frames[index];
      total = frame.lines + ((frame.cut != 0) ? 1 : 0);
      sending_frame = index;
      for (int line = 0; line < total; line++) begin
        int unsigned length;
        bit cut_line;
        cut_line = line == frame.lines;
        length   = cut_line ? frame.cut : frame.length[line];
        for (int beat = 0; beat < length; beat++) begin

          send(sent.pop_front(), line == 0 && beat == 0, !cut_line && beat == length - 1);

        end
        if (!cut_line) blank($urandom_range(60));
      end
      if (frame.cut == 0) blank(20 + $urandom_range(200));
    end
    blank(20);
    stream_done = 1'b1;
  end

  // configuration port: answers in the same or the next cycle
  int unsigned starts;
  logic pending;
  logic pending_reject;

  always_comb begin
    cfg_front = '0;
    if (starts < frame_count) begin
      cfg_front.width = WIDTH_W'(frames[starts].width);
      cfg_front.height = HEIGHT_W'(frames[starts].height);
      cfg_front.input_12bit = frames[starts].input_12bit;
    end
  end

  // the register file answers in the cycle after the request
  always_comb begin
    frame_accept = 1'b0;
    frame_reject = 1'b0;
    if (pending) begin
      frame_accept = !pending_reject;
      frame_reject = pending_reject;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts <= 0;
      pending <= 1'b0;
      pending_reject <= 1'b0;
    end else begin
      if (frame_accept || frame_reject) begin
        starts <= starts + 1;
        pending <= 1'b0;
      end else if (frame_start) begin
        pending <= 1'b1;
        pending_reject <= frames[starts].reject;
      end
    end
  end

  // pixel checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_ready <= 1'b0;
    end else begin
      pixel_ready <= chance(ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && pixel_valid && pixel_ready) begin
      if (expect_queue.size() == 0) begin
        fail("unexpected pixel");
      end else begin
        expect_t want;
        int unsigned owner;
        want  = expect_queue[0];
        owner = expect_owner[0];
        if (abort_enable != 0 && owner == abort_index && (abort_seen || pixel != want)) begin
          // the aborted line is padded with its last pixel, or a marker ends the frame
          abort_seen = 1'b1;
          if (pixel.frame_end && !pixel.line_end) begin
            if (out_column != 0 || !pixel.truncated) fail("abort marker inside a line");
          end else begin
            if (out_column == 0 || pixel.pixel != out_last || pixel.truncated != pixel.line_end
                || pixel.frame_end != pixel.line_end) begin
              fail($sformatf("aborted line padding at column %0d", out_column));
            end
          end
          if (pixel.frame_end) begin
            abort_done = 1'b1;
            while (expect_owner.size() != 0 && expect_owner[0] == abort_index) begin
              void'(expect_queue.pop_front());
              void'(expect_owner.pop_front());
            end
          end
        end else begin
          void'(expect_queue.pop_front());
          void'(expect_owner.pop_front());
        end
        out_column = pixel.line_end ? 0 : out_column + (pixel.frame_end ? 0 : 1);
        out_row = pixel.frame_end ? 0 : out_row + (pixel.line_end ? 1 : 0);
        out_last = pixel.pixel;
        if (!(abort_seen && owner == abort_index) && pixel != want) begin
          fail($sformatf(
               "pixel %0d: %03x first %0d line_end %0d frame_end %0d truncated %0d, expected %03x %0d %0d %0d %0d",
               pixels_checked,
               pixel.pixel,
               pixel.first,
               pixel.line_end,
               pixel.frame_end,
               pixel.truncated,
               want.pixel,
               want.first,
               want.line_end,
               want.frame_end,
               want.truncated
               ));
        end
        pixels_checked++;
      end
    end
    if (rst_n && frame_end) begin
      if (end_queue.size() == 0) begin
        fail("unexpected frame end");
      end else begin
        end_t want;
        want = end_queue.pop_front();
        if (bp_checkable[want.frame] && frames[want.frame].lines <= frames[want.frame].height
            && !(abort_enable != 0 && want.frame == abort_index)) begin
          bp_checked++;
          if (bp_cycles != frame_stalls[want.frame]) begin
            fail($sformatf(
                 "BP_CYCLES %0d for frame %0d, expected %0d",
                 bp_cycles,
                 want.frame,
                 frame_stalls[want.frame]
                 ));
          end
        end
        if (abort_enable != 0 && want.frame == abort_index) begin
          if (frame_outcome != OUTCOME_ABORTED) fail("aborted frame without its outcome");
        end else if (frame_outcome != want.outcome || frame_rows != HEIGHT_W'(want.rows)) begin
          fail($sformatf(
               "frame end %0d: outcome %0d rows %0d, expected %0d %0d",
               ends_checked,
               frame_outcome,
               frame_rows,
               want.outcome,
               want.rows
               ));
        end
        ends_checked++;
      end
    end
    // the request follows its start by one cycle
    if (rst_n && frame_start && start_beat_before) starts_on_beat++;
    start_beat_before <= rst_n && s_axis_tvalid && s_axis_tready && s_axis_tuser;

    // The design saves one count, so a frame is checked only when every
    // earlier frame had reached the head as the next start beat was accepted.
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tuser) begin
      if (port_starts >= 1 && port_starts <= MAX_FRAMES) begin
        bp_checkable[port_starts-1] = head_starts >= port_starts;
      end
      port_starts++;
    end
    if (rst_n && frame_start) head_starts++;

    if (rst_n) begin
      got_short += events.short_line;
      got_long += events.long_line;
      got_truncated += events.truncated;
      got_extra += events.extra_rows;
      got_early += events.early_pixels;
    end
  end

  initial begin

    drain = 1'b0;
    // a falling edge at the start resets every flop whatever its initial value
    #1 rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  // end of test
  initial begin
    wait (stream_done);
    repeat (2000) @(posedge clk);
    wait (expect_queue.size() == 0 && end_queue.size() == 0);
    repeat (20) @(posedge clk);
    if (got_short != want_short)
      fail($sformatf("short lines %0d, expected %0d", got_short, want_short));
    if (got_long != want_long) fail($sformatf("long lines %0d, expected %0d", got_long, want_long));
    if (got_truncated != want_truncated) begin
      fail($sformatf("truncations %0d, expected %0d", got_truncated, want_truncated));
    end
    if (got_extra != want_extra)
      fail($sformatf("extra rows %0d, expected %0d", got_extra, want_extra));
    if (abort_enable == 0 && got_early != want_early)
      fail($sformatf("early pixels %0d, expected %0d", got_early, want_early));
    if (ready_percent == 100 && tready_low != 0)
      fail($sformatf("tready low for %0d beats", tready_low));
    $display("pixels %0d, frame ends %0d, tready low %0d, short %0d, long %0d, cut %0d, extra %0d",
             pixels_checked, ends_checked, tready_low, got_short, got_long, got_truncated,
             got_extra);
    $display("frame starts taken with their beat %0d", starts_on_beat);
    if (abort_enable != 0 && !abort_done) fail("no frame was aborted");
    if (ready_percent == 100 && starts_on_beat == 0) fail("no frame start taken with its beat");
    $display("backpressure checked on %0d frame ends", bp_checked);
    if (bp_checked == 0) fail("no frame end had a backpressure count to check");
    if (errors != 0) $fatal(1, "ingest test failed: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
