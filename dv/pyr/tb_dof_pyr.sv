module tb;
  import dof_pkg::*;

  localparam int unsigned FRAMES = 3;
  localparam int unsigned FRAME_PIXELS = 65536;
  localparam int unsigned PYRAMID_PIXELS = 131072;
  localparam int unsigned WATCHDOG = 3000000;
  localparam int unsigned FIRST_FRAME = 5;
  localparam int unsigned WORD_W = WORD_PIX * PIX_W;
  localparam logic [AXI_ADDR_W-1:0] BUFFER_BASE0 = 40'h01_2000_0000;
  localparam logic [AXI_ADDR_W-1:0] BUFFER_BASE1 = 40'h02_4000_0000;

  logic clk;
  logic rst_n = 1'b1;

  // case data
  string case_dir;
  int unsigned seed;
  int unsigned width;
  int unsigned height;
  int unsigned levels;
  int unsigned frame_levels[FRAMES];
  int unsigned stream_levels;
  int unsigned frames;
  int unsigned rows[FRAMES];
  logic [15:0] cfg_mem[16];
  logic [15:0] frame_mem[FRAMES*FRAME_PIXELS];
  logic [11:0] pyramid_mem[FRAMES*PYRAMID_PIXELS];
  int unsigned level_w[MAX_LEVELS];
  int unsigned level_h[FRAMES][MAX_LEVELS];
  int unsigned expect_frame[MAX_LEVELS];
  int unsigned expect_y[MAX_LEVELS];

  // first frame from this one on with rows at the level
  function automatic int unsigned next_used(int unsigned frame, int unsigned level);
    while (frame < FRAMES && level_h[frame][level] == 0) frame++;
    return frame;
  endfunction

  int unsigned level_offset[FRAMES][MAX_LEVELS];

  // dut ports
  dof_cfg_t cfg;
  dof_frame_t frame_info;
  logic pixel_valid;
  logic pixel_ready;
  dof_pixel_t pixel;
  dof_ring_ptr_t release_ptr;
  dof_ring_ptr_t write_ptr;
  dof_ring_ptr_t done_ptr;
  dof_ring_ptr_t written_ptr;
  logic front_valid;
  dof_front_t front;
  logic [FRAME_CNT_W-1:0] interlock_frame;
  logic [MAX_LEVELS-1:0][Y_W:0] interlock_rows;

  // the band names the pyramid it reads, two frames before the writer
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] band_frame;
  dof_ring_ptr_t band_rows;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      band_frame[level] = interlock_frame - FRAME_CNT_W'(2);
      band_rows[level]  = RING_W'(interlock_rows[level]);
    end
  end
  logic row_write_valid;
  logic row_write_ready;
  dof_row_write_t row_write;
  logic beat_valid;
  logic beat_ready;
  dof_beat_t beat;
  logic row_done_valid;
  dof_row_done_t row_done;
  logic [FRAME_CNT_W-1:0] row_done_frame;
  int unsigned done_frame_want;
  logic window_valid;
  dof_window_req_t window_req;
  logic window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] window_rsp;
  logic grad_word_valid;
  logic grad_word_ready;
  dof_word_req_t grad_word_req;
  logic grad_word_rsp_valid;
  logic [WORD_W-1:0] grad_word_rdata;

  logic abort;

  dof_pyr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .cfg                (cfg),
      .frame_info         (frame_info),
      .pixel_valid        (pixel_valid),
      .pixel_ready        (pixel_ready),
      .pixel              (pixel),
      .release_ptr        (release_ptr),
      .write_ptr          (write_ptr),
      .done_ptr           (done_ptr),
      .written_ptr        (written_ptr),
      .front_valid        (front_valid),
      .front              (front),
      .interlock_frame    (band_frame),
      .interlock_rows     (band_rows),
      .row_write_valid    (row_write_valid),
      .row_write_ready    (row_write_ready),
      .row_write          (row_write),
      .beat_valid         (beat_valid),
      .beat_ready         (beat_ready),
      .beat               (beat),
      .row_done_valid     (row_done_valid),
      .row_done           (row_done),
      .row_done_frame     (row_done_frame),
      .window_valid       (window_valid),
      .window_req         (window_req),
      .window_rsp_valid   (window_rsp_valid),
      .window_rsp         (window_rsp),
      .grad_word_valid    (grad_word_valid),
      .grad_word_ready    (grad_word_ready),
      .grad_word_req      (grad_word_req),
      .grad_word_rsp_valid(grad_word_rsp_valid),
      .grad_word_rdata    (grad_word_rdata)
  );

  int unsigned errors;
  int unsigned cycle;
  int unsigned rows_checked;
  int unsigned rows_expected;
  int unsigned rows_written;
  int unsigned rows_completed;
  int unsigned beats_checked;
  int unsigned stall_pixels;
  bit stray_markers;
  bit no_blanking;
  int unsigned pause_percent;

  // An abort from the master holds for abort_length cycles from abort_cycle.
  // Every frame started by then writes no more rows, and the master takes
  // and drops whatever is offered while it lasts.
  int unsigned abort_cycle;
  int unsigned abort_length;
  int unsigned abort_age;
  int unsigned started_frames;
  int unsigned rows_dropped;
  bit aborted[FRAMES];

  // With +abort_frame=F the abort starts abort_delay (at least 1) cycles after
  // the first pixel of frame F is first offered, so that it meets that pixel
  // on the port, in the skid buffer or as it is taken.
  int abort_frame;
  int unsigned abort_delay;
  longint unsigned first_offered[FRAMES];

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned expected(int unsigned frame, int unsigned level, int unsigned y,
                                           int unsigned x);
    return pyramid_mem[frame*PYRAMID_PIXELS+level_offset[frame][level]+y*level_w[level]+x];
  endfunction

  function automatic int unsigned pitch_of(int unsigned level);
    return ((2 * level_w[level] + 63) / 64) * 64 + 64 * level;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] row_address(int unsigned frame, int unsigned level,
                                                        int unsigned y);
    logic [AXI_ADDR_W-1:0] base;
    base = (frame % 2) ? BUFFER_BASE1 : BUFFER_BASE0;
    return base + AXI_ADDR_W'(level) * AXI_ADDR_W'(32'h0010_0000) + AXI_ADDR_W'(y * pitch_of(
        level
    ));
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endtask

  // clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d rows checked of %0d, %0d written, %0d completed", rows_checked,
             rows_expected, rows_written, rows_completed);
      $fatal(1, "pyramid test failed: watchdog");
    end
  end

  // case load
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("release_pause=%d", pause_percent)) pause_percent = 2;
    if (!$value$plusargs("abort_cycle=%d", abort_cycle)) abort_cycle = 0;
    if (!$value$plusargs("abort_length=%d", abort_length)) abort_length = 30;
    if (!$value$plusargs("abort_frame=%d", abort_frame)) abort_frame = -1;
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 1;
    if (abort_frame >= int'(FRAMES) || abort_delay == 0)
      $fatal(1, "bad +abort_frame or +abort_delay");
    stray_markers = $test$plusargs("stray_markers");
    no_blanking   = $test$plusargs("no_blanking");
    if (!$value$plusargs("abort_meets=%s", abort_meets)) abort_meets = "";
    for (int frame = 0; frame < FRAMES; frame++) aborted[frame] = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case given");
    $readmemh({case_dir, "/cfg.hex"}, cfg_mem);
    width  = cfg_mem[0];
    height = cfg_mem[1];
    levels = cfg_mem[2];
    frames = cfg_mem[3];
    if (width == 0 || width > MAX_WIDTH || levels == 0 || levels > MAX_LEVELS
        || frames != FRAMES) begin
      $fatal(1, "case %s does not fit this build", case_dir);
    end
    // the first frame can use fewer levels, so a level starts in mid-stream
    for (int frame = 0; frame < FRAMES; frame++) frame_levels[frame] = levels;
    if ($value$plusargs("first_levels=%d", frame_levels[0])) begin
      if (frame_levels[0] == 0 || frame_levels[0] > levels) $fatal(1, "bad +first_levels");
    end
    stream_levels = frame_levels[0];
    for (int frame = 0; frame < FRAMES; frame++) begin
      rows[frame] = cfg_mem[4+frame];
      $readmemh({case_dir, $sformatf("/frame%0d.hex", frame)}, frame_mem, frame * FRAME_PIXELS);
      $readmemh({case_dir, $sformatf("/pyramid%0d.hex", frame)}, pyramid_mem,
                  frame * PYRAMID_PIXELS);
    end
    rows_expected = 0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      level_w[level] = (width + (1 << level) - 1) >> level;
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      int unsigned offset;
      offset = 0;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        level_h[frame][level] = (rows[frame] + (1 << level) - 1) >> level;
        level_offset[frame][level] = offset;
        if (level < levels) begin
          offset += level_w[level] * level_h[frame][level];
        end
        if (level >= frame_levels[frame]) begin
          level_h[frame][level] = 0;
        end
        rows_expected += level_h[frame][level];
      end
    end
    for (int level = 0; level < MAX_LEVELS; level++) begin
      expect_frame[level] = next_used(0, level);
      expect_y[level] = 0;
    end
    $display("case %s: %0dx%0d, %0d levels, rows %0d %0d %0d, seed %0d", case_dir, width, height,
             levels, rows[0], rows[1], rows[2], seed);
  end

  initial begin
    // a falling edge at the start resets every flop whatever its initial value
    #1 rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  // configuration
  always_comb begin
    cfg = '0;
    cfg.width = WIDTH_W'(width);
    cfg.height = HEIGHT_W'(height);
    cfg.levels = LEVELS_W'(stream_levels);
    cfg.input_12bit = 1'b1;
    cfg.pyr_base[0] = BUFFER_BASE0;
    cfg.pyr_base[1] = BUFFER_BASE1;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      cfg.pyr_level_offset[level] = OFFSET_W'(level * 32'h0010_0000);
      cfg.pyr_pitch[level] = PITCH_W'(pitch_of(level));
    end
  end

  // pixel stream with gaps and blanking
  // Handshakes are sampled at the falling edge, clear of the rising-edge updates.
  task automatic wait_pixel();
    bit accepted;
    do begin
      @(negedge clk);
      accepted = pixel_ready;
      if (!accepted) stall_pixels++;
      @(posedge clk);
    end while (!accepted);
  endtask

  initial begin
    pixel_valid = 1'b0;
    pixel = '0;
    frame_info = '0;
    @(posedge rst_n);
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    for (int frame = 0; frame < FRAMES; frame++) begin
      stream_levels = frame_levels[frame];
      frame_info.frame  <= FRAME_CNT_W'(FIRST_FRAME + frame);
      frame_info.buffer <= 1'(frame % 2);
      for (int y = 0; y < rows[frame]; y++) begin
        for (int x = 0; x < width; x++) begin
          dof_pixel_t next;
          if (chance(15)) begin
            pixel_valid <= 1'b0;
            do @(posedge clk); while (chance(15));
          end
          next = '0;
          next.pixel = frame_mem[frame*FRAME_PIXELS+y*width+x][PIX_W-1:0];
          next.first = x == 0 && y == 0;
          next.line_end = x == width - 1;
          next.frame_end = x == width - 1 && y == height - 1;
          pixel_valid <= 1'b1;
          pixel <= next;
          wait_pixel();
        end
        if (chance(30)) begin
          pixel_valid <= 1'b0;
          repeat (1 + $urandom_range(40)) @(posedge clk);
        end
      end
      if (rows[frame] < height) begin
        dof_pixel_t next;
        next = '0;
        next.frame_end = 1'b1;
        next.truncated = 1'b1;
        pixel_valid <= 1'b1;
        pixel <= next;
        wait_pixel();
      end
      // Without blanking the next first pixel follows at once. pixel_valid is
      // then not cleared in the same time step, which Verilator may order
      // after the next frame sets it.
      if (!no_blanking || frame == FRAMES - 1) pixel_valid <= 1'b0;
      if (!no_blanking) repeat (1 + $urandom_range(200)) @(posedge clk);

      // with +stray_markers the end markers of a frame aborted before its
      // first pixel, one with the first flag and one without, are sent between
      // frames and must be taken without starting a frame
      if (stray_markers) begin
        dof_pixel_t next;
        next = '0;
        next.first = 1'b1;
        next.frame_end = 1'b1;
        next.truncated = 1'b1;
        pixel_valid <= 1'b1;
        pixel <= next;
        wait_pixel();
        next.first = 1'b0;
        pixel <= next;
        wait_pixel();
        pixel_valid <= 1'b0;
        repeat (1 + $urandom_range(20)) @(posedge clk);
      end
    end
  end

  // frame bases: each frame starts every level on the multiple of eight after the last
  // An aborted frame can send no descriptor: one whose first pixel met the
  // abort before it was taken stores no rows, and one taken in an abort cycle
  // stores its rows but is not announced. The next base follows either.
  int unsigned base_seen;
  int unsigned frame_base_of[FRAMES][MAX_LEVELS];
  bit base_known[FRAMES];
  bit skipped[FRAMES];
  int unsigned abort_gone;

  function automatic int unsigned base_after(int unsigned base, int unsigned frame,
                                             int unsigned level);
    int unsigned next;
    next = base + ((level < levels) ? level_h[frame][level] : 0);
    return ((next + 7) / 8 * 8) % (1 << RING_W);
  endfunction

  initial begin
    base_seen  = 0;
    abort_gone = 3;
    for (int frame = 0; frame < FRAMES; frame++) begin
      base_known[frame] = 1'b0;
      skipped[frame] = 1'b0;
    end
    forever begin
      @(posedge clk);
      // two cycles after an abort every frame it ended has sent its descriptor or never will
      abort_gone = abort ? 0 : abort_gone + 1;
      if (abort_gone == 2) begin
        for (int frame = base_seen; frame < FRAMES; frame++) begin
          if (aborted[frame] && !skipped[frame]) begin
            skipped[frame] = 1'b1;
            $display("frame %0d aborted without a descriptor", frame);
          end
        end
      end
      if (rst_n && front_valid) begin
        int unsigned frame;
        frame = int'(FRAME_CNT_W'(front.frame.frame - FRAME_CNT_W'(FIRST_FRAME)));
        if (frame >= FRAMES || frame < base_seen) begin
          fail($sformatf("frame base tag %0d", front.frame.frame));
        end else begin
          if (front.rows != cfg.height) fail("frame descriptor rows");
          for (int gap = base_seen; gap < frame; gap++) begin
            if (!skipped[gap]) fail($sformatf("frame %0d sent no descriptor", gap));
          end
          if (skipped[frame]) fail($sformatf("descriptor of frame %0d after its abort", frame));
          for (int level = 0; level < MAX_LEVELS; level++) begin
            int unsigned want;
            int unsigned other;
            want  = 0;
            other = 0;
            if (base_seen > 0) begin
              want  = base_after(frame_base_of[base_seen-1][level], base_seen - 1, level);
              other = want;
            end
            for (int gap = base_seen; gap < frame; gap++) begin
              other = base_after(other, gap, level);
            end
            frame_base_of[frame][level] = front.base[level];
            if (front.base[level] != RING_W'(want) && front.base[level] != RING_W'(other)) begin
              fail($sformatf(
                   "frame %0d level %0d base %0d, expected %0d or %0d",
                   frame,
                   level,
                   front.base[level],
                   want,
                   other
                   ));
            end
          end
          base_known[frame] = 1'b1;
          base_seen = frame + 1;
        end
      end
    end
  end

  // store contents, read back through the grad port before each row is released
  typedef struct {
    int unsigned frame;
    int unsigned level;
    int unsigned y;
    int unsigned word;
  } word_tag_t;

  word_tag_t read_queue[$];

  function automatic bit ring_below(int unsigned count, int unsigned pointer);
    logic [RING_W-1:0] distance;
    distance = RING_W'(pointer - count);
    return distance != '0 && !distance[RING_W-1];
  endfunction

  initial begin
    int unsigned next[MAX_LEVELS];
    int unsigned frame_of[MAX_LEVELS];
    grad_word_valid = 1'b0;
    grad_word_req = '0;
    release_ptr = '0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      next[level] = 0;
      frame_of[level] = 0;
    end
    @(posedge rst_n);
    void'($urandom(seed + 100));
    forever begin
      int unsigned level;
      @(posedge clk);
      if (chance(pause_percent)) repeat ($urandom_range(400)) @(posedge clk);
      @(negedge clk);
      @(negedge clk);
      level = $urandom_range(levels - 1);
      frame_of[level] = next_used(frame_of[level], level);
      // rows of a frame without a descriptor are released unread
      while (frame_of[level] < FRAMES && skipped[frame_of[level]]) begin
        rows_checked += level_h[frame_of[level]][level];
        frame_of[level] = next_used(frame_of[level] + 1, level);
      end
      if (frame_of[level] < FRAMES && !base_known[frame_of[level]]) begin
        // no row of an announced frame lies below done_ptr before its descriptor
        if (ring_below(next[level], done_ptr[level])) begin
          next[level] = RING_W'(next[level] + 1);
          release_ptr[level] <= RING_W'(next[level]);
        end
      end
      if (frame_of[level] < FRAMES && base_known[frame_of[level]]) begin
        int unsigned frame;
        int unsigned base;
        int unsigned count;
        logic [RING_W-1:0] offset;
        frame  = frame_of[level];
        base   = frame_base_of[frame][level];
        count  = next[level];
        offset = RING_W'(count - base);
        if (!offset[RING_W-1] && offset < level_h[frame][level]) begin
          int unsigned y;
          y = offset;
          if (ring_below(count, write_ptr[level]) && ring_below(count, done_ptr[level])) begin
            int unsigned words;
            words = (level_w[level] + WORD_PIX - 1) / WORD_PIX;
            @(posedge clk);
            @(posedge clk);
            for (int word = 0; word < words; word++) begin
              word_tag_t tag;
              grad_word_valid <= 1'b1;
              grad_word_req.write <= 1'b0;
              grad_word_req.level <= LEVEL_W'(level);
              grad_word_req.slot <= SLOT_W'(count % store_rows(STORE_I, level));
              grad_word_req.word <= WORD_IDX_W'(word);
              begin
                bit accepted;
                do begin
                  @(negedge clk);
                  accepted = grad_word_ready;
                  @(posedge clk);
                end while (!accepted);
              end
              tag.frame = frame;
              tag.level = level;
              tag.y = y;
              tag.word = word;
              read_queue.push_back(tag);
              if (chance(20)) begin
                grad_word_valid <= 1'b0;
                @(posedge clk);
              end
            end
            grad_word_valid <= 1'b0;
            // a read waits in the pyramid's queue, so the row is released once it is answered
            @(posedge clk);
            wait (read_queue.size() == 0);
            @(posedge clk);
            rows_checked++;
            next[level] = RING_W'(count + 1);
            release_ptr[level] <= RING_W'(count + 1);
            if (y + 1 == level_h[frame][level]) frame_of[level]++;
          end
        end else if (ring_below(count, done_ptr[level])) begin
          // counters between two frames hold no row
          next[level] = RING_W'(count + 1);
          release_ptr[level] <= RING_W'(count + 1);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && grad_word_rsp_valid) begin
      if (read_queue.size() == 0) begin
        fail("unexpected grad response");
      end else begin
        word_tag_t tag;
        tag = read_queue.pop_front();
        for (int lane = 0; lane < WORD_PIX; lane++) begin
          int unsigned x;
          x = tag.word * WORD_PIX + lane;
          if (x < level_w[tag.level]) begin
            int unsigned want;
            want = expected(tag.frame, tag.level, tag.y, x);
            if (grad_word_rdata[lane*PIX_W+:PIX_W] != PIX_W'(want)) begin
              fail($sformatf(
                   "store frame %0d level %0d (%0d,%0d): %03x, expected %03x",
                   tag.frame,
                   tag.level,
                   x,
                   tag.y,
                   grad_word_rdata[lane*PIX_W+:PIX_W],
                   want
                   ));
            end
          end
        end
      end
    end
  end

  // warp reads take banks at random
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      window_req   <= '0;
    end else begin
      int unsigned level;
      int unsigned first;
      level = $urandom_range(levels - 1);
      first = $urandom_range(store_rows(STORE_I, level) - 1);
      window_valid <= chance(60);
      window_req.level <= LEVEL_W'(level);
      for (int row = 0; row < WIN_READ_ROWS; row++) begin
        window_req.slot[row] <= SLOT_W'((first + row) % store_rows(STORE_I, level));
      end
      window_req.x <= SX_W'($urandom_range(level_w[level] + 10) - 5);
      window_req.width <= WIDTH_W'(level_w[level]);
    end
  end

  // band: rows of frame f may be overwritten once frame f-1 has received them
  int unsigned oldest;

  always_comb begin
    oldest = FRAMES;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (level < levels && expect_frame[level] < oldest) oldest = expect_frame[level];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interlock_frame <= FRAME_CNT_W'(FIRST_FRAME);
      interlock_rows  <= '1;
    end else begin
      if (FRAME_CNT_W'(FIRST_FRAME + oldest) != interlock_frame) begin
        interlock_frame <= FRAME_CNT_W'(FIRST_FRAME + oldest);
        interlock_rows  <= '0;
      end else begin
        for (int level = 0; level < MAX_LEVELS; level++) begin
          if (interlock_rows[level] != '1 && chance(10)) begin
            interlock_rows[level] <= chance(3) ? '1 : interlock_rows[level] + 1'b1;
          end
        end
      end
    end
  end

  // abort and the frames it ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort <= 1'b0;
      abort_age <= 0;
    end else begin
      if (abort_frame >= 0 && abort_cycle == 0 && int'(started_frames) > abort_frame) begin
        abort_cycle = first_offered[abort_frame] + abort_delay;
        $display("abort placed at cycle %0d, frame %0d offered its first pixel at cycle %0d",
                 abort_cycle, abort_frame, first_offered[abort_frame]);
      end
      abort <= abort_cycle != 0 && cycle + 1 >= abort_cycle && cycle + 1 < abort_cycle + abort_length;
      abort_age <= abort ? abort_age + 1 : 0;
    end
  end

  bit first_seen;

  // Where the abort met a first pixel is read from the design, only to check
  // that a test reaches the case it names with +abort_meets.
  string abort_meets;
  bit met_dropped;
  bit met_opened;

  always @(posedge clk) begin
    if (rst_n && dut.drop && dut.stream.first) begin
      $display("cycle %0d: first pixel dropped after an abort", cycle);
      met_dropped = 1'b1;
    end
    if (rst_n && abort && dut.pixel_fire && dut.stream.first) begin
      $display("cycle %0d: frame opened in an abort cycle", cycle);
      met_opened = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      started_frames = 0;
      first_seen = 1'b0;
    end else begin
      // a frame is in flight from the cycle its first pixel is offered
      if (pixel_valid && pixel.first && !pixel.frame_end && !first_seen) begin
        if (started_frames < FRAMES) first_offered[started_frames] = cycle;
        started_frames++;
      end
      first_seen = pixel_valid && pixel.first && !pixel_ready;
      if (abort) begin
        for (int frame = 0; frame < FRAMES; frame++) begin
          if (frame < started_frames) aborted[frame] = 1'b1;
        end
      end
      for (int level = 0; level < MAX_LEVELS; level++) begin
        while (expect_frame[level] < FRAMES && aborted[expect_frame[level]]) begin
          expect_frame[level] = next_used(expect_frame[level] + 1, level);
          expect_y[level] = 0;
        end
      end
    end
  end

  // pyramid writes
  typedef struct {
    int unsigned frame;
    int unsigned level;
    int unsigned y;
    int unsigned beat;
    int unsigned due;
  } row_tag_t;

  row_tag_t beat_queue[$];
  row_tag_t done_queue[$];

  logic row_write_open;
  logic beat_open;

  assign row_write_ready = row_write_open || abort;
  assign beat_ready = beat_open || abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_open <= 1'b0;
      beat_open <= 1'b0;
      row_done_valid <= 1'b0;
      row_done <= '0;
    end else begin
      row_write_open <= chance(60);
      beat_open <= chance(70);

      // responses already due still return in the first cycles of an abort
      if (abort) begin
        beat_queue.delete();
        if (abort_age >= 2) done_queue.delete();
      end

      if (abort && row_write_valid) begin
        rows_dropped++;
      end else if (row_write_valid && row_write_ready) begin
        int unsigned level;
        row_tag_t tag;
        level = row_write.level;
        if (level >= levels || expect_frame[level] >= FRAMES) begin
          fail($sformatf("unexpected row write of level %0d", level));
        end else begin
          tag.frame = expect_frame[level];
          tag.level = level;
          tag.y = expect_y[level];
          tag.beat = 0;
          tag.due = 0;
          if (row_write.row != Y_W'(tag.y)) begin
            fail($sformatf("level %0d row %0d written, expected %0d", level, row_write.row, tag.y));
          end
          if (row_write.addr != row_address(tag.frame, level, tag.y)) begin
            fail($sformatf(
                 "level %0d row %0d address %h, expected %h",
                 level,
                 tag.y,
                 row_write.addr,
                 row_address(
                     tag.frame, level, tag.y
                 )
                 ));
          end
          if (row_write.bytes != ROW_BYTES_W'(2 * level_w[level])) begin
            fail($sformatf("level %0d row bytes %0d", level, row_write.bytes));
          end
          if (interlock_frame != FRAME_CNT_W'(FIRST_FRAME + tag.frame)
              || {1'b0, row_write.row} >= interlock_rows[level]) begin
            fail($sformatf(
                 "level %0d row %0d of frame %0d written ahead of the band", level, tag.y, tag.frame
                 ));
          end
          beat_queue.push_back(tag);
          rows_written++;
          expect_y[level]++;
          if (expect_y[level] == level_h[tag.frame][level]) begin
            expect_y[level] = 0;
            expect_frame[level] = next_used(expect_frame[level] + 1, level);
          end
        end
      end

      if (beat_valid && beat_ready && !abort) begin
        if (beat_queue.size() == 0) begin
          fail("beat without a row request");
        end else begin
          int unsigned beats;
          beats = (level_w[beat_queue[0].level] + 7) / 8;
          for (int index = 0; index < 8; index++) begin
            int unsigned x;
            x = beat_queue[0].beat * 8 + index;
            if (x < level_w[beat_queue[0].level]) begin
              int unsigned want;
              want = expected(beat_queue[0].frame, beat_queue[0].level, beat_queue[0].y, x);
              if (beat.data[16*index+:16] != 16'(want)) begin
                fail($sformatf(
                     "dram frame %0d level %0d (%0d,%0d): %04x, expected %04x",
                     beat_queue[0].frame,
                     beat_queue[0].level,
                     x,
                     beat_queue[0].y,
                     beat.data[16*index+:16],
                     want
                     ));
              end
            end
          end
          beats_checked++;
          if (beat.last != (beat_queue[0].beat + 1 == beats)) fail("beat last flag");
          if (beat_queue[0].beat + 1 == beats) begin
            row_tag_t tag;
            tag = beat_queue.pop_front();
            tag.due = cycle + $urandom_range(300);
            done_queue.push_back(tag);
          end else begin
            beat_queue[0].beat++;
          end
        end
      end

      row_done_valid <= 1'b0;
      if (done_queue.size() != 0 && done_queue[0].due <= cycle) begin
        row_tag_t tag;
        tag = done_queue.pop_front();
        row_done_valid <= 1'b1;
        row_done.level <= LEVEL_W'(tag.level);
        row_done.row <= Y_W'(tag.y);
        done_frame_want <= tag.frame;
        rows_completed++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && row_done_valid && row_done_frame != FRAME_CNT_W'(FIRST_FRAME + done_frame_want)) begin
      fail($sformatf(
           "row done of frame %0d tagged %0d", FIRST_FRAME + done_frame_want, row_done_frame));
    end
  end

  function automatic bit writes_finished();
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (level < levels && expect_frame[level] < FRAMES) return 1'b0;
    end
    return done_queue.size() == 0;
  endfunction

  // end of test
  initial begin
    @(posedge rst_n);
    if (abort_cycle != 0 || abort_frame >= 0) begin
      while (!(rows_expected != 0 && rows_checked == rows_expected && writes_finished())) begin
        @(posedge clk);
      end
      repeat (500) @(posedge clk);
      if (aborted[FRAMES-1] || !aborted[0] || rows_written + rows_dropped == rows_expected) begin
        fail("the abort did not fall inside the frames");
      end
      if (abort_meets == "dropped" && !met_dropped || abort_meets == "opened" && !met_opened) begin
        fail($sformatf("the abort did not meet a first pixel as +abort_meets=%s names", abort_meets
             ));
      end
      $display(
          "abort from cycle %0d for %0d cycles, %0d rows dropped, %0d never written, frames aborted %p",
          abort_cycle, abort_length, rows_dropped, rows_expected - rows_written - rows_dropped,
          aborted);
    end else begin
      wait (rows_expected != 0 && rows_checked == rows_expected && rows_completed == rows_expected);
    end
    repeat (50) @(posedge clk);
    if (read_queue.size() != 0 || beat_queue.size() != 0) fail("transfers left over");
    $display("rows checked %0d, rows written %0d, beats %0d, stalled pixels %0d", rows_checked,
             rows_written, beats_checked, stall_pixels);
    if (errors != 0) begin
      $fatal(1, "pyramid test failed: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
