module tb
  import dof_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = MAX_WIDTH
);

  localparam int unsigned MAX_FRAMES = 12;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned BLOCK_BEATS = ROW_ALIGN / BEAT_BYTES;
  localparam int unsigned LANES = AXI_DATA_W / IN_W;

  typedef struct {
    int unsigned           width;
    int unsigned           height;
    bit                    input_12bit;
    bit                    reject;
    logic [AXI_ADDR_W-1:0] base;
    int unsigned           pitch;
  } frame_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       due;
    bit                    error;
  } read_t;

  typedef struct packed {
    logic [PIX_W-1:0] pixel;
    logic             first;
    logic             line_end;
    logic             frame_end;
    logic             truncated;
  } expect_t;

  logic clk;
  logic rst_n = 1'b1;

  dof_cmd_t cmd;
  logic drain;
  logic pending;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic frame_start;
  logic frame_accept;
  logic frame_reject;
  dof_cfg_t cfg_front;
  logic start_taken;
  logic source_req_valid;
  logic source_req_ready;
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
  // stream events stay quiet in memory-source mode and are checked as a whole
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
      .s_axis_tdata    (16'h0fff),
      .s_axis_tuser    (1'b0),
      .s_axis_tlast    (1'b0),
      .frame_start     (frame_start),
      .frame_accept    (frame_accept),
      .frame_reject    (frame_reject),
      .cfg_front       (cfg_front),
      .pending         (pending),
      .start_taken     (start_taken),
      .source_req_valid(source_req_valid),
      .source_req_ready(source_req_ready),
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
      .bp_cycles       (bp_cycles)
  );

  frame_t frames[MAX_FRAMES];
  int unsigned frame_count;
  int unsigned seed;
  int unsigned mode;
  int unsigned ready_percent;
  int unsigned max_latency;
  int unsigned request_stall;
  int unsigned response_gap;
  int unsigned abort_mode;
  int unsigned abort_index;
  int unsigned max_width;

  int unsigned errors;
  longint unsigned cycle;
  int unsigned pixels_checked;
  int unsigned ends_checked;
  int unsigned rows_requested;
  int unsigned outstanding;
  int unsigned outstanding_peak;
  int unsigned page_crossings;
  int unsigned tready_high;
  int unsigned event_count;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endtask

  // memory contents, any 16-bit value
  function automatic logic [IN_W-1:0] memory(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] mixed;
    mixed = (addr[31:0] >> 1) * 32'h9e37_79b1 ^ 32'(addr[39:32]) * 32'h85eb_ca6b;
    return mixed[23:8];
  endfunction

  function automatic logic [PIX_W-1:0] normalize(logic [IN_W-1:0] data, bit input_12bit);
    return input_12bit ? data[PIX_W-1:0] : {data[7:0], 4'b0000};
  endfunction

  function automatic int unsigned round_up64(int unsigned value);
    return (value + 63) / 64 * 64;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: %0d pixels checked, %0d frame ends", pixels_checked, ends_checked);
      $fatal(1, "ingest source test failed: watchdog");
    end
  end

  // frames: widths that leave a partial block, pitches above the row, bases
  // near 4 KB pages
  task automatic plan();
    frame_count = MAX_FRAMES;
    for (int index = 0; index < MAX_FRAMES; index++) begin
      frame_t frame;
      frame.width = 1 + $urandom_range(max_width - 1);
      if (index == 0) frame.width = max_width;
      if (index == 1) frame.width = 33;
      frame.height = 2 + $urandom_range(5);
      frame.input_12bit = (mode == 1) ? 1'b0 : (mode == 0) ? 1'b1 : 1'(chance(50));
      frame.reject = index == 4;
      frame.pitch = round_up64(2 * frame.width) + 64 * $urandom_range(3);
      frame.base = {8'($urandom), 32'($urandom)};
      frame.base[5:0] = '0;
      if (chance(50)) frame.base[11:0] = 12'(4096 - 64 * (1 + $urandom_range(3)));
      frames[index] = frame;
    end
  endtask

  // configuration port, answering in the same or the next cycle
  int unsigned starts;
  logic answer_due;

  always_comb begin
    cfg_front = '0;
    if (starts < frame_count) begin
      cfg_front.width = WIDTH_W'(frames[starts].width);
      cfg_front.height = HEIGHT_W'(frames[starts].height);
      cfg_front.input_12bit = frames[starts].input_12bit;
      cfg_front.src_base = frames[starts].base;
      cfg_front.src_pitch = PITCH_W'(frames[starts].pitch);
    end
    frame_accept = 1'b0;
    frame_reject = 1'b0;
    if (answer_due) begin
      frame_accept = !frames[starts].reject;
      frame_reject = frames[starts].reject;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts <= 0;
      answer_due <= 1'b0;
    end else begin
      if (frame_accept || frame_reject) begin
        starts <= starts + 1;
        answer_due <= 1'b0;
      end else if (frame_start) begin
        answer_due <= 1'b1;
      end
    end
  end

  // held start, as the register file keeps it
  logic start_held;
  logic abort_pulse;
  int unsigned starts_requested;

  always_comb begin
    cmd = '0;
    cmd.enable = 1'b1;
    cmd.source_memory = 1'b1;
    cmd.start = start_held;
    cmd.abort_frame = abort_pulse;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (pending) begin
      pending <= !chance(5);
    end else begin
      pending <= chance(1);
    end
  end

  // the request follows the start by one cycle
  logic pending_before;
  logic drain_before;

  always @(posedge clk) begin
    if (rst_n && frame_start && (pending_before || drain_before)) begin
      fail("frame start while pending or draining");
    end
    pending_before <= pending;
    drain_before   <= drain;
    if (rst_n && start_taken && !start_held) fail("start taken while none is held");
    if (rst_n && s_axis_tready) tready_high++;
    if (rst_n && events != '0) event_count++;
  end

  // read client: requests in row order, data after a random latency
  read_t reads[$];
  int unsigned expected_row;
  int unsigned request_frame;
  int unsigned beat_index;
  int unsigned error_row;
  bit error_armed;
  bit halted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_req_ready <= 1'b0;
    end else begin
      source_req_ready <= halted || !chance(request_stall);
    end
  end

  always @(posedge clk) begin
    if (rst_n && source_req_valid && source_req_ready && !halted) begin
      frame_t frame;
      read_t entry;
      longint unsigned due;
      frame = frames[request_frame];
      if (source_req.addr !== frame.base + AXI_ADDR_W'(expected_row * frame.pitch)
          || 32'(source_req.bytes) != 2 * frame.width || 32'(source_req.row) != expected_row) begin
        fail($sformatf(
             "request %h, %0d bytes, row %0d; expected %h, %0d bytes, row %0d",
             source_req.addr,
             source_req.bytes,
             source_req.row,
             frame.base + AXI_ADDR_W'(expected_row * frame.pitch),
             2 * frame.width,
             expected_row
             ));
      end
      if (source_req.addr[11:0] + 12'(round_up64(
              2 * frame.width
          ) - 1) < source_req.addr[11:0]) begin
        page_crossings++;
      end
      entry.addr = source_req.addr;
      entry.beats = round_up64(2 * frame.width) / BEAT_BYTES;
      due = cycle + 1 + $urandom_range(max_latency);
      if (reads.size() != 0 && due < reads[$].due) due = reads[$].due;
      entry.due   = due;
      entry.error = error_armed && request_frame == abort_index && expected_row == error_row;
      reads.push_back(entry);
      rows_requested++;
      outstanding++;
      if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      expected_row++;
    end
    if (rst_n && frame_accept) begin
      request_frame = starts;
      expected_row  = 0;
    end
  end

  // An error response or an abort halts the master, which drops every
  // outstanding read and releases the drain once they have all returned.
  int unsigned drain_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_rsp_valid <= 1'b0;
      source_rsp <= '0;
      drain <= 1'b0;
      beat_index = 0;
      halted = 1'b0;
      drain_left = 0;
    end else begin
      if (abort_pulse) halted = 1'b1;
      if (drain) begin
        if (drain_left == 0) begin
          reads.delete();
          outstanding = 0;
          beat_index = 0;
          halted = 1'b0;
          drain <= 1'b0;
        end else begin
          drain_left--;
        end
      end else if (halted) begin
        drain <= 1'b1;
        drain_left = 20 + $urandom_range(max_latency);
        source_rsp_valid <= 1'b0;
      end else begin
        if (source_rsp_valid && source_rsp_ready) begin
          source_rsp_valid <= 1'b0;
          beat_index++;
          if (beat_index == reads[0].beats) begin
            void'(reads.pop_front());
            outstanding--;
            beat_index = 0;
          end
        end
        if ((!source_rsp_valid || source_rsp_ready) && reads.size() != 0) begin
          read_t head;
          head = reads[0];
          if (head.due <= cycle && !chance(response_gap)) begin
            if (head.error) begin
              halted = 1'b1;
              error_armed = 1'b0;
              source_rsp_valid <= 1'b0;
            end else begin
              dof_read_rsp_t beat;
              for (int lane = 0; lane < int'(LANES); lane++) begin
                beat.data[lane*IN_W+:IN_W] =
                    memory(head.addr + AXI_ADDR_W'(beat_index * BEAT_BYTES + 2 * lane));
              end
              beat.last = beat_index + 1 == head.beats;
              source_rsp <= beat;
              source_rsp_valid <= 1'b1;
            end
          end
        end
      end
    end
  end

  // output checks
  expect_t expect_queue[$];
  int unsigned expect_owner[$];
  dof_outcome_e end_outcome[$];
  int unsigned end_rows[$];
  int unsigned end_owner[$];
  bit abort_seen;
  int unsigned out_column;
  logic [PIX_W-1:0] out_last;
  int unsigned aborted_frames;

  task automatic model();
    for (int index = 0; index < frame_count; index++) begin
      frame_t frame;
      frame = frames[index];
      if (frame.reject) continue;
      for (int y = 0; y < frame.height; y++) begin
        for (int x = 0; x < frame.width; x++) begin
          expect_t item;
          logic [AXI_ADDR_W-1:0] addr;
          addr = frame.base + AXI_ADDR_W'(y * frame.pitch + 2 * x);
          item = '0;
          item.pixel = normalize(memory(addr), frame.input_12bit);
          item.first = x == 0 && y == 0;
          item.line_end = x == frame.width - 1;
          item.frame_end = item.line_end && y == frame.height - 1;
          expect_queue.push_back(item);
          expect_owner.push_back(index);
        end
      end
      end_outcome.push_back(
          (abort_mode != 0 && index == abort_index) ? OUTCOME_ABORTED : OUTCOME_COMPLETE);
      end_rows.push_back(frame.height);
      end_owner.push_back(index);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_ready <= 1'b0;
    end else begin
      pixel_ready <= chance(ready_percent);
    end
  end

  // the abort is timed from the output, inside the second row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pulse <= 1'b0;
    end else begin
      abort_pulse <= abort_mode == 1 && !abort_seen && !abort_pulse && !drain
          && expect_owner.size() != 0 && expect_owner[0] == abort_index
          && pixel_valid && pixel_ready && pixel.line_end && !pixel.frame_end;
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
        if (abort_mode != 0 && owner == abort_index && (abort_seen || pixel != want)) begin
          abort_seen = 1'b1;
          if (pixel.frame_end && !pixel.line_end) begin
            if (out_column != 0 || !pixel.truncated) fail("abort marker inside a line");
          end else if (out_column == 0 || pixel.pixel != out_last
              || pixel.truncated != pixel.line_end || pixel.frame_end != pixel.line_end) begin
            fail($sformatf("aborted line padding at column %0d", out_column));
          end
          if (pixel.frame_end) begin
            while (expect_owner.size() != 0 && expect_owner[0] == abort_index) begin
              void'(expect_queue.pop_front());
              void'(expect_owner.pop_front());
            end
          end
        end else begin
          void'(expect_queue.pop_front());
          void'(expect_owner.pop_front());
          if (pixel != want) begin
            fail($sformatf(
                 "frame %0d pixel %0d: %03x first %0d line_end %0d frame_end %0d truncated %0d, expected %03x %0d %0d %0d %0d",
                 owner,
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
        end
        out_column = pixel.line_end ? 0 : out_column + (pixel.frame_end ? 0 : 1);
        out_last   = pixel.pixel;
        pixels_checked++;
      end
    end
    if (rst_n && frame_end) begin
      if (end_outcome.size() == 0) begin
        fail("unexpected frame end");
      end else begin
        dof_outcome_e outcome;
        int unsigned  rows;
        int unsigned  owner;
        outcome = end_outcome.pop_front();
        rows = end_rows.pop_front();
        owner = end_owner.pop_front();
        if (frame_outcome != outcome) begin
          fail($sformatf(
               "frame %0d ends with outcome %0d, expected %0d", owner, frame_outcome, outcome));
        end
        if (outcome == OUTCOME_ABORTED) begin
          aborted_frames++;
        end else if (32'(frame_rows) != rows) begin
          fail($sformatf("frame %0d ends with %0d rows, expected %0d", owner, frame_rows, rows));
        end
        if (bp_cycles != 0) fail($sformatf("BP_CYCLES %0d after a memory-source frame", bp_cycles));
        ends_checked++;
      end
    end
  end

  // starts, each written some time after the previous one was taken; the
  // start after an abort is written during the drain
  initial begin
    start_held = 1'b0;
    s_axis_tvalid = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("latency=%d", max_latency)) max_latency = 200;
    if (!$value$plusargs("request_stall=%d", request_stall)) request_stall = 20;
    if (!$value$plusargs("gap=%d", response_gap)) response_gap = 20;
    if (!$value$plusargs("abort=%d", abort_mode)) abort_mode = 0;
    if (!$value$plusargs("max_width=%d", max_width)) max_width = 200;
    void'($urandom(seed));
    plan();
    abort_index = 2 + $urandom_range(2);
    error_row   = 1 + $urandom_range(frames[abort_index].height - 2);
    error_armed = abort_mode == 2;
    model();
    @(posedge rst_n);
    repeat (3) @(posedge clk);
    for (int index = 0; index < frame_count; index++) begin
      @(negedge clk);
      s_axis_tvalid = chance(50);
      start_held = 1'b1;
      starts_requested++;
      do @(posedge clk); while (!start_taken);
      #1 start_held = 1'b0;
      if (abort_mode != 0 && index == abort_index) begin
        wait (drain);
        repeat ($urandom_range(10)) @(posedge clk);
      end else begin
        repeat ($urandom_range(300)) @(posedge clk);
      end
    end
  end

  initial begin
    drain = 1'b0;
    #1 rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  // end of test
  initial begin
    wait (starts_requested == frame_count && !start_held);
    wait (expect_queue.size() == 0 && end_outcome.size() == 0);
    repeat (100) @(posedge clk);
    if (source_rsp_valid || reads.size() != 0) fail("source reads left over at the end");
    if (tready_high != 0)
      fail($sformatf("tready high in %0d cycles in memory-source mode", tready_high));
    if (event_count != 0) fail($sformatf("%0d stream events in memory-source mode", event_count));
    if (outstanding_peak < 2) fail($sformatf("at most %0d rows outstanding", outstanding_peak));
    if (abort_mode != 0 && aborted_frames != 1) fail("no frame was aborted");
    $display(
        "pixels %0d, frame ends %0d, rows requested %0d, peak rows outstanding %0d, %0d rows across 4 KB",
        pixels_checked, ends_checked, rows_requested, outstanding_peak, page_crossings);
    if (errors != 0) $fatal(1, "ingest source test failed: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
