module dof_pyr
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // only the geometry and the pyramid layout are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t   cfg,
    input dof_frame_t frame_info,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       pixel_valid,
    output logic       pixel_ready,
    input  dof_pixel_t pixel,

    input  dof_ring_ptr_t release_ptr,
    output dof_ring_ptr_t write_ptr,
    output dof_ring_ptr_t done_ptr,
    output dof_ring_ptr_t written_ptr,

    output logic       front_valid,
    output dof_front_t front,

    input logic          [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] interlock_frame,
    input dof_ring_ptr_t                                   interlock_rows,

    output logic                             row_write_valid,
    input  logic                             row_write_ready,
    output dof_row_write_t                   row_write,
    output logic                             beat_valid,
    input  logic                             beat_ready,
    output dof_beat_t                        beat,
    input  logic                             row_done_valid,
    input  dof_row_done_t                    row_done,
    output logic           [FRAME_CNT_W-1:0] row_done_frame,

    input  logic                                                           window_valid,
    input  dof_window_req_t                                                window_req,
    output logic                                                           window_rsp_valid,
    output logic            [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] window_rsp,

    input  logic                               grad_word_valid,
    output logic                               grad_word_ready,
    input  dof_word_req_t                      grad_word_req,
    output logic                               grad_word_rsp_valid,
    output logic          [WORD_PIX*PIX_W-1:0] grad_word_rdata
);

  localparam int unsigned FRAMES = 2;
  localparam int unsigned SEQ_W = 2;
  localparam int unsigned ENTRY_W = 1;
  localparam int unsigned PORTS = 4;
  localparam int unsigned PORT_WRITE = 0;
  localparam int unsigned PORT_FILTER = 1;
  localparam int unsigned PORT_GRAD = 2;
  localparam int unsigned GRAD_QUEUE_DEPTH = 2;
  localparam int unsigned PORT_PYRAMID = 3;
  localparam int unsigned WORD_W = WORD_PIX * PIX_W;
  localparam int unsigned LANE_W = $clog2(WORD_PIX);
  localparam int unsigned TAPS = 5;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RING_W-1:0] count_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [RING_W-1:0]     count;
    logic [WORD_IDX_W-1:0] word;
    logic                  last;
    logic [WORD_W-1:0]     data;
  } store_word_t;

  function automatic slot_t depth_of(int unsigned level);
    return slot_t'(store_rows(STORE_I, level) - 1);
  endfunction

  function automatic slot_t next_slot(slot_t slot, int unsigned level);
    return (slot == depth_of(level)) ? '0 : slot + slot_t'(1);
  endfunction

  // frames start on a multiple of eight, which every ring depth is
  function automatic slot_t round_slot(slot_t slot, int unsigned level);
    logic [SLOT_W:0] rounded;
    rounded = ({1'b0, slot} + (SLOT_W + 1)'(7)) & ~(SLOT_W + 1)'(7);
    return (rounded == (SLOT_W + 1)'(store_rows(STORE_I, level))) ? '0 : slot_t'(rounded);
  endfunction

  function automatic count_t round_count(count_t count);
    return (count + count_t'(7)) & ~count_t'(7);
  endfunction

  function automatic logic ahead(logic [SEQ_W-1:0] later, logic [SEQ_W-1:0] earlier);
    logic [SEQ_W-1:0] distance;
    distance = later - earlier;
    return distance == SEQ_W'(1) || distance == SEQ_W'(2);
  endfunction

  function automatic logic ring_free(count_t count, count_t released, int unsigned level);
    count_t distance;
    distance = count - released;
    return {1'b0, distance} < (RING_W + 1)'(store_rows(STORE_I, level));
  endfunction

  function automatic count_t ring_min(count_t first, count_t second);
    count_t distance;
    distance = first - second;
    return distance[RING_W-1] ? first : second;
  endfunction

  // Two frames can be in flight with every level running on its own. Each level
  // producer and pyramid writer follows the frames by a two-bit sequence
  // number, and an entry is freed once all of them have moved past it.
  logic          [    FRAMES-1:0]                                entry_valid;
  logic          [    FRAMES-1:0][      SEQ_W-1:0]               entry_seq;
  dof_ring_ptr_t [    FRAMES-1:0]                                entry_base;
  logic          [    FRAMES-1:0][ MAX_LEVELS-1:0][  SLOT_W-1:0] entry_slot;
  logic          [    FRAMES-1:0][   HEIGHT_W-1:0]               entry_height;
  logic          [    FRAMES-1:0]                                entry_height_known;
  logic          [    FRAMES-1:0][   LEVELS_W-1:0]               entry_levels;
  logic          [    FRAMES-1:0][    WIDTH_W-1:0]               entry_width;
  logic          [    FRAMES-1:0][FRAME_CNT_W-1:0]               entry_frame;
  logic          [    FRAMES-1:0][ AXI_ADDR_W-1:0]               entry_buffer_base;
  logic          [    FRAMES-1:0][ MAX_LEVELS-1:0][OFFSET_W-1:0] entry_offset;
  logic          [    FRAMES-1:0][ MAX_LEVELS-1:0][ PITCH_W-1:0] entry_pitch;
  logic          [    FRAMES-1:0]                                entry_free;
  logic          [    FRAMES-1:0]                                entry_aborted;

  logic          [     SEQ_W-1:0]                                alloc_seq;
  dof_ring_ptr_t                                                 next_base;
  logic                                                          base_update;
  logic          [   ENTRY_W-1:0]                                base_entry;
  logic          [  LEVELS_W-1:0]                                levels_q;

  // level producers
  logic          [MAX_LEVELS-1:0][      SEQ_W-1:0]               level_seq;
  logic          [MAX_LEVELS-1:0]                                level_active;
  logic          [MAX_LEVELS-1:0][        Y_W-1:0]               level_row;
  dof_ring_ptr_t                                                 level_count;
  logic          [MAX_LEVELS-1:0][     SLOT_W-1:0]               level_slot;
  logic          [MAX_LEVELS-1:0][     SLOT_W-1:0]               source_centre;
  dof_ring_ptr_t                                                 consumed;
  logic          [MAX_LEVELS-1:0]                                level_start;
  logic          [MAX_LEVELS-1:0]                                level_skip;
  logic          [MAX_LEVELS-1:0]                                level_finish;
  logic          [MAX_LEVELS-1:0][      SEQ_W-1:0]               writer_seq;
  dof_ring_ptr_t                                                 sent_ptr;

  // store ports
  logic          [     PORTS-1:0]                                word_valid;
  logic          [     PORTS-1:0]                                word_ready;
  dof_word_req_t [     PORTS-1:0]                                word_req;
  logic          [     PORTS-1:0][     WORD_W-1:0]               word_wdata;
  logic          [     PORTS-1:0]                                word_rsp_valid;
  logic          [     PORTS-1:0][     WORD_W-1:0]               word_rdata;

  // level 0 assembly
  logic                                                          assembly_active;
  logic          [   WIDTH_W-1:0]                                assembly_x;
  logic          [  WORD_PIX-1:0][      PIX_W-1:0]               assembly_lanes;
  count_t                                                        assembly_count;
  slot_t                                                         assembly_slot;
  logic          [  HEIGHT_W-1:0]                                assembly_row;
  logic          [   ENTRY_W-1:0]                                assembly_entry;

  logic                                                          pixel_fire;
  logic                                                          marker;
  logic                                                          stray_marker;
  logic                                                          alloc_ok;
  logic          [   ENTRY_W-1:0]                                alloc_entry;
  logic          [   WIDTH_W-1:0]                                pixel_x;
  count_t                                                        pixel_count;
  slot_t                                                         pixel_slot;
  logic          [   ENTRY_W-1:0]                                pixel_entry;
  logic          [  WORD_PIX-1:0][      PIX_W-1:0]               pixel_lanes;
  logic                                                          push;
  store_word_t                                                   push_word;
  logic                                                          queue_in_ready;
  logic                                                          queue_valid;
  store_word_t                                                   queue_head;
  logic                                                          queue_ok;
  logic                                                          queue_pop;

  assign alloc_entry = ENTRY_W'(alloc_seq);

  // Stream pixels pass a skid buffer, and the window requests, released rows
  // and interlock positions a register, before any logic. Hold repair on the
  // ports adds most of a cycle ahead of the first register. The released rows
  // and the interlock are then seen one cycle late, which only delays writes.
  logic                                              stream_valid;
  logic                                              stream_ready;
  // a frame ends on frame_end alone, so the truncation flag is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  dof_pixel_t                                        stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              window_valid_q;
  dof_window_req_t                                   window_req_q;
  dof_ring_ptr_t                                     release_q;
  logic            [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] interlock_frame_q;
  dof_ring_ptr_t                                     interlock_rows_q;

  dof_skid #(
      .payload_t(dof_pixel_t)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pixel_valid),
      .in_ready (pixel_ready),
      .in_data  (pixel),
      .out_valid(stream_valid),
      .out_ready(stream_ready),
      .out_data (stream)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q    <= 1'b0;
      release_q         <= '0;
      interlock_frame_q <= '0;
      interlock_rows_q  <= '0;
    end else begin
      window_valid_q    <= window_valid;
      release_q         <= release_ptr;
      interlock_frame_q <= interlock_frame;
      interlock_rows_q  <= interlock_rows;
    end
  end

  always_ff @(posedge clk) begin
    window_req_q <= window_req;
  end

  assign marker = stream.frame_end && !stream.line_end;
  assign alloc_ok = !entry_valid[alloc_entry] && !level_active[0] && !assembly_active
      && !base_update;

  // frames aborted before their first pixel
  // A first pixel still in the skid buffer or on the port at an abort belongs
  // to an aborted frame that has not opened here. It is dropped with the rest
  // of its frame up to the frame end, so that the frame never reaches the
  // scheduler after the abort has ended.
  logic [1:0] first_held;
  logic [1:0] first_kept;
  logic [1:0] first_to_drop;
  logic       first_leaving;
  logic       discarding;
  logic       drop;

  assign first_leaving = stream_valid && stream_ready && stream.first;
  assign first_kept = first_held - 2'(first_leaving);
  assign drop = stream_valid && (discarding || first_to_drop != '0 && stream.first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_held    <= '0;
      first_to_drop <= '0;
      discarding    <= 1'b0;
    end else begin
      first_held <= first_kept + 2'(pixel_valid && pixel_ready && pixel.first);

      if (abort) begin
        first_to_drop <= first_kept + 2'(pixel_valid && pixel.first);
      end else if (drop && stream.first) begin
        first_to_drop <= first_to_drop - 1'b1;
      end

      if (drop) begin
        discarding <= !stream.frame_end;
      end
    end
  end

  // A frame-end marker with no frame open, such as the end of a frame aborted
  // before its first pixel, is taken and dropped, so it allocates no entry.
  assign stray_marker = marker && (stream.first || !assembly_active);
  assign stream_ready = stray_marker || drop
      || queue_in_ready && (stream.first ? alloc_ok : assembly_active);
  assign pixel_fire = stream_valid && stream_ready && !stray_marker && !drop;

  assign pixel_x = stream.first ? '0 : assembly_x;
  assign pixel_count = stream.first ? next_base[0] : assembly_count;
  assign pixel_slot = stream.first ? round_slot(assembly_slot, 0) : assembly_slot;
  assign pixel_entry = stream.first ? alloc_entry : assembly_entry;

  always_comb begin
    pixel_lanes = assembly_lanes;
    pixel_lanes[pixel_x[LANE_W-1:0]] = stream.pixel;
  end

  assign push = pixel_fire && !marker && (stream.line_end || pixel_x[LANE_W-1:0] == '1);
  assign push_word.slot = pixel_slot;
  assign push_word.count = pixel_count;
  assign push_word.word = WORD_IDX_W'(pixel_x >> LANE_W);
  assign push_word.last = stream.line_end;
  assign push_word.data = pixel_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_active <= 1'b0;
      assembly_x      <= '0;
      assembly_lanes  <= '0;
      assembly_count  <= '0;
      assembly_slot   <= '0;
      assembly_row    <= '0;
      assembly_entry  <= '0;
    end else if (pixel_fire) begin
      if (stream.first) begin
        assembly_active <= 1'b1;
        assembly_entry  <= alloc_entry;
      end
      if (marker) begin
        assembly_active <= 1'b0;
      end else begin
        assembly_lanes <= push ? '0 : pixel_lanes;
        if (stream.line_end) begin
          assembly_x     <= '0;
          assembly_count <= pixel_count + count_t'(1);
          assembly_slot  <= next_slot(pixel_slot, 0);
          assembly_row   <= (stream.first ? '0 : assembly_row) + HEIGHT_W'(1);
          if (stream.frame_end) begin
            assembly_active <= 1'b0;
          end
        end else begin
          assembly_x     <= pixel_x + WIDTH_W'(1);
          assembly_count <= pixel_count;
          assembly_slot  <= pixel_slot;
          if (stream.first) begin
            assembly_row <= '0;
          end
        end
      end
    end
  end

  // two words, the head in flops to keep the store request short
  dof_skid #(
      .payload_t(store_word_t)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (queue_in_ready),
      .in_data  (push_word),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head)
  );

  // frame table
  for (genvar entry = 0; entry < FRAMES; entry++) begin : g_entry
    logic [MAX_LEVELS-1:0] past;
    for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_past
      assign past[level] = ahead(
          level_seq[level], entry_seq[entry]
      ) && ahead(
          writer_seq[level], entry_seq[entry]
      );
    end
    assign entry_free[entry] = entry_valid[entry] && &past;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid        <= '0;
      entry_seq          <= '0;
      entry_base         <= '0;
      entry_height       <= '0;
      entry_height_known <= '0;
      entry_levels       <= '0;
      entry_width        <= '0;
      entry_frame        <= '0;
      entry_buffer_base  <= '0;
      entry_offset       <= '0;
      entry_pitch        <= '0;
      entry_aborted      <= '0;
      alloc_seq          <= '0;
      next_base          <= '0;
      base_update        <= 1'b0;
      base_entry         <= '0;
      levels_q           <= LEVELS_W'(1);
      front_valid        <= 1'b0;
      front              <= '0;
    end else begin
      front_valid <= 1'b0;
      base_update <= 1'b0;

      for (int entry = 0; entry < FRAMES; entry++) begin
        if (entry_free[entry]) begin
          entry_valid[entry] <= 1'b0;
        end
      end

      // A frame that opens in the cycle of an abort is aborted here and sends no
      // descriptor, because the abort can end before the scheduler would take
      // it. The scheduler records it from the aborted outcome of the front end.
      if (pixel_fire && stream.first) begin
        entry_valid[alloc_entry]        <= 1'b1;
        entry_seq[alloc_entry]          <= alloc_seq;
        entry_base[alloc_entry]         <= next_base;
        entry_height[alloc_entry]       <= '0;
        entry_height_known[alloc_entry] <= 1'b0;
        entry_levels[alloc_entry]       <= cfg.levels;
        entry_width[alloc_entry]        <= cfg.width;
        entry_frame[alloc_entry]        <= frame_info.frame;
        entry_pitch[alloc_entry]        <= cfg.pyr_pitch;
        entry_buffer_base[alloc_entry]  <= cfg.pyr_base[frame_info.buffer];
        entry_offset[alloc_entry]       <= cfg.pyr_level_offset;
        entry_aborted[alloc_entry]      <= abort;
        alloc_seq                       <= alloc_seq + SEQ_W'(1);
        levels_q                        <= cfg.levels;
        front_valid                     <= !abort;
        front.frame                     <= frame_info;
        front.base                      <= next_base;
        front.rows                      <= cfg.height;
      end

      // every frame in flight at an abort writes no more of its pyramid
      if (abort) begin
        for (int entry = 0; entry < FRAMES; entry++) begin
          if (entry_valid[entry]) begin
            entry_aborted[entry] <= 1'b1;
          end
        end
      end

      if (pixel_fire && stream.frame_end) begin
        entry_height[pixel_entry] <= stream.first ? HEIGHT_W'(1) :
            assembly_row + HEIGHT_W'(stream.line_end);
        entry_height_known[pixel_entry] <= 1'b1;
        base_update <= 1'b1;
        base_entry <= pixel_entry;
      end

      // the next frame starts each level on the multiple of eight after this one
      if (base_update) begin
        for (int level = 0; level < MAX_LEVELS; level++) begin
          logic [HEIGHT_W:0] rows;
          rows = (HEIGHT_W + 1)'(level_size(32'(entry_height[base_entry]), level));
          if (LEVELS_W'(level) >= entry_levels[base_entry]) begin
            rows = '0;
          end
          next_base[level] <= round_count(entry_base[base_entry][level] + count_t'(rows));
        end
      end
    end
  end

  // level producers and the filter jobs
  logic                                                     job_valid;
  logic                                                     job_ready;
  logic                                                     job_done;
  logic          [   LEVEL_W-1:0]                           job_level;
  logic          [      TAPS-1:0][  SLOT_W-1:0]             job_source_slot;
  logic          [   WIDTH_W-1:0]                           job_source_width;
  logic          [MAX_LEVELS-1:0]                           job_ok;
  logic          [   LEVEL_W-1:0]                           running_level;
  logic                                                     filter_write_valid;
  logic                                                     filter_write_ready;
  dof_word_req_t                                            filter_write_req;
  logic          [    WORD_W-1:0]                           filter_write_data;
  dof_word_req_t                                            queue_req;

  logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0]             level_height;
  logic          [MAX_LEVELS-1:0][    TAPS-1:0][SLOT_W-1:0] level_source_slot;
  logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0]             source_height;
  logic          [MAX_LEVELS-1:0][ WIDTH_W-1:0]             source_width;

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    logic [ENTRY_W-1:0] entry;

    assign entry = ENTRY_W'(level_seq[level]);
    assign level_height[level] = HEIGHT_W'(level_size(32'(entry_height[entry]), level));
    assign level_finish[level] = level_active[level] && entry_height_known[entry]
        && level_row[level] == level_height[level];

    if (level == 0) begin : g_input
      assign level_start[level] = 1'b0;
      assign level_skip[level] = 1'b0;
      assign job_ok[level] = 1'b0;
      assign level_source_slot[level] = '0;
      assign source_height[level] = '0;
      assign source_width[level] = '0;
    end else begin : g_filtered
      logic used;
      logic source_done;
      logic [Y_W+1:0] needed;
      logic [HEIGHT_W-1:0] source_last;

      assign used = LEVELS_W'(level) < entry_levels[entry];
      // A level that skipped a frame can be ahead of the level below, so the
      // level below counts only while it runs the same frame.
      assign level_start[level] = !level_active[level] && entry_valid[entry]
          && entry_seq[entry] == level_seq[level] && used
          && (ahead(
          level_seq[level-1], level_seq[level]
      ) || level_active[level-1] && level_seq[level-1] == level_seq[level]);
      assign level_skip[level] = !level_active[level] && entry_valid[entry]
          && entry_seq[entry] == level_seq[level] && !used;

      // source rows 2Y-2 .. 2Y+2, clamped to the source level
      assign source_done = ahead(level_seq[level-1], level_seq[level]);
      assign needed = {level_row[level], 1'b0} + (Y_W + 2)'(3);
      assign source_height[level] = HEIGHT_W'(({1'b0, entry_height[entry]}
          + (HEIGHT_W + 1)'((1 << (level - 1)) - 1)) >> (level - 1));
      assign source_width[level] = WIDTH_W'(({1'b0, entry_width[entry]}
          + (WIDTH_W + 1)'((1 << (level - 1)) - 1)) >> (level - 1));
      assign source_last = source_height[level] - HEIGHT_W'(1);
      assign job_ok[level] = level_active[level] && !level_finish[level]
          && (source_done || (Y_W + 2)'(level_row[level-1]) >= needed)
          && ring_free(
          level_count[level], release_q[level], level
      );

      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        logic signed [SLOT_W+1:0] offset;
        logic signed [SLOT_W+1:0] position;
        always_comb begin
          offset = (SLOT_W + 2)'(tap - 2);
          if (level_row[level] == '0 && tap < 2) begin
            offset = '0;
          end else if (source_done && (HEIGHT_W + 2)'({level_row[level], 1'b0}) + (HEIGHT_W + 2)'(tap)
              > (HEIGHT_W + 2)'(source_last) + (HEIGHT_W + 2)'(2)) begin
            offset = (SLOT_W + 2)'(source_last - HEIGHT_W'({level_row[level], 1'b0}));
          end
          position = signed'((SLOT_W + 2)'(source_centre[level])) + offset;
          if (position < 0) begin
            position = position + (SLOT_W + 2)'(store_rows(STORE_I, level - 1));
          end else if (position >= (SLOT_W + 2)'(store_rows(STORE_I, level - 1))) begin
            position = position - (SLOT_W + 2)'(store_rows(STORE_I, level - 1));
          end
          level_source_slot[level][tap] = slot_t'(position);
        end
      end
    end
  end

  // Readiness and source slots are registered to keep the adders off the
  // launch path. The cycle after a row ends is skipped because its registered
  // readiness still shows the old row.
  logic [MAX_LEVELS-1:0]                       job_ok_q;
  logic [MAX_LEVELS-1:0][TAPS-1:0][SLOT_W-1:0] source_slot_q;
  logic                                        job_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ok_q      <= '0;
      source_slot_q <= '0;
      job_hold      <= 1'b0;
    end else begin
      job_ok_q      <= job_ok;
      source_slot_q <= level_source_slot;
      job_hold      <= job_done;
    end
  end

  // coarse levels first
  always_comb begin
    job_valid = 1'b0;
    job_level = LEVEL_W'(1);
    for (int level = 1; level < MAX_LEVELS; level++) begin
      if (job_ok_q[level] && !job_hold) begin
        job_valid = 1'b1;
        job_level = LEVEL_W'(level);
      end
    end
    job_source_slot  = source_slot_q[job_level];
    job_source_width = source_width[job_level];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_seq     <= '0;
      level_active  <= '0;
      level_row     <= '0;
      level_count   <= '0;
      level_slot    <= '0;
      source_centre <= '0;
      consumed      <= '0;
      entry_slot    <= '0;
      running_level <= '0;
    end else begin
      if (job_valid && job_ready) begin
        running_level <= job_level;
      end

      // level 0 follows the input words
      if (pixel_fire && stream.first) begin
        level_active[0] <= 1'b1;
        level_row[0]    <= '0;
        level_count[0]  <= next_base[0];
        entry_slot[alloc_entry][0] <= round_slot(assembly_slot, 0);

        // A level that the last frame left unused has consumed nothing of the
        // level below, so its rows are held from the new frame's base on.
        for (int level = 1; level < MAX_LEVELS; level++) begin
          if (LEVELS_W'(level) >= levels_q && LEVELS_W'(level) < cfg.levels) begin
            consumed[level-1] <= next_base[level-1];
          end
        end
      end
      if (queue_pop && queue_head.last) begin
        level_row[0]   <= level_row[0] + Y_W'(1);
        level_count[0] <= queue_head.count + count_t'(1);
      end

      for (int level = 0; level < MAX_LEVELS; level++) begin
        logic [ENTRY_W-1:0] entry;
        entry = ENTRY_W'(level_seq[level]);
        if (level_finish[level]) begin
          level_active[level] <= 1'b0;
          level_seq[level]    <= level_seq[level] + SEQ_W'(1);
          if (level > 0) begin
            consumed[level-1] <= entry_base[entry][level-1] + count_t'(source_height[level]);
          end
        end else if (level_skip[level]) begin
          level_seq[level] <= level_seq[level] + SEQ_W'(1);
        end else if (level_start[level]) begin
          level_active[level]      <= 1'b1;
          level_row[level]         <= '0;
          level_count[level]       <= round_count(level_count[level]);
          level_slot[level]        <= round_slot(level_slot[level], level);
          entry_slot[entry][level] <= round_slot(level_slot[level], level);
          if (level > 0) begin
            source_centre[level] <= entry_slot[entry][level-1];
            consumed[level-1]    <= entry_base[entry][level-1];
          end
        end

        if (level > 0 && job_done && running_level == LEVEL_W'(level)) begin
          level_row[level] <= level_row[level] + Y_W'(1);
          level_count[level] <= level_count[level] + count_t'(1);
          level_slot[level] <= next_slot(level_slot[level], level);
          source_centre[level] <= next_slot(next_slot(source_centre[level], level - 1), level - 1);
          consumed[level-1] <= entry_base[entry][level-1] + count_t'({level_row[level], 1'b0});
        end
      end
    end
  end

  dof_pyr_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_level       (job_level),
      .job_source_slot (job_source_slot),
      .job_slot        (level_slot[job_level]),
      .job_source_width(job_source_width),
      .job_done        (job_done),
      .read_valid      (word_valid[PORT_FILTER]),
      .read_ready      (word_ready[PORT_FILTER]),
      .read_req        (word_req[PORT_FILTER]),
      .read_rsp_valid  (word_rsp_valid[PORT_FILTER]),
      .read_rdata      (word_rdata[PORT_FILTER]),
      .write_valid     (filter_write_valid),
      .write_ready     (filter_write_ready),
      .write_req       (filter_write_req),
      .write_data      (filter_write_data)
  );

  // writes: level 0 words ahead of filter rows

  // The release check is registered to keep the ring compare off the store
  // request path. It holds for the head it was made for, so it is dropped for
  // a cycle after every pop, which costs one idle cycle per word.
  logic queue_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_free <= 1'b0;
    end else begin
      queue_free <= queue_valid && !queue_pop && ring_free(queue_head.count, release_q[0], 0);
    end
  end

  assign queue_ok = queue_valid && queue_free;
  assign queue_req.write = 1'b1;
  assign queue_req.level = '0;
  assign queue_req.slot = queue_head.slot;
  assign queue_req.word = queue_head.word;

  assign word_valid[PORT_WRITE] = queue_ok || filter_write_valid;
  assign word_req[PORT_WRITE] = queue_ok ? queue_req : filter_write_req;
  assign word_wdata[PORT_WRITE] = queue_ok ? queue_head.data : filter_write_data;
  assign queue_pop = queue_ok && word_ready[PORT_WRITE];
  assign filter_write_ready = !queue_ok && word_ready[PORT_WRITE];

  assign word_wdata[PORT_FILTER] = '0;
  assign word_wdata[PORT_PYRAMID] = '0;

  // Grad reads are queued ahead of the store, and the room in the queue is the
  // ready, so that no path runs from the request to the ready. A read then waits
  // in the queue while the writes or the window hold its bank.
  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (GRAD_QUEUE_DEPTH),
      .payload_t(dof_word_req_t)
  ) u_grad_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grad_word_valid),
      .in_ready (grad_word_ready),
      .in_data  (grad_word_req),
      .out_valid(word_valid[PORT_GRAD]),
      .out_ready(word_ready[PORT_GRAD]),
      .out_data (word_req[PORT_GRAD]),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign word_wdata[PORT_GRAD] = '0;
  assign grad_word_rsp_valid = word_rsp_valid[PORT_GRAD];
  assign grad_word_rdata = word_rdata[PORT_GRAD];

  dof_pyr_writer #(
      .FRAMES(FRAMES),
      .SEQ_W (SEQ_W)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .entry_valid       (entry_valid),
      .entry_aborted     (entry_aborted),
      .entry_seq         (entry_seq),
      .entry_base        (entry_base),
      .entry_slot        (entry_slot),
      .entry_height      (entry_height),
      .entry_height_known(entry_height_known),
      .entry_levels      (entry_levels),
      .entry_width       (entry_width),
      .entry_frame       (entry_frame),
      .entry_buffer_base (entry_buffer_base),
      .entry_offset      (entry_offset),
      .entry_pitch       (entry_pitch),
      .level_seq         (level_seq),
      .level_active      (level_active),
      .level_row         (level_row),
      .interlock_frame   (interlock_frame_q),
      .interlock_rows    (interlock_rows_q),
      .read_valid        (word_valid[PORT_PYRAMID]),
      .read_ready        (word_ready[PORT_PYRAMID]),
      .read_req          (word_req[PORT_PYRAMID]),
      .read_rsp_valid    (word_rsp_valid[PORT_PYRAMID]),
      .read_rdata        (word_rdata[PORT_PYRAMID]),
      .row_write_valid   (row_write_valid),
      .row_write_ready   (row_write_ready),
      .row_write         (row_write),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat              (beat),
      .row_done_valid    (row_done_valid),
      .row_done          (row_done),
      .row_done_frame    (row_done_frame),
      .writer_seq        (writer_seq),
      .sent_ptr          (sent_ptr),
      .written_ptr       (written_ptr)
  );

  dof_line_store #(
      .KIND (STORE_I),
      .PIX_W(PIX_W),
      .PORTS(PORTS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (window_valid_q),
      .window_req      (window_req_q),
      .window_rsp_valid(window_rsp_valid),
      .window_rsp      (window_rsp),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word_req        (word_req),
      .word_wdata      (word_wdata),
      .word_rsp_valid  (word_rsp_valid),
      .word_rdata      (word_rdata)
  );

  // ring pointers
  assign write_ptr = level_count;

  // An older frame can still read a level that the newest frame does not use,
  // before or while the level above runs for it.
  logic [MAX_LEVELS-1:0] level_above_used;

  always_comb begin
    level_above_used = '0;
    for (int level = 0; level + 1 < MAX_LEVELS; level++) begin
      logic [ENTRY_W-1:0] entry;
      entry = ENTRY_W'(level_seq[level+1]);
      level_above_used[level] = level_active[level+1] || entry_valid[entry]
          && entry_seq[entry] == level_seq[level+1] && LEVELS_W'(level + 1) < entry_levels[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (LEVELS_W'(level + 1) >= levels_q && !level_above_used[level]) begin
          done_ptr[level] <= sent_ptr[level];
        end else begin
          done_ptr[level] <= ring_min(sent_ptr[level], consumed[level]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_valid && !pixel_ready |=> pixel_valid && $stable(
      pixel
  ))
  else $error("pixel dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && !stream.first && !marker |-> assembly_active || discarding)
  else $error("pixel outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n) stream_valid && stream.first |-> first_held != '0)
  else $error("first pixel in the skid buffer not counted");

  assert property (@(posedge clk) disable iff (!rst_n) first_held != 2'd3 && first_to_drop != 2'd3)
  else $error("more first pixels counted than the skid buffer holds");

  assert property (@(posedge clk) disable iff (!rst_n) 3'(first_to_drop) <= 3'(first_held) + 3'(pixel_valid && pixel.first))
  else $error("more first pixels to drop than are held");

  assert property (@(posedge clk) disable iff (!rst_n)
      abort && first_kept != '0 |=> first_to_drop != '0)
  else $error("first pixel held over an abort not marked for dropping");

  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !assembly_active)
  else $error("pixel of an open frame dropped");

  assert property (@(posedge clk) disable iff (!rst_n) front_valid |-> !$past(abort))
  else $error("frame descriptor sent for a frame opened in an abort");

  assert property (@(posedge clk) disable iff (!rst_n) marker |-> assembly_x == '0)
  else $error("end marker inside a line");

  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_fire && stream.first |-> level_seq[0] == alloc_seq)
  else $error("level 0 out of step with the frame table");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_in_ready)
  else $error("level 0 word dropped");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> ring_free(
      queue_head.count, release_ptr[0], 0
  ))
  else $error("level 0 row written into a slot not yet released");

  assert property (@(posedge clk) disable iff (!rst_n) grad_word_valid |-> !grad_word_req.write)
  else $error("grad port writing the I store");

  assert property (@(posedge clk) disable iff (!rst_n)
      grad_word_valid && !grad_word_ready |=> grad_word_valid && $stable(
      grad_word_req
  ))
  else $error("grad read dropped before ready");

  // the window check starts once a whole read latency has been sampled out of reset
  sequence s_template_out_of_reset; rst_n [* TEMPLATE_READ_LATENCY] ##1 1'b1; endsequence

  assert property (@(posedge clk) disable iff (!rst_n)
      s_template_out_of_reset |-> window_rsp_valid == $past(
      window_valid, TEMPLATE_READ_LATENCY
  ))
  else $error("I window response off its latency");

  assert property (@(posedge clk) disable iff (!rst_n) row_done_valid |-> 32'(row_done.level) < MAX_LEVELS)
  else $error("row completion for a level beyond the build");

  for (genvar level = 1; level < MAX_LEVELS; level++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) level_active[level] && !ahead(
        level_seq[level-1], level_seq[level]
    ) |-> level_seq[level-1] == level_seq[level])
    else $error("level %0d runs ahead of the level below", level);

    assert property (@(posedge clk) disable iff (!rst_n) level_start[level] |-> round_count(
        level_count[level]
    ) == entry_base[ENTRY_W'(level_seq[level])][level])
    else $error("level %0d ring counter apart from its frame base", level);

    assert property (@(posedge clk) disable iff (!rst_n)
        filter_write_valid && running_level == LEVEL_W'(level)
        |-> ring_free(
        level_count[level], release_ptr[level], level
    ))
    else $error("level %0d row written into a slot not yet released", level);
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_ring
    count_t done_previous;
    count_t done_step;

    always_ff @(posedge clk) begin
      done_previous <= done_ptr[level];
    end

    assign done_step = done_ptr[level] - done_previous;

    assert property (@(posedge clk) disable iff (!rst_n) ##1 !done_step[RING_W-1])
    else $error("level %0d finished rows stepped back", level);

    assert property (@(posedge clk) disable iff (!rst_n)
        count_t'(release_ptr[level] - done_ptr[level]) == '0
        || (release_ptr[level] - done_ptr[level]) >= count_t'(1 << (RING_W - 1)))
    else $error("level %0d released beyond the rows pyr has finished with", level);
  end
`endif

endmodule
