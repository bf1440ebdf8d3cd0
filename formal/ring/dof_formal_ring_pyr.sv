module dof_formal_ring_pyr
  import dof_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              abort,
    input dof_cfg_t                                          cfg,
    input dof_frame_t                                        frame_info,
    input logic                                              pixel_valid,
    input logic                                              pixel_cut,
    input logic          [PIX_W-1:0]                         pixel_value,
    input dof_ring_ptr_t                                     release_ptr,
    input logic          [MAX_LEVELS-1:0][FRAME_CNT_W-1:0]   interlock_frame,
    input dof_ring_ptr_t                                     interlock_rows,
    input logic                                              row_write_ready,
    input logic                                              beat_ready,
    input logic                                              row_done_valid,
    input dof_row_done_t                                     row_done,
    input logic                                              window_valid,
    input dof_window_req_t                                   window_req,
    input logic                                              grad_word_valid,
    input dof_word_req_t                                     grad_word_req
);

  localparam int unsigned MOD_W = RING_W + SLOT_W;

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t ring_slot(slot_t anchor_slot, ring_t anchor, ring_t count,
                                      int unsigned level);
    logic [MOD_W-1:0] sum;
    sum = MOD_W'(anchor_slot) + MOD_W'(ring_t'(count - anchor));
    return slot_t'(sum % MOD_W'(i_rows(level)));
  endfunction

  function automatic ring_t level_rows(int unsigned level);
    return ring_t'(level_size(32'(cfg.height), level));
  endfunction

  function automatic ring_t round_eight(ring_t count);
    return (count + ring_t'(7)) & ~ring_t'(7);
  endfunction

  function automatic slot_t round_slot(slot_t slot, int unsigned level);
    logic [SLOT_W:0] rounded;
    rounded = ({1'b0, slot} + (SLOT_W + 1)'(7)) & ~(SLOT_W + 1)'(7);
    return (rounded == (SLOT_W + 1)'(i_rows(level))) ? '0 : slot_t'(rounded);
  endfunction

  function automatic logic behind(ring_t count, ring_t pointer);
    ring_t distance;
    distance = count - pointer;
    return distance[RING_W-1];
  endfunction

  function automatic logic released(ring_t count, ring_t pointer, int unsigned level);
    ring_t distance;
    distance = count - pointer;
    return {1'b0, distance} < (RING_W + 1)'(i_rows(level));
  endfunction

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Input frames of the configured width, cut short after any row by an end
  // marker, as ingest sends them. The configuration is held.
  dof_cfg_t            held_cfg;
  logic                pixel_ready;
  dof_pixel_t          pixel;
  logic                in_frame;
  logic [WIDTH_W-1:0]  column;
  logic [HEIGHT_W-1:0] row;
  logic                waiting;
  dof_pixel_t          held_pixel;
  logic                marker;

  assign marker = in_frame && column == '0 && row != '0 && pixel_cut;

  always_comb begin
    pixel.pixel     = pixel_value;
    pixel.first     = !in_frame;
    pixel.line_end  = !marker && column == cfg.width - 1'b1;
    pixel.frame_end = marker || column == cfg.width - 1'b1 && row == cfg.height - 1'b1;
    pixel.truncated = marker;
  end

  always_ff @(posedge clk) begin
    held_cfg   <= cfg;
    waiting    <= pixel_valid && !pixel_ready;
    held_pixel <= pixel;
    if (!rst_n) begin
      in_frame <= 1'b0;
      column   <= '0;
      row      <= '0;
    end else if (pixel_valid && pixel_ready) begin
      if (pixel.frame_end) begin
        in_frame <= 1'b0;
        column   <= '0;
        row      <= '0;
      end else if (pixel.line_end) begin
        in_frame <= 1'b1;
        column   <= '0;
        row      <= row + 1'b1;
      end else begin
        in_frame <= 1'b1;
        column   <= column + 1'b1;
      end
    end
  end

  // The same position behind the skid buffer at the input of the pyramid,
  // where the level-0 assembly takes the pixels. The pixels of a frame that an
  // abort drops there are not counted.
  logic                stream_in_frame;
  logic [WIDTH_W-1:0]  stream_column;
  logic [HEIGHT_W-1:0] stream_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_in_frame <= 1'b0;
      stream_column   <= '0;
      stream_row      <= '0;
    end else if (u_pyr.stream_valid && u_pyr.stream_ready && !u_pyr.drop) begin
      if (u_pyr.stream.frame_end) begin
        stream_in_frame <= 1'b0;
        stream_column   <= '0;
        stream_row      <= '0;
      end else if (u_pyr.stream.line_end) begin
        stream_in_frame <= 1'b1;
        stream_column   <= '0;
        stream_row      <= stream_row + 1'b1;
      end else begin
        stream_in_frame <= 1'b1;
        stream_column   <= stream_column + 1'b1;
      end
    end
  end

  // The release pointer only advances and never passes the rows written,
  // because the pyramid reports rows done only once they are in the store
  // and sent. The filter, the pyramid writer and
  // the I store are cut at their ports, so that a filter job ends at any
  // time after it was taken and the store takes words at any time.
  dof_ring_ptr_t held_release;
  logic          job_running;
  logic          job_level_run;

  always_ff @(posedge clk) begin
    held_release <= release_ptr;
    if (!rst_n) begin
      job_running <= 1'b0;
    end else if (u_pyr.job_valid && u_pyr.job_ready) begin
      job_running <= 1'b1;
    end else if (u_pyr.job_done) begin
      job_running <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg);
      assume (!waiting || pixel_valid && pixel == held_pixel);
    end
    assume (cfg.width >= WIDTH_W'(16) && cfg.width <= WIDTH_W'(MAX_WIDTH));
    assume (cfg.height >= HEIGHT_W'(8) && cfg.height <= HEIGHT_W'(16));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    for (int level = 0; level < MAX_LEVELS; level++) begin
      ring_t step;
      ring_t ahead;
      step  = release_ptr[level] - held_release[level];
      ahead = u_pyr.level_count[level] - release_ptr[level];
      assume (!step[RING_W-1] && !ahead[RING_W-1]);
    end
    assume (!u_pyr.job_done || job_running && !(u_pyr.job_valid && u_pyr.job_ready));
  end

  dof_ring_ptr_t                                                 write_ptr;
  dof_ring_ptr_t                                                 done_ptr;
  dof_ring_ptr_t                                                 written_ptr;
  logic                                                          front_valid;
  dof_front_t                                                    front;
  logic                                                          row_write_valid;
  dof_row_write_t                                                row_write;
  logic                                                          beat_valid;
  dof_beat_t                                                     beat;
  logic          [   FRAME_CNT_W-1:0]                            row_done_frame;
  logic                                                          window_rsp_valid;
  logic          [WIN_READ_ROWS-1:0][ READ_LANES-1:0][PIX_W-1:0] window_rsp;
  logic                                                          grad_word_ready;
  logic                                                          grad_word_rsp_valid;
  logic          [WORD_PIX*PIX_W-1:0]                            grad_word_rdata;

  dof_pyr u_pyr (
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
      .interlock_frame    (interlock_frame),
      .interlock_rows     (interlock_rows),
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

  // Slot of each level's ring counter, from the base and slot of the last
  // frame placed on the level, as the scheduler computes it for the reads.
  // Level 0 takes a frame at its first pixel, every other level when it
  // starts on the frame.
  dof_ring_ptr_t                         model_base;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] model_slot;
  logic          [MAX_LEVELS-1:0]        frame_taken;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] start_slot;
  dof_ring_ptr_t                         start_count;

  always_comb begin
    frame_taken[0] = u_pyr.pixel_fire && u_pyr.stream.first;
    start_slot[0]  = u_pyr.pixel_slot;
    start_count[0] = u_pyr.next_base[0];
    for (int level = 1; level < MAX_LEVELS; level++) begin
      frame_taken[level] = u_pyr.level_start[level] && !u_pyr.level_finish[level]
          && !u_pyr.level_skip[level];
      start_slot[level]  = round_slot(u_pyr.level_slot[level], level);
      start_count[level] = round_eight(u_pyr.level_count[level]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_base <= '0;
      model_slot <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (frame_taken[level]) begin
          model_base[level] <= start_count[level];
          model_slot[level] <= start_slot[level];
        end
      end
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    p_frame_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !frame_taken[level] || start_slot[level] ==
        ring_slot(model_slot[level], model_base[level], start_count[level], level));
  end

  // level-0 words and filter jobs of the coarse levels land on the slot of
  // their counter, and only once the counter's slot has been released
  p_word_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_pyr.push || u_pyr.push_word.slot ==
      ring_slot(model_slot[0], model_base[0], u_pyr.push_word.count, 0));
  p_word_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_pyr.queue_pop || released(u_pyr.queue_head.count, release_ptr[0], 0));

  for (genvar level = 1; level < MAX_LEVELS; level++) begin : g_coarse
    logic launch;

    assign launch = u_pyr.job_valid && u_pyr.job_ready && u_pyr.job_level == LEVEL_W'(level);

    p_job_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !launch || u_pyr.level_slot[level] ==
        ring_slot(model_slot[level], model_base[level], u_pyr.level_count[level], level));
    p_job_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        !launch || released(u_pyr.level_count[level], release_ptr[level], level));
  end

  // invariants that carry the induction: the counters and slots of the
  // level-0 assembly, the words waiting for the store and the coarse levels
  // against the frame bases
  logic [RING_W-1:0] spare_count;
  logic [SLOT_W-1:0] spare_slot;

  assign spare_count = u_pyr.u_queue.spare_data.count;
  assign spare_slot  = u_pyr.u_queue.spare_data.slot;

  p_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_base[0][2:0] == '0 && model_slot[0][2:0] == '0 && u_pyr.next_base[0][2:0] == '0
      && model_base[1][2:0] == '0 && model_slot[1][2:0] == '0
      && 32'(model_slot[0]) < i_rows(0) && 32'(model_slot[1]) < i_rows(1)
      && 32'(u_pyr.assembly_slot) < i_rows(0) && 32'(u_pyr.level_slot[1]) < i_rows(1));
  p_assembly :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_pyr.assembly_slot == ring_slot(model_slot[0], model_base[0], u_pyr.assembly_count, 0)
      && u_pyr.assembly_row <= cfg.height
      && u_pyr.assembly_count == model_base[0] + ring_t'(u_pyr.assembly_row)
      && (!u_pyr.assembly_active || u_pyr.entry_base[u_pyr.assembly_entry][0] == model_base[0])
      && (!u_pyr.base_update || u_pyr.base_entry == u_pyr.assembly_entry
      && u_pyr.entry_base[u_pyr.base_entry][0] + ring_t'(u_pyr.entry_height[u_pyr.base_entry])
      == u_pyr.assembly_count && !u_pyr.assembly_active)
      && (u_pyr.assembly_active || u_pyr.base_update
      || u_pyr.next_base[0] == round_eight(u_pyr.assembly_count)));
  p_level_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_pyr.assembly_active || u_pyr.level_active[0]
      && 1'(u_pyr.level_seq[0]) == u_pyr.assembly_entry
      && u_pyr.entry_valid[u_pyr.assembly_entry]
      && u_pyr.entry_seq[u_pyr.assembly_entry] == u_pyr.level_seq[0]
      && !u_pyr.entry_height_known[u_pyr.assembly_entry]
      && u_pyr.level_row[0] <= Y_W'(u_pyr.assembly_row))
      && (u_pyr.assembly_active || !u_pyr.queue_valid
      || (u_pyr.u_queue.spare_valid ? u_pyr.u_queue.spare_data.last : u_pyr.queue_head.last))
      && (u_pyr.level_active[0] ? u_pyr.level_count[0] == model_base[0]
      + ring_t'(u_pyr.level_row[0]) && !behind(u_pyr.assembly_count, u_pyr.level_count[0])
      : u_pyr.level_count[0] == u_pyr.assembly_count && !u_pyr.queue_valid));
  p_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_pyr.entry_valid[0] && !(u_pyr.base_update && u_pyr.base_entry == 1'b0)
      || u_pyr.entry_levels[0] == cfg.levels)
      && (!u_pyr.entry_valid[1] && !(u_pyr.base_update && u_pyr.base_entry == 1'b1)
      || u_pyr.entry_levels[1] == cfg.levels));
  p_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_in_frame == u_pyr.assembly_active && (stream_in_frame ?
      stream_column == u_pyr.assembly_x && stream_row == u_pyr.assembly_row
      && stream_row < cfg.height && stream_column < cfg.width
      : stream_column == '0 && stream_row == '0));
  p_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_pyr.u_queue.spare_valid || u_pyr.u_queue.main_valid)
      && (!u_pyr.queue_valid || u_pyr.queue_head.slot ==
      ring_slot(model_slot[0], model_base[0], u_pyr.queue_head.count, 0)
      && u_pyr.queue_head.count == u_pyr.level_count[0]
      && ring_t'(u_pyr.assembly_count - u_pyr.queue_head.count) <= ring_t'(2))
      && ring_t'(u_pyr.assembly_count - u_pyr.level_count[0])
      == ring_t'(u_pyr.queue_valid && u_pyr.queue_head.last)
      + ring_t'(u_pyr.u_queue.spare_valid && u_pyr.u_queue.spare_data.last)
      && (!u_pyr.u_queue.spare_valid || spare_slot ==
      ring_slot(model_slot[0], model_base[0], spare_count, 0)
      && ring_t'(spare_count - u_pyr.level_count[0]) <= ring_t'(1)
      && ring_t'(u_pyr.assembly_count - spare_count) <= ring_t'(1))
      && (!u_pyr.queue_free || u_pyr.queue_valid
      && released(u_pyr.queue_head.count, release_ptr[0], 0)));

  p_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_running || u_pyr.running_level != '0 && 32'(u_pyr.running_level) < MAX_LEVELS
      && u_pyr.level_active[u_pyr.running_level] && !u_pyr.level_finish[u_pyr.running_level]);

  for (genvar level = 1; level < MAX_LEVELS; level++) begin : g_coarse_state
    p_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_pyr.level_slot[level] ==
        ring_slot(model_slot[level], model_base[level], u_pyr.level_count[level], level)
        && ring_t'(u_pyr.level_count[level] - model_base[level]) <= level_rows(level)
        && (!u_pyr.level_active[level] || u_pyr.level_count[level] == model_base[level]
        + ring_t'(u_pyr.level_row[level]) && (!u_pyr.entry_height_known[u_pyr.g_level[level].entry]
        || HEIGHT_W'(u_pyr.level_row[level]) <= u_pyr.level_height[level]))
        && (!u_pyr.job_ok_q[level] || u_pyr.job_hold
        || released(u_pyr.level_count[level], release_ptr[level], level)
        && u_pyr.level_active[level] && !u_pyr.level_finish[level]
        && (u_pyr.g_level[level].g_filtered.source_done || (Y_W + 2)'(u_pyr.level_row[level-1])
        >= u_pyr.g_level[level].g_filtered.needed)));
  end

  // reach: the first pixel of a second frame, and a filter job of level 1
  c_second_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_taken[0] && u_pyr.alloc_seq != '0);
  c_coarse_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_pyr.job_valid && u_pyr.job_ready && u_pyr.job_level == LEVEL_W'(1));

endmodule
