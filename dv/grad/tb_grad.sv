module tb;
  import dof_pkg::*;
  import dof_grad_pkg::*;

  localparam int unsigned MAX_PIXELS = 16384;
  localparam int unsigned MAX_GROUPS = 2048;
  localparam int unsigned MAX_TENSORS = 16384;
  localparam int unsigned MAX_FRAMES = 4;
  localparam int unsigned WATCHDOG = 400000;

  logic clk;
  logic rst_n;
  logic abort;
  dof_cfg_t cfg;
  logic frame_base_valid;
  logic back_start;
  logic [FRAME_CNT_W-1:0] back_frame;

  // An abort at a chosen cycle, after which the run restarts from the first
  // group on ring bases past every row written before
  int unsigned abort_at;
  int unsigned parity_offset;
  int unsigned groups_accepted;
  logic stopped;

  // a group or tensor passed in the abort cycle is dropped, as the scheduler
  // and the solver do
  always @(posedge clk) begin
    if (!rst_n) groups_accepted <= 0;
    else if (group_valid && group_ready && !abort) groups_accepted <= groups_accepted + 1;
  end
  dof_ring_ptr_t frame_base;
  logic [FRAME_CNT_W-1:0] frame_base_number;

  logic group_valid;
  logic group_ready;
  dof_group_t group;
  logic i_word_valid;
  logic i_word_ready;
  dof_word_req_t i_word_req;
  logic i_word_rsp_valid;
  logic [I_WORD_W-1:0] i_word_rdata;
  logic window_valid;
  dof_window_req_t window_req;
  logic window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][IXY_W-1:0] window_rsp;
  dof_ring_ptr_t write_ptr;
  dof_ring_ptr_t release_ptr;
  logic tensor_valid;
  logic tensor_ready;
  dof_tensor_t tensor;

  dof_grad dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .cfg              (cfg),
      .frame_base_valid (frame_base_valid),
      .frame_base       (frame_base),
      .frame_base_number(frame_base_number),
      .back_start       (back_start),
      .back_frame       (back_frame),
      .group_valid      (group_valid),
      .group_ready      (group_ready),
      .group            (group),
      .i_word_valid     (i_word_valid),
      .i_word_ready     (i_word_ready),
      .i_word_req       (i_word_req),
      .i_word_rsp_valid (i_word_rsp_valid),
      .i_word_rdata     (i_word_rdata),
      .window_valid     (window_valid),
      .window_req       (window_req),
      .window_rsp_valid (window_rsp_valid),
      .window_rsp       (window_rsp),
      .write_ptr        (write_ptr),
      .release_ptr      (release_ptr),
      .tensor_valid     (tensor_valid),
      .tensor_ready     (tensor_ready),
      .tensor           (tensor)
  );

  // vectors
  logic [31:0] header[8];
  logic [11:0] pixels[MAX_PIXELS];
  logic [25:0] ixy[MAX_PIXELS];
  logic [47:0] groups[MAX_GROUPS];
  logic [103:0] tensors[MAX_TENSORS];
  int unsigned width;
  int unsigned height;
  int unsigned levels;
  int unsigned window_sel;
  int unsigned frames;
  int unsigned group_total;
  int unsigned tensor_total;
  int unsigned half;
  int unsigned level_w[MAX_LEVELS];
  int unsigned level_h[MAX_LEVELS];
  int unsigned image_base[MAX_FRAMES][MAX_LEVELS];
  int unsigned i_base[MAX_FRAMES][MAX_LEVELS];
  int unsigned grad_base[MAX_FRAMES][MAX_LEVELS];
  int unsigned first_group[MAX_FRAMES];
  int unsigned dropped;
  int unsigned taken;
  int unsigned restarts;

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned window_checks;
  int unsigned ready_percent;
  int unsigned group_gaps;
  int unsigned row_cycles;
  bit entering_reads;
  bit hold_writes;
  int unsigned entering_checks;
  int unsigned row_start_cycle[MAX_LEVELS];
  int unsigned worst_row_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d of %0d tensors checked", checked, tensor_total);
      $finish;
    end
  end

  function automatic int unsigned round_up8(int unsigned value);
    return (value + 7) / 8 * 8;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Each frame of the case is preceded by the given number of dropped frames,
  // which start full height and take their own ring rows.
  function automatic logic [FRAME_CNT_W-1:0] frame_number(int unsigned frame);
    return FRAME_CNT_W'(frame * (dropped + 1));
  endfunction

  function automatic int unsigned dropped_base(int unsigned base, int unsigned level,
                                               int unsigned steps);
    for (int step = 0; step < steps; step++) base = round_up8(base + level_h[level]);
    return base;
  endfunction

  // I store of the pyramid, slots decoded back to frame and row
  function automatic logic [I_WORD_W-1:0] i_word(dof_word_req_t request);
    logic [I_WORD_W-1:0] word;
    int unsigned level;
    int unsigned depth;
    int found;
    level = request.level;
    depth = store_rows(STORE_I, level);
    found = 0;
    word  = 'x;
    for (int frame = 0; frame < frames; frame++) begin
      int unsigned row;
      row = (int'(request.slot) - int'(i_base[frame][level]) + depth) % depth;
      if (row < level_h[level]) begin
        for (int pixel = 0; pixel < WORD_PIX; pixel++) begin
          int unsigned column;
          column = request.word * WORD_PIX + pixel;
          word[pixel*PIX_W+:PIX_W] = (column < level_w[level]) ?
              pixels[image_base[frame][level] + row * level_w[level] + column] : PIX_W'($urandom);
        end
        found++;
      end
    end
    if (found != 1) begin
      $error("I read of level %0d slot %0d matches %0d rows", level, request.slot, found);
      errors++;
    end
    return word;
  endfunction

  // The pyramid queues accepted requests two deep and hands the head to its
  // store when the bank is free, here at random. The store answers
  // STORE_READ_LATENCY cycles later.
  localparam int unsigned I_QUEUE_DEPTH = 2;
  localparam int unsigned I_DELAY = STORE_READ_LATENCY - 1;

  logic [I_WORD_W-1:0] i_queue[$];
  logic [I_DELAY-1:0] i_pending;
  logic [I_WORD_W-1:0] i_data[I_DELAY];

  always @(posedge clk) begin
    if (!rst_n) begin
      i_queue.delete();
      i_pending <= '0;
      i_word_rsp_valid <= 1'b0;
      i_word_ready <= 1'b0;
    end else begin
      logic issue;
      issue = i_queue.size() != 0 && $urandom_range(99) < ready_percent;
      i_pending <= I_DELAY'({i_pending, issue});
      if (issue) i_data[0] <= i_queue.pop_front();
      for (int stage = 1; stage < I_DELAY; stage++) i_data[stage] <= i_data[stage-1];
      i_word_rsp_valid <= i_pending[I_DELAY-1];
      i_word_rdata <= i_data[I_DELAY-1];
      if (i_word_valid && i_word_ready) i_queue.push_back(i_word(i_word_req));
      i_word_ready <= i_queue.size() < I_QUEUE_DEPTH && $urandom_range(99) < ready_percent;
    end
  end

  // groups, as the scheduler hands them over
  int unsigned groups_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      groups_sent <= 0;
    end else if (abort || stopped) begin
      group_valid <= 1'b0;
    end else if (!group_valid || group_ready) begin
      group_valid <= 1'b0;
      if (groups_sent < group_total && groups[groups_sent][47:44] < taken &&
          (!group_gaps || $urandom_range(3) != 0)) begin
        logic [47:0] entry;
        int unsigned frame;
        int unsigned level;
        int unsigned row;
        entry = groups[groups_sent];
        frame = entry[47:44];
        level = entry[43:40];
        row   = entry[39:28];
        group_valid <= 1'b1;
        group.level <= LEVEL_W'(level);
        group.row <= Y_W'(row);
        group.x <= X_W'(entry[27:16]);
        group.count <= (GROUP_IDX_W + 1)'(entry[15:8]);
        group.row_first <= entry[4];
        group.row_last <= entry[0];
        group.level_last <= 1'b0;
        group.frame <= '{frame: frame_number(frame), buffer: frame[0], reference_ok: 1'b1};
        group.height <= HEIGHT_W'(level_h[level]);
        group.i_slot <= SLOT_W'((i_base[frame][level] + row) % store_rows(STORE_I, level));
        groups_sent <= groups_sent + 1;
      end
    end
  end

  // entering Ix/Iy rows to read back at their tensors
  typedef struct {
    int unsigned frame;
    int unsigned level;
    int unsigned row;
    int x;
  } entering_read_t;

  entering_read_t entering_queue[$];

  // tensors, checked in issue order
  int unsigned tensor_group;
  int unsigned tensor_in_group;
  int unsigned rows_done[MAX_FRAMES][MAX_LEVELS];
  logic took_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      tensor_ready <= 1'b0;
      took_last <= 1'b0;
    end else begin
      took_last <= tensor_valid && tensor_ready;
      tensor_ready <= !(tensor_valid && tensor_ready) && ($urandom_range(99) < ready_percent);
      if (tensor_valid && tensor_ready && !abort) begin
        logic [103:0] want;
        logic [47:0] entry;
        logic [CTX_W-1:0] want_ctx;
        int unsigned frame;
        int unsigned level;
        int unsigned row;
        int unsigned column;
        want = tensors[checked];
        entry = groups[tensor_group];
        frame = entry[47:44];
        level = entry[43:40];
        row = entry[39:28];
        column = entry[27:16] + tensor_in_group;
        want_ctx = {1'(tensor_group + parity_offset), GROUP_IDX_W'(tensor_in_group)};
        if (tensor_in_group == 0 && entry[4]) begin
          if (row != 0 && cycle - row_start_cycle[level] > worst_row_cycles) begin
            worst_row_cycles = cycle - row_start_cycle[level];
          end
          row_start_cycle[level] = cycle;
        end
        if (tensor.gxx != want[103:72] || tensor.gxy != want[71:40] ||
            tensor.gyy != want[39:8] || tensor.conf != want[7:0] || tensor.ctx != want_ctx) begin
          if (errors < 20) begin
            logic signed [31:0] want_xy;
            want_xy = want[71:40];
            $error(
                "frame %0d level %0d (%0d,%0d): G %0d %0d %0d conf %0d ctx %0d, expected G %0d %0d %0d conf %0d ctx %0d",
                frame, level, column, row, tensor.gxx, tensor.gxy, tensor.gyy, tensor.conf,
                tensor.ctx, want[103:72], want_xy, want[39:8], want[7:0], want_ctx);
          end
          errors++;
        end
        if (entering_reads) begin
          entering_queue.push_back('{
              frame: frame,
              level: level,
              row: row + half < level_h[level] ? row + half : level_h[level] - 1,
              x: int'(column) - int'(half)
          });
        end
        checked++;
        tensor_in_group++;
        if (tensor_in_group == entry[15:8]) begin
          tensor_in_group = 0;
          tensor_group++;
          if (entry[0]) begin
            rows_done[frame][level] = row + 1;
            if (row + 1 == level_h[level]) begin
              release_ptr[level] <= RING_W'(grad_base[frame][level] + level_h[level]);
            end else if (row >= half) begin
              release_ptr[level] <= RING_W'(grad_base[frame][level] + row - half);
            end
          end
        end
      end
    end
  end

  // Frame starts and back-end takes, as the pyramid and the scheduler make them.
  // The next frame and the dropped frames ahead of it start while a frame runs,
  // and a frame is taken once every tensor of the frame before it is out.
  logic start_frames;

  task automatic announce(logic [FRAME_CNT_W-1:0] number, int unsigned frame, int unsigned steps);
    @(negedge clk);
    frame_base_valid  = 1'b1;
    frame_base_number = number;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      frame_base[level] = RING_W'(level < levels ? dropped_base(grad_base[frame][level], level,
                                                                steps) : 0);
    end
    @(negedge clk);
    frame_base_valid = 1'b0;
    @(negedge clk);
  endtask

  initial begin
    int unsigned epoch;
    frame_base_valid = 1'b0;
    frame_base = '0;
    frame_base_number = '0;
    back_start = 1'b0;
    back_frame = '0;
    taken = 0;
    restarts = 0;
    start_frames = 1'b0;
    wait (start_frames);
    forever begin
      epoch = restarts;
      announce(frame_number(0), 0, 0);
      for (int frame = 0; frame < frames && restarts == epoch; frame++) begin
        wait (restarts != epoch || frame == 0 || tensor_group >= first_group[frame]);
        if (restarts == epoch) begin
          @(negedge clk);
          back_start = 1'b1;
          back_frame = frame_number(frame);
          for (int level = 0; level < levels; level++) begin
            release_ptr[level] = RING_W'(grad_base[frame][level]);
          end
          @(negedge clk);
          back_start = 1'b0;
          repeat (4) @(negedge clk);
          if (restarts == epoch) taken = frame + 1;
          if (frame + 1 < frames) begin
            for (int step = 1; step <= dropped; step++) begin
              announce(frame_number(frame) + FRAME_CNT_W'(step), frame, step);
            end
            announce(frame_number(frame + 1), frame + 1, 0);
          end
        end
      end
      wait (restarts != epoch);
    end
  end

  // window reads of finished Ix/Iy rows, taking bank cycles from the writes
  // requests are registered here, so the response comes one cycle after the
  // template read latency
  localparam int unsigned WINDOW_DELAY = TEMPLATE_READ_LATENCY + 1;
  localparam int unsigned WINDOW_LAST = WINDOW_DELAY - 1;

  // Holding writes reads the slot of the waiting Ix/Iy write, unchecked, for
  // up to HOLD_CYCLES cycles, as the warp does on the clamped last row of a
  // level between two maintenance cycles.
  localparam int unsigned HOLD_CYCLES = 40;

  int unsigned hold_count;
  logic [WINDOW_DELAY-1:0] window_pending;
  logic [WINDOW_DELAY-1:0] window_checked;
  int unsigned window_frame[WINDOW_DELAY];
  int unsigned window_level[WINDOW_DELAY];
  int unsigned window_row[WINDOW_DELAY];
  int window_x[WINDOW_DELAY];

  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid   <= 1'b0;
      window_pending <= '0;
      window_checked <= '0;
      hold_count     <= 0;
    end else begin
      window_valid   <= 1'b0;
      window_pending <= {window_pending[WINDOW_DELAY-2:0], 1'b0};
      window_checked <= {window_checked[WINDOW_DELAY-2:0], 1'b1};
      if (!dut.store_word_valid[1]) hold_count <= 0;
      for (int stage = 1; stage < WINDOW_DELAY; stage++) begin
        window_frame[stage] <= window_frame[stage-1];
        window_level[stage] <= window_level[stage-1];
        window_row[stage] <= window_row[stage-1];
        window_x[stage] <= window_x[stage-1];
      end
      if (entering_queue.size() != 0) begin
        entering_read_t entering;
        int unsigned counter;
        entering = entering_queue.pop_front();
        counter = grad_base[entering.frame][entering.level] + entering.row;
        window_valid <= 1'b1;
        window_req.level <= LEVEL_W'(entering.level);
        for (int row = 0; row < WIN_READ_ROWS; row++) begin
          window_req.slot[row] <= SLOT_W'(counter % GRAD_ROWS);
        end
        window_req.x <= SX_W'(entering.x);
        window_req.width <= WIDTH_W'(level_w[entering.level]);
        window_pending[0] <= 1'b1;
        window_frame[0] <= entering.frame;
        window_level[0] <= entering.level;
        window_row[0] <= entering.row;
        window_x[0] <= entering.x;
        entering_checks++;
      end else if (hold_writes && dut.store_word_valid[1] && hold_count < HOLD_CYCLES) begin
        window_valid <= 1'b1;
        window_req.level <= dut.store_word_req[1].level;
        for (int row = 0; row < WIN_READ_ROWS; row++) begin
          window_req.slot[row] <= dut.store_word_req[1].slot;
        end
        window_req.x <= SX_W'(int'(dut.store_word_req[1].word) * WORD_PIX);
        window_req.width <= WIDTH_W'(level_w[dut.store_word_req[1].level]);
        window_pending[0] <= 1'b1;
        window_checked[0] <= 1'b0;
        hold_count <= hold_count + 1;
      end else if ($urandom_range(1) == 0) begin
        int unsigned level;
        int unsigned low;
        int unsigned high;
        level = $urandom_range(levels - 1);
        high  = write_ptr[level];
        low   = release_ptr[level];
        if (high > low) begin
          int unsigned counter;
          int frame;
          counter = $urandom_range(high - 1, low);
          frame   = -1;
          for (int candidate = 0; candidate < frames; candidate++) begin
            if (counter >= grad_base[candidate][level] &&
                counter < grad_base[candidate][level] + level_h[level]) begin
              frame = candidate;
            end
          end
          if (frame >= 0) begin
            int x;
            x = $urandom_range(level_w[level] + 3) - 3;
            window_valid <= 1'b1;
            window_req.level <= LEVEL_W'(level);
            for (int row = 0; row < WIN_READ_ROWS; row++) begin
              window_req.slot[row] <= SLOT_W'(counter % GRAD_ROWS);
            end
            window_req.x <= SX_W'(x);
            window_req.width <= WIDTH_W'(level_w[level]);
            window_pending[0] <= 1'b1;
            window_frame[0] <= frame;
            window_level[0] <= level;
            window_row[0] <= counter - grad_base[frame][level];
            window_x[0] <= x;
          end
        end
      end
      if (window_rsp_valid != window_pending[WINDOW_LAST]) begin
        $error("window response off its latency");
        errors++;
      end
      if (window_pending[WINDOW_LAST] && window_checked[WINDOW_LAST]) begin
        for (int lane = 0; lane < READ_LANES; lane++) begin
          int column;
          logic [25:0] want;
          column = clamp(window_x[WINDOW_LAST] + lane, 0, level_w[window_level[WINDOW_LAST]] - 1);
          want = ixy[image_base[window_frame[WINDOW_LAST]][window_level[WINDOW_LAST]] +
                     window_row[WINDOW_LAST] * level_w[window_level[WINDOW_LAST]] + column];
          for (int row = 0; row < WIN_READ_ROWS; row++) begin
            if (window_rsp[row][lane] !== want) begin
              if (errors < 20) begin
                $error("Ix/Iy frame %0d level %0d (%0d,%0d): %07h, expected %07h",
                       window_frame[WINDOW_LAST], window_level[WINDOW_LAST], column,
                       window_row[WINDOW_LAST], window_rsp[row][lane], want);
              end
              errors++;
            end
          end
        end
        window_checks++;
      end
    end
  end

  initial begin
    string path;
    int unsigned offset;
    group = '0;
    errors = 0;
    checked = 0;
    cycle = 0;
    window_checks = 0;
    tensor_group = 0;
    tensor_in_group = 0;
    release_ptr = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("gaps=%d", group_gaps)) group_gaps = 1;
    if (!$value$plusargs("row_cycles=%d", row_cycles)) row_cycles = 0;
    entering_reads = $test$plusargs("entering_reads");
    hold_writes = $test$plusargs("hold_writes");
    entering_checks = 0;
    worst_row_cycles = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    header[0] = 'x;
    $readmemh({path, ".cfg.hex"}, header);
    if ($isunknown(header[0])) $fatal(1, "cannot read %s.cfg.hex", path);
    width = header[0];
    height = header[1];
    levels = header[2];
    window_sel = header[3];
    frames = header[4];
    group_total = header[5];
    tensor_total = header[6];
    half = 2 + window_sel;
    if (levels > MAX_LEVELS || frames > MAX_FRAMES) $fatal(1, "case beyond this build");
    $readmemh({path, ".img.hex"}, pixels, 0, header[7] - 1);
    $readmemh({path, ".ixy.hex"}, ixy, 0, header[7] - 1);
    $readmemh({path, ".groups.hex"}, groups, 0, group_total - 1);
    $readmemh({path, ".tensors.hex"}, tensors, 0, tensor_total - 1);
    if (!$value$plusargs("dropped=%d", dropped)) dropped = 0;
    for (int group_index = group_total - 1; group_index >= 0; group_index--) begin
      first_group[groups[group_index][47:44]] = group_index;
    end
    offset = 0;
    for (int level = 0; level < levels; level++) begin
      level_w[level] = level == 0 ? width : (level_w[level-1] + 1) / 2;
      level_h[level] = level == 0 ? height : (level_h[level-1] + 1) / 2;
    end
    for (int frame = 0; frame < frames; frame++) begin
      for (int level = 0; level < levels; level++) begin
        int unsigned depth;
        depth = store_rows(STORE_I, level);
        image_base[frame][level] = offset;
        offset += level_w[level] * level_h[level];
        i_base[frame][level] = frame == 0 ? $urandom_range(depth - 1) :
            round_up8(i_base[frame-1][level] + level_h[level]) % depth;
        grad_base[frame][level] = 0;
        if (frame > 0) grad_base[frame][level] = dropped_base(grad_base[frame-1][level], level,
                                                              dropped + 1);
      end
    end
    cfg = '0;
    cfg.width = WIDTH_W'(width);
    cfg.height = HEIGHT_W'(height);
    cfg.levels = LEVELS_W'(levels);
    cfg.window_sel = 2'(window_sel);
    abort = 1'b0;
    stopped = 1'b0;
    parity_offset = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start_frames = 1'b1;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (abort_at != 0) begin
      int unsigned accepted;
      wait (cycle == abort_at);
      @(negedge clk);
      abort   = 1'b1;
      stopped = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      if (tensor_valid) begin
        $error("tensor presented during the flush");
        errors++;
      end
      repeat (200) @(negedge clk);
      if (tensor_valid || !group_ready) begin
        $error("grad not empty and ready 200 cycles after the abort");
        errors++;
      end
      accepted = groups_accepted;
      entering_queue.delete();
      $display("abort at cycle %0d after %0d groups and %0d tensors, restart at cycle %0d",
               abort_at, accepted, checked, cycle);
      for (int level = 0; level < levels; level++) begin
        int unsigned shift;
        shift = round_up8(grad_base[frames-1][level] + level_h[level]);
        for (int frame = 0; frame < frames; frame++) grad_base[frame][level] += shift;
        release_ptr[level] = RING_W'(grad_base[0][level]);
      end
      taken = 0;
      parity_offset = accepted % 2;
      checked = 0;
      tensor_group = 0;
      tensor_in_group = 0;
      groups_sent = 0;
      stopped = 1'b0;
      restarts++;
    end
    wait (checked == tensor_total);
    repeat (40) @(posedge clk);
    if (row_cycles != 0 && worst_row_cycles > row_cycles) begin
      $error("a row took %0d cycles between first tensors, limit %0d", worst_row_cycles,
             row_cycles);
      errors++;
    end
    if (entering_reads && entering_checks == 0) begin
      $error("no entering Ix/Iy row was read back");
      errors++;
    end
    if (errors == 0 && window_checks > 0) begin
      $display(
          "PASS: %0d tensors of %0d groups, %0d window reads (%0d of entering rows), %0d cycles, worst row %0d cycles",
          checked, group_total, window_checks, entering_checks, cycle, worst_row_cycles);
    end else begin
      $error("FAIL: %0d errors, %0d tensors, %0d window reads", errors, checked, window_checks);
    end
    $finish;
  end

endmodule
