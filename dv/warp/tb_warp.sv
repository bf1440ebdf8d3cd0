module tb;
  import dof_pkg::*;

  localparam int unsigned MAX_ISSUES = 2048;
  localparam int unsigned RECORD_WORDS = 9;
  localparam int unsigned MAX_IMAGE_WORDS = 65536;
  localparam int unsigned LEVELS = MAX_LEVELS;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned GRAD_PIX_W = 2 * GRAD_W;
  localparam int unsigned GRAD_BASE = 8;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic [31:0]      bx;
    logic [31:0]      by;
    int unsigned      due;
    int unsigned      index;
  } expect_t;

  logic clk;
  logic rst_n;
  dof_cfg_t cfg;
  logic [HEIGHT_W-1:0] frame_rows;
  logic [MAX_LEVELS-1:0][SLOT_W-1:0] j_base_slot;

  logic issue_valid;
  logic issue_first;
  dof_issue_t issue;
  logic mismatch_valid;
  dof_mismatch_t mismatch;

  logic i_window_valid;
  dof_window_req_t i_window_req;
  logic i_window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] i_window_rsp;
  logic grad_window_valid;
  dof_window_req_t grad_window_req;
  logic grad_window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][GRAD_PIX_W-1:0] grad_window_rsp;
  logic j_window_valid;
  dof_window_req_t j_window_req;
  logic j_window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] j_window_rsp;

  // preload ports
  logic [2:0] load_valid;
  logic [2:0] load_ready;
  dof_word_req_t load_req;
  logic [WORD_PIX*PIX_W-1:0] load_pixels;
  logic [WORD_PIX*PIX_W-1:0] load_search;
  logic [WORD_PIX*GRAD_PIX_W-1:0] load_gradients;
  logic [2:0] load_rsp_valid;
  logic [WORD_PIX*PIX_W-1:0] unused_i_rdata;
  logic [WORD_PIX*PIX_W-1:0] unused_j_rdata;
  logic [WORD_PIX*GRAD_PIX_W-1:0] unused_grad_rdata;
  dof_word_req_t i_load_req;
  dof_word_req_t grad_load_req;
  dof_word_req_t j_load_req;

  // dof_pyr and dof_grad register the window request ahead of their store
  logic i_store_valid;
  dof_window_req_t i_store_req;
  logic grad_store_valid;
  dof_window_req_t grad_store_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_store_valid <= 1'b0;
      grad_store_valid <= 1'b0;
    end else begin
      i_store_valid <= i_window_valid;
      grad_store_valid <= grad_window_valid;
    end
  end

  always_ff @(posedge clk) begin
    i_store_req <= i_window_req;
    grad_store_req <= grad_window_req;
  end

  dof_line_store #(
      .KIND (STORE_I),
      .PIX_W(PIX_W),
      .PORTS(1)
  ) u_i_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (i_store_valid),
      .window_req      (i_store_req),
      .window_rsp_valid(i_window_rsp_valid),
      .window_rsp      (i_window_rsp),
      .word_valid      (load_valid[0]),
      .word_ready      (load_ready[0]),
      .word_req        (i_load_req),
      .word_wdata      (load_pixels),
      .word_rsp_valid  (load_rsp_valid[0]),
      .word_rdata      (unused_i_rdata)
  );

  dof_line_store #(
      .KIND (STORE_GRAD),
      .PIX_W(GRAD_PIX_W),
      .PORTS(1)
  ) u_grad_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (grad_store_valid),
      .window_req      (grad_store_req),
      .window_rsp_valid(grad_window_rsp_valid),
      .window_rsp      (grad_window_rsp),
      .word_valid      (load_valid[1]),
      .word_ready      (load_ready[1]),
      .word_req        (grad_load_req),
      .word_wdata      (load_gradients),
      .word_rsp_valid  (load_rsp_valid[1]),
      .word_rdata      (unused_grad_rdata)
  );

  dof_line_store #(
      .KIND (STORE_J),
      .PIX_W(PIX_W),
      .PORTS(1)
  ) u_j_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (j_window_valid),
      .window_req      (j_window_req),
      .window_rsp_valid(j_window_rsp_valid),
      .window_rsp      (j_window_rsp),
      .word_valid      (load_valid[2]),
      .word_ready      (load_ready[2]),
      .word_req        (j_load_req),
      .word_wdata      (load_search),
      .word_rsp_valid  (load_rsp_valid[2]),
      .word_rdata      (unused_j_rdata)
  );

  dof_warp dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .frame_rows           (frame_rows),
      .j_base_slot          (j_base_slot),
      .issue_valid          (issue_valid),
      .issue_first          (issue_first),
      .issue                (issue),
      .i_window_valid       (i_window_valid),
      .i_window_req         (i_window_req),
      .i_window_rsp_valid   (i_window_rsp_valid),
      .i_window_rsp         (i_window_rsp),
      .grad_window_valid    (grad_window_valid),
      .grad_window_req      (grad_window_req),
      .grad_window_rsp_valid(grad_window_rsp_valid),
      .grad_window_rsp      (grad_window_rsp),
      .j_window_valid       (j_window_valid),
      .j_window_req         (j_window_req),
      .j_window_rsp_valid   (j_window_rsp_valid),
      .j_window_rsp         (j_window_rsp),
      .mismatch_valid       (mismatch_valid),
      .mismatch             (mismatch)
  );

  logic [31:0] image_words[MAX_IMAGE_WORDS];
  logic [31:0] issue_words[MAX_ISSUES*RECORD_WORDS+3];
  int unsigned width;
  int unsigned height;
  int unsigned records;
  int unsigned level_offset[LEVELS];
  expect_t expected[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned seed;
  int unsigned pad_fill;
  string cases;

  // ring slots of the three stores
  function automatic int unsigned i_slot_of(int unsigned level, int unsigned row);
    return (8 * (level + 1) + row) % store_rows(STORE_I, level);
  endfunction

  function automatic int unsigned grad_slot_of(int unsigned row);
    return (GRAD_BASE + row) % GRAD_ROWS;
  endfunction

  function automatic int unsigned j_base_of(int unsigned level);
    return store_rows(STORE_J, level) - 8;
  endfunction

  function automatic int unsigned j_slot_of(int unsigned level, int unsigned row);
    return (j_base_of(level) + row) % store_rows(STORE_J, level);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // image planes: I, J, then {Iy, Ix}, level after level
  function automatic logic [31:0] plane(int unsigned level, int unsigned kind, int unsigned row,
                                        int unsigned column);
    int unsigned w;
    int unsigned h;
    w = level_size(width, level);
    h = level_size(height, level);
    return image_words[level_offset[level]+kind*w*h+row*w+column];
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  assign i_load_req = load_req;
  assign grad_load_req = load_req;
  assign j_load_req = load_req;

  // scoreboard
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && mismatch_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("mismatch without an issue in cycle %0d", cycle + 1);
      end else begin
        expect_t item;
        item = expected.pop_front();
        checked++;
        if (item.due != cycle + 1 || mismatch.ctx !== item.ctx || mismatch.bx !== item.bx
            || mismatch.by !== item.by) begin
          errors++;
          if (errors < 20) begin
            $error(
                "record %0d: cycle %0d ctx %0d bx %0d by %0d, expected cycle %0d ctx %0d bx %0d by %0d",
                item.index, cycle + 1, mismatch.ctx, $signed(mismatch.bx), $signed(mismatch.by),
                item.due, item.ctx, $signed(item.bx), $signed(item.by));
          end
        end
      end
    end
  end

  task automatic preload();
    for (int unsigned level = 0; level < LEVELS; level++) begin
      int unsigned w;
      int unsigned h;
      w = level_size(width, level);
      h = level_size(height, level);
      for (int unsigned row = 0; row < h; row++) begin
        for (int unsigned word = 0; word < (w + WORD_PIX - 1) / WORD_PIX; word++) begin
          for (int unsigned pixel = 0; pixel < WORD_PIX; pixel++) begin
            int unsigned column;
            column = clamp(word * WORD_PIX + pixel, 0, w - 1);

            // Columns past the level width are filled from elsewhere in the row when
            // asked, because the stores must clamp at the width and never read them.
            if (pad_fill != 0 && word * WORD_PIX + pixel >= w) begin
              column = (word * WORD_PIX + pixel) * 7 % w;
            end
            load_pixels[pixel*PIX_W+:PIX_W] = PIX_W'(plane(level, 0, row, column));
            load_search[pixel*PIX_W+:PIX_W] = PIX_W'(plane(level, 1, row, column));
            load_gradients[pixel*GRAD_PIX_W+:GRAD_PIX_W] =
                GRAD_PIX_W'(plane(level, 2, row, column));
          end
          load_req.write = 1'b1;
          load_req.level = LEVEL_W'(level);
          load_req.word  = WORD_IDX_W'(word);

          // the three stores use their own slot of the row
          for (int unsigned store = 0; store < 3; store++) begin
            load_req.slot = SLOT_W'((store == 0) ? i_slot_of(level, row) : (store == 1) ?
                                    grad_slot_of(row) : j_slot_of(level, row));
            load_valid = 3'b1 << store;
            @(posedge clk);
            while (!load_ready[store]) @(posedge clk);
            #0.5 load_valid = '0;
          end
        end
      end
    end
  endtask

  task automatic run_issue(int unsigned index, ref int unsigned context_count);
    int unsigned level;
    int unsigned x;
    int unsigned y;
    int flow_x;
    int flow_y;
    int unsigned window_sel;
    int unsigned window;
    int unsigned half;
    int unsigned slots;
    int unsigned h;
    logic reference_ok;
    expect_t item;
    level = issue_words[3+index*RECORD_WORDS];
    x = issue_words[3+index*RECORD_WORDS+1];
    y = issue_words[3+index*RECORD_WORDS+2];
    flow_x = int'(issue_words[3+index*RECORD_WORDS+3]);
    flow_y = int'(issue_words[3+index*RECORD_WORDS+4]);
    window_sel = issue_words[3+index*RECORD_WORDS+5];
    reference_ok = issue_words[3+index*RECORD_WORDS+6][0];
    window = window_size(2'(window_sel));
    half = (window - 1) / 2;
    slots = slot_cycles(2'(window_sel));
    h = level_size(height, level);

    if (cfg.window_sel != 2'(window_sel)) begin
      repeat (40) @(posedge clk);
      #0.5 cfg.window_sel = 2'(window_sel);
      repeat (2) @(posedge clk);
      #0.5;
    end

    for (int unsigned phase = 0; phase < slots; phase++) begin
      issue_valid = 1'b1;
      issue_first = phase == 0;
      issue.ctx = CTX_W'(context_count);
      issue.iteration = ITER_W'(1);
      issue.last_iteration = 1'b1;
      issue.level = LEVEL_W'(level);
      issue.x = X_W'(x);
      issue.y = Y_W'(y);
      issue.flow.x = FLOW_X_W'(flow_x);
      issue.flow.y = FLOW_Y_W'(flow_y);
      issue.reference_ok = reference_ok;
      for (int unsigned row = 0; row < WIN_READ_ROWS; row++) begin
        int unsigned template_row;
        template_row = clamp(int'(y) - int'(half) + int'(phase * WARP_ROWS + row), 0, h - 1);
        issue.i_slot[row] = SLOT_W'(i_slot_of(level, template_row));
        issue.grad_slot[row] = SLOT_W'(grad_slot_of(template_row));
      end
      if (phase == slots - 1) begin
        item.ctx = CTX_W'(context_count);
        item.bx = issue_words[3+index*RECORD_WORDS+7];
        item.by = issue_words[3+index*RECORD_WORDS+8];
        item.due = cycle + 1 + dut.WARP_LATENCY;
        item.index = index;
        expected.push_back(item);
      end
      @(posedge clk);
      #0.5;
    end
    issue_valid = 1'b0;
    issue_first = 1'b0;
    context_count++;

    // idle cycles between slots, as after every 16 slots
    if ($urandom_range(9) < 3) repeat ($urandom_range(3, 1)) @(posedge clk);
  endtask

  initial begin
    int unsigned context_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pad_fill=%d", pad_fill)) pad_fill = 0;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases/warp";
    void'($urandom(seed));
    $readmemh({cases, "/images.hex"}, image_words);
    $readmemh({cases, "/issues.hex"}, issue_words);
    records = issue_words[0];
    width   = issue_words[1];
    height  = issue_words[2];
    if (records == 0 || records > MAX_ISSUES || $isunknown(issue_words[0])) begin
      $error("no warp vectors");
      $finish;
    end
    for (int unsigned index = 0; index < records; index++) begin
      if (issue_words[3+index*RECORD_WORDS] >= LEVELS) begin
        $error("record %0d is at level %0d of a build with %0d levels", index,
               issue_words[3+index*RECORD_WORDS], LEVELS);
        $finish;
      end
    end
    level_offset[0] = 0;
    for (int unsigned level = 1; level < LEVELS; level++) begin
      level_offset[level] = level_offset[level-1] +
          3 * level_size(width, level - 1) * level_size(height, level - 1);
    end

    errors = 0;
    checked = 0;
    cycle = 0;
    cfg = '0;
    cfg.width = WIDTH_W'(width);
    cfg.height = HEIGHT_W'(height);
    frame_rows = HEIGHT_W'(height);
    cfg.levels = LEVELS_W'(LEVELS);
    cfg.window_sel = 2'd0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      j_base_slot[level] = SLOT_W'(j_base_of(level));
    end
    issue_valid = 1'b0;
    issue_first = 1'b0;
    issue = '0;
    load_valid = '0;
    load_req = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    preload();
    repeat (4) @(posedge clk);
    #0.5;

    context_count = 0;
    for (int unsigned index = 0; index < records; index++) begin
      run_issue(index, context_count);
    end
    repeat (dut.WARP_LATENCY + 8) @(posedge clk);

    if (expected.size() != 0) begin
      errors++;
      $error("%0d mismatches never came out", expected.size());
    end
    $display("warp test, WARP_ROWS %0d, latency %0d: %0d records checked, %0d errors", WARP_ROWS,
             dut.WARP_LATENCY, checked, errors);
    if (errors == 0 && checked == records) $display("warp test passed");
    else $error("warp test failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

endmodule
