module tb;
  import dof_pkg::*;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned HEIGHT = 4;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned OFFSETS = 10;

  logic clk;
  logic rst_n;

  dof_cmd_t cmd;
  logic drain;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [IN_W-1:0] s_axis_tdata;
  logic s_axis_tuser;
  logic s_axis_tlast;
  logic frame_start;
  logic frame_accept;
  dof_cfg_t cfg_front;
  logic pixel_valid;
  logic pixel_ready;
  dof_pixel_t pixel;
  logic frame_end;
  dof_outcome_e frame_outcome;
  logic [HEIGHT_W-1:0] frame_rows;

  dof_ingest dut (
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
      .frame_reject    (1'b0),
      .cfg_front       (cfg_front),
      .pending         (1'b0),
      .start_taken     (),
      .source_req_valid(),
      .source_req_ready(1'b0),
      .source_req      (),
      .source_rsp_valid(1'b0),
      .source_rsp_ready(),
      .source_rsp      ('0),
      .pixel_valid     (pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel           (pixel),
      .frame_end       (frame_end),
      .frame_outcome   (frame_outcome),
      .frame_rows      (frame_rows),
      .events          (),
      .bp_cycles       (),
      .dropping        ()
  );

  int unsigned edge_case;
  int unsigned drain_cycles;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned starts = 0;
  int unsigned pixels = 0;
  int unsigned firsts = 0;
  dof_outcome_e outcomes[$];
  logic [PIX_W-1:0] first_pixels[$];
  int unsigned rows[$];
  int unsigned start_cycles[$];
  int unsigned end_cycles[$];
  int unsigned abort_cycle;
  bit in_frame = 1'b0;

  // abort on the accepted start beat, or one cycle after it
  logic abort_on_beat;
  logic abort_next;
  int unsigned drain_left;

  assign cmd.enable = 1'b1;
  assign cmd.source_memory = 1'b0;
  assign cmd.start = 1'b0;
  assign cmd.abort_write = 1'b0;
  assign cmd.abort_frame = abort_next
      || abort_on_beat && s_axis_tvalid && s_axis_tready && s_axis_tuser;

  // every start is accepted in the cycle after its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_accept <= 1'b0;
    else frame_accept <= frame_start;
  end
  assign pixel_ready = 1'b1;

  always_comb begin
    cfg_front = '0;
    cfg_front.width = WIDTH_W'(WIDTH);
    cfg_front.height = HEIGHT_W'(HEIGHT);
    cfg_front.input_12bit = 1'b1;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // drain after every abort
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain <= 1'b0;
      drain_left <= 0;
    end else if (cmd.abort_frame) begin
      drain <= 1'b1;
      drain_left <= drain_cycles;
    end else if (drain_left > 1) begin
      drain_left <= drain_left - 1;
    end else begin
      drain <= 1'b0;
      drain_left <= 0;
    end
  end

  // monitor
  always @(posedge clk) begin
    if (rst_n) begin
      // the request follows its start by one cycle
      if (frame_start) begin
        starts++;
        start_cycles.push_back(cycle - 1);
      end
      if (cmd.abort_frame) abort_cycle = cycle;
      if (pixel_valid && pixel_ready) begin
        pixels++;
        if (pixel.first) begin
          firsts++;
          first_pixels.push_back(pixel.pixel);
          in_frame = 1'b1;
        end else if (!in_frame) begin
          fail($sformatf("pixel %03h outside a frame", pixel.pixel));
        end
        if (pixel.frame_end) in_frame = 1'b0;
      end
      if (frame_end) begin
        outcomes.push_back(frame_outcome);
        end_cycles.push_back(cycle);
        rows.push_back(int'(frame_rows));
      end
    end
  end

  task automatic send(logic [IN_W-1:0] data, bit user, bit last);
    bit accepted;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= data;
    s_axis_tuser  <= user;
    s_axis_tlast  <= last;
    do begin
      @(negedge clk);
      accepted = s_axis_tready;
      @(posedge clk);
    end while (!accepted);
    abort_on_beat <= 1'b0;
  endtask

  task automatic send_frame(int unsigned base);
    for (int unsigned y = 0; y < HEIGHT; y++) begin
      for (int unsigned x = 0; x < WIDTH; x++) begin
        send(IN_W'(base + y * WIDTH + x), x == 0 && y == 0, x == WIDTH - 1);
      end
    end
  endtask

  // beats after the start beat of the aborted line
  task automatic send_line_rest();
    for (int unsigned x = 1; x < WIDTH; x++) send(IN_W'(12'h200 + x), 1'b0, x == WIDTH - 1);
  endtask

  // one-cycle abort command
  task automatic pulse_abort(int unsigned delay);
    repeat (delay) @(posedge clk);
    abort_next <= 1'b1;
    @(posedge clk);
    abort_next <= 1'b0;
  endtask

  // clean frame once the drain has ended
  task automatic send_clean(int unsigned idle, int unsigned settle);
    s_axis_tvalid <= 1'b0;
    repeat (idle) @(posedge clk);
    wait (!drain);
    repeat (5) @(posedge clk);
    send_frame(12'h100);
    s_axis_tvalid <= 1'b0;
    repeat (settle) @(posedge clk);
  endtask

  // Start beat, an abort after the given delay while the line goes on, then a
  // clean frame. The pulse can end in the cycle that raises drain, so the
  // clean frame waits two cycles before it looks at drain.
  task automatic abort_then_clean(int unsigned delay, int unsigned settle);
    send(IN_W'(12'h200), 1'b1, 1'b0);
    fork
      pulse_abort(delay);
      send_line_rest();
    join
    send_clean(2, settle);
  endtask

  // Row 0, then row 1 ends early: a short line (tlast on its third beat), a
  // start beat after its third beat, or a start beat after a full row. The
  // abort follows after the given delay. Frames in flight at the abort must
  // end aborted, and only the clean frame may start after it. A frame end
  // event one cycle after the abort belongs to a frame that ended in the
  // abort cycle.
  task automatic abort_at_line_end(int unsigned kind, int unsigned delay);
    int unsigned base = start_cycles.size();
    int unsigned ends = outcomes.size();
    int unsigned cleans = 0;
    for (int unsigned x = 0; x < WIDTH; x++) send(IN_W'(12'h300 + x), x == 0, x == WIDTH - 1);
    for (int unsigned x = 0; x < (kind == 3 ? WIDTH : 3); x++) begin
      send(IN_W'(12'h310 + x), 1'b0, kind == 1 ? x == 2 : x == WIDTH - 1);
    end
    fork
      pulse_abort(delay);
      if (kind == 1) begin
        for (int unsigned y = 2; y < HEIGHT; y++) begin
          for (int unsigned x = 0; x < WIDTH; x++) begin
            send(IN_W'(12'h400 + 16 * y + x), 1'b0, x == WIDTH - 1);
          end
        end
      end else begin
        send(IN_W'(12'h200), 1'b1, 1'b0);
        send_line_rest();
      end
    join
    send_clean(2, 100);

    if (start_cycles.size() != outcomes.size()) begin
      fail($sformatf("delay %0d: %0d frame starts and %0d ends", delay, start_cycles.size(),
                     outcomes.size()));
      return;
    end
    for (int unsigned index = base; index < start_cycles.size(); index++) begin
      if (start_cycles[index] <= abort_cycle && end_cycles[index] > abort_cycle
          && outcomes[index] != OUTCOME_ABORTED) begin
        fail($sformatf("delay %0d: frame in flight at the abort ended with outcome %0d", delay,
                       outcomes[index]));
      end
      if (start_cycles[index] > abort_cycle) begin
        cleans++;
        if (outcomes[index] != OUTCOME_COMPLETE || rows[index] != HEIGHT) begin
          fail($sformatf("delay %0d: clean frame ended wrongly", delay));
        end
      end
    end
    if (cleans != 1) fail($sformatf("delay %0d: %0d frames started after the abort", delay, cleans));
    if (first_pixels[first_pixels.size()-1] != PIX_W'(12'h100)) begin
      fail($sformatf("delay %0d: last frame is not the clean one", delay));
    end
    if (ends == outcomes.size()) fail("no frame ended");
  endtask

  task automatic finish_test();
    if (errors != 0) $fatal(1, "ingest abort test failed: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("edge=%d", edge_case)) edge_case = 1;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 30;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = 1'b0;
    s_axis_tlast = 1'b0;
    abort_on_beat = 1'b0;
    abort_next = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (edge_case >= 6) begin
      for (int unsigned delay = 0; delay < 2 * OFFSETS; delay++) begin
        abort_at_line_end(edge_case - 5, delay);
      end
      finish_test();
    end

    if (edge_case == 5) begin
      // A start beat cuts the line short and is still in the line buffer when the abort
      // comes. It was accepted before the abort, so it is stray, like the beats after it.
      send(IN_W'(12'h300), 1'b1, 1'b0);
      for (int unsigned x = 1; x < 3; x++) send(IN_W'(12'h300 + x), 1'b0, 1'b0);
      while (pixels < 1) @(posedge clk);
      abort_then_clean(0, 200);
      if (starts != 2) fail($sformatf("%0d frame starts, expected 2", starts));
      if (outcomes.size() != 2) begin
        fail($sformatf("%0d frame ends, expected 2", outcomes.size()));
      end else begin
        if (outcomes[0] != OUTCOME_ABORTED) fail("cut frame not aborted");
        if (outcomes[1] != OUTCOME_COMPLETE || rows[1] != HEIGHT) fail("clean frame ended wrongly");
      end
      if (firsts != 2 || first_pixels[1] != PIX_W'(12'h100)) begin
        fail($sformatf("%0d first pixels, expected the cut and the clean frame", firsts));
      end
      finish_test();
    end

    if (edge_case == 4) begin
      // The abort follows an accepted start beat by 1 to OFFSETS cycles, and every aborted
      // frame is followed by a clean one. One offset meets the frame's first cycle in ACTIVE,
      // where its start beat is still at the head.
      for (int unsigned offset = 1; offset <= OFFSETS; offset++) begin
        abort_then_clean(offset - 1, 100);
      end
      if (starts != 2 * OFFSETS)
        fail($sformatf("%0d frame starts, expected %0d", starts, 2 * OFFSETS));
      if (outcomes.size() != 2 * OFFSETS) begin
        fail($sformatf("%0d frame ends, expected %0d", outcomes.size(), 2 * OFFSETS));
      end else begin
        foreach (outcomes[index]) begin
          if (index % 2 == 0 && outcomes[index] != OUTCOME_ABORTED) begin
            fail($sformatf("frame %0d not aborted", index));
          end
          if (index % 2 == 1 && (outcomes[index] != OUTCOME_COMPLETE || rows[index] != HEIGHT)) begin
            fail($sformatf("clean frame %0d ended wrongly", index));
          end
        end
      end
      finish_test();
    end

    if (edge_case == 3) begin
      // The abort comes in mid-line with a start beat. The line is padded while the short
      // drain ends, so the start beat reaches the head after the drain.
      send(IN_W'(12'h300), 1'b1, 1'b0);
      for (int unsigned x = 1; x < 4; x++) send(IN_W'(12'h300 + x), 1'b0, 1'b0);
      while (pixels < 2) @(posedge clk);
      fork
        pulse_abort(0);
        send(IN_W'(12'h200), 1'b1, 1'b0);
      join
    end else begin
      // the start beat meets the abort command, or the abort follows it
      if (edge_case == 1) abort_on_beat <= 1'b1;
      send(IN_W'(12'h200), 1'b1, 1'b0);
      if (edge_case == 2) pulse_abort(0);
    end
    send_line_rest();
    send_clean(0, 200);

    if (edge_case == 3) begin
      if (pixels != WIDTH + WIDTH * HEIGHT) begin
        fail($sformatf("%0d pixels, expected %0d", pixels, WIDTH + WIDTH * HEIGHT));
      end
      if (firsts != 2 || first_pixels[0] != PIX_W'(12'h300) || first_pixels[1] != PIX_W'(12'h100))
      begin
        fail($sformatf("%0d first pixels, expected the aborted and the clean frame", firsts));
      end
    end else begin
      if (pixels != WIDTH * HEIGHT)
        fail($sformatf("%0d pixels, expected %0d", pixels, WIDTH * HEIGHT));
      if (firsts != 1 || first_pixels[0] != PIX_W'(12'h100)) begin
        fail($sformatf("%0d first pixels, expected the clean frame's only", firsts));
      end
    end
    if (edge_case == 1) begin
      if (starts != 1) fail($sformatf("%0d frame starts, expected 1", starts));
      if (outcomes.size() != 1) begin
        fail($sformatf("%0d frame ends, expected 1", outcomes.size()));
      end else if (outcomes[0] != OUTCOME_COMPLETE || rows[0] != HEIGHT) begin
        fail("clean frame ended wrongly");
      end
    end else begin
      if (starts != 2) fail($sformatf("%0d frame starts, expected 2", starts));
      if (outcomes.size() != 2) begin
        fail($sformatf("%0d frame ends, expected 2", outcomes.size()));
      end else begin
        if (outcomes[0] != OUTCOME_ABORTED || rows[0] != (edge_case == 3 ? 1 : 0)) begin
          fail("aborted frame ended wrongly");
        end
        if (outcomes[1] != OUTCOME_COMPLETE || rows[1] != HEIGHT) fail("clean frame ended wrongly");
      end
    end
    finish_test();
  end

endmodule
