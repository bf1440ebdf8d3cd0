`timescale 1ns / 1ps

module tb_post;
  import dof_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int unsigned seed = 1;
  int unsigned width = 20;
  int unsigned height = 6;
  int unsigned frames = 3;
  int abort_row = -1;
  logic frame_abort = 1'b0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  dof_cfg_t       cfg;
  logic           result_valid;
  dof_result_t    result;
  logic           flow_credit;
  logic           flow_req_valid;
  logic           flow_req_ready;
  dof_row_write_t flow_req;
  logic           flow_beat_valid;
  logic           flow_beat_ready;
  dof_beat_t      flow_beat;

  logic stats_done;

  dof_post dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .frame_abort    (frame_abort),
      .frame_rows     (cfg.height),
      .frame_end      (1'b0),
      .frame_aborted  (1'b0),
      .result_valid   (result_valid),
      .result         (result),
      .flow_credit    (flow_credit),
      .flow_req_valid (flow_req_valid),
      .flow_req_ready (flow_req_ready),
      .flow_req       (flow_req),
      .flow_beat_valid(flow_beat_valid),
      .flow_beat_ready(flow_beat_ready),
      .flow_beat      (flow_beat),
      .stats_done     (stats_done),
      .stats_valid    (),
      .stats_count    (),
      .stats_tiles    ()
  );

  // expected words, row by row, built from the output rule
  logic [31:0] expected[$][$];
  logic [AXI_ADDR_W-1:0] expected_address[$];
  int unsigned credits = POST_ROW_BUFFERS;
  int unsigned rows_written = 0;
  int unsigned expected_rows;
  int unsigned expected_number[$];

  function automatic logic [31:0] pack(int flow_x, int flow_y, logic valid, int conf);
    int out_x;
    int out_y;
    out_x = (-flow_x + 1) >>> 1;
    out_y = (-flow_y + 1) >>> 1;
    return {valid ? 8'(conf) : 8'd0, 11'(out_y), 13'(out_x)};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "watchdog: %0d rows written", rows_written);
    if (rst_n && flow_credit) credits++;
  end

  // results in raster order, one row per free row buffer
  initial begin
    logic [AXI_ADDR_W-1:0] base;
    logic [PITCH_W-1:0] pitch;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("abort_row=%d", abort_row));
    void'($urandom(seed));
    $display("post test: %0dx%0d frames=%0d seed=%0d", width, height, frames, seed);
    expected_rows = frames * height;
    cfg = '0;
    result_valid = 1'b0;
    result = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      // the scheduler starts a frame only once the last one's statistics are done
      if (frame > 0 && !(frame == 2 && abort_row >= 0)) begin
        while (!stats_done) @(posedge clk);
      end
      base = AXI_ADDR_W'(64'h10_0000 * (frame + 1) + 64 * ($urandom % 16));
      pitch = PITCH_W'((width * 4 + 63) / 64 * 64 + 64 * (frame % 3));
      cfg.width = WIDTH_W'(width);
      cfg.height = HEIGHT_W'(height);
      cfg.flow_base = base;
      cfg.flow_pitch = pitch;
      for (int unsigned y = 0; y < height; y++) begin
        logic [31:0] row[$];
        row.delete();
        while (credits == 0) @(posedge clk);
        credits--;
        expected_address.push_back(base + AXI_ADDR_W'(y) * AXI_ADDR_W'(pitch));
        expected_number.push_back(y);
        for (int unsigned x = 0; x < width; x++) begin
          int   flow_x;
          int   flow_y;
          int   conf;
          logic valid;
          // an abort in the middle of a row of the second frame drops that row
          if (frame == 1 && int'(y) == abort_row && x == width / 2) break;
          flow_x = int'($urandom % (2 * CLAMP_X0 + 1)) - int'(CLAMP_X0);
          flow_y = int'($urandom % (2 * CLAMP_Y0 + 1)) - int'(CLAMP_Y0);
          if ($urandom % 8 == 0) flow_x = ($urandom % 2) ? int'(CLAMP_X0) : -int'(CLAMP_X0);
          if ($urandom % 8 == 0) flow_y = ($urandom % 2) ? int'(CLAMP_Y0) : -int'(CLAMP_Y0);
          valid = ($urandom % 4) != 0;
          conf  = 1 + $urandom % 255;
          row.push_back(pack(flow_x, flow_y, valid, conf));
          result_valid <= 1'b1;
          result.flow.x <= FLOW_X_W'(flow_x);
          result.flow.y <= FLOW_Y_W'(flow_y);
          result.valid <= valid;
          result.conf <= valid ? CONF_W'(conf) : CONF_W'($urandom);
          result.line_end <= x == width - 1;
          result.frame_end <= x == width - 1 && y == height - 1;
          @(posedge clk);
          result_valid <= 1'b0;
          repeat (1 + $urandom % 3) @(posedge clk);
        end
        if (frame == 1 && int'(y) == abort_row) begin
          void'(expected_address.pop_back());
          void'(expected_number.pop_back());
          repeat (2) @(posedge clk);
          frame_abort <= 1'b1;
          repeat (5) @(posedge clk);
          frame_abort <= 1'b0;
          credits++;
          expected_rows -= height - y;
          break;
        end
        expected.push_back(row);
      end
      repeat (20) @(posedge clk);
    end
  end

  // flow write client stand-in
  logic requested = 1'b0;
  int unsigned beat_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_req_ready  <= 1'b0;
      flow_beat_ready <= 1'b0;
    end else begin
      flow_req_ready  <= ($urandom % 3) == 0;
      flow_beat_ready <= ($urandom % 4) != 0;
      if (flow_req_valid && flow_req_ready) begin
        if (requested) fail("second request before the beats of a row");
        if (expected_address.size() == 0) begin
          fail("request without a row");
        end else begin
          logic [AXI_ADDR_W-1:0] address;
          address = expected_address.pop_front();
          if (flow_req.addr != address)
            fail($sformatf("row address %h, expected %h", flow_req.addr, address));
        end
        if (flow_req.bytes != ROW_BYTES_W'(4 * width)) fail("row bytes");
        if (flow_req.level != '0) fail("row level");
        if (expected_number.size() == 0 || flow_req.row != Y_W'(expected_number.pop_front()))
          fail("row number");
        requested  = 1'b1;
        beat_count = 0;
      end
      if (flow_beat_valid && flow_beat_ready) begin
        int unsigned beats;
        beats = (width + 3) / 4;
        if (!requested) fail("beat before its row request");
        if (expected.size() == 0) begin
          fail("beat without a row");
        end else begin
          for (int unsigned lane = 0; lane < 4; lane++) begin
            int unsigned x;
            x = beat_count * 4 + lane;
            if (x < width && flow_beat.data[32*lane+:32] != expected[0][x])
              fail($sformatf(
                   "row %0d word %0d: %h, expected %h",
                   rows_written,
                   x,
                   flow_beat.data[32*lane+:32],
                   expected[0][x]
                   ));
          end
        end
        if (flow_beat.last != (beat_count + 1 == beats)) fail("beat last flag");
        beat_count++;
        if (flow_beat.last) begin
          void'(expected.pop_front());
          requested = 1'b0;
          rows_written++;
          if (rows_written == expected_rows) begin
            repeat (4) @(posedge clk);
            if (credits != POST_ROW_BUFFERS) fail($sformatf("%0d credits at the end", credits));
            if (errors == 0) $display("PASS");
            else $fatal(1, "FAIL: %0d errors", errors);
            $finish;
          end
        end
      end
    end
  end

endmodule
