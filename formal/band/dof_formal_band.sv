module dof_formal_band
  import dof_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input dof_cfg_t                        cfg,
    input logic                            frame_valid,
    input dof_frame_t                      frame,
    input dof_ring_ptr_t                   frame_base,
    input logic                            frame_done,
    input dof_ring_ptr_t                   j_release_ptr,
    input logic                            pyr_start,
    input logic          [FRAME_CNT_W-1:0] pyr_frame,
    input logic                            pyr_done_valid,
    input dof_row_done_t                   pyr_done,
    input logic          [FRAME_CNT_W-1:0] pyr_done_frame,
    input logic                            band_req_ready,
    input logic                            band_rsp_offered,
    input logic          [ AXI_DATA_W-1:0] band_rsp_data
);

  typedef logic [RING_W-1:0] ring_t;

  logic                                                          frame_ready;
  dof_ring_ptr_t                                                 j_resident_ptr;
  logic          [   MAX_LEVELS-1:0][     SLOT_W-1:0]            j_base_slot;
  logic          [   MAX_LEVELS-1:0][FRAME_CNT_W-1:0]            received_frame;
  dof_ring_ptr_t                                                 received_rows;
  logic                                                          band_req_valid;
  dof_read_req_t                                                 band_req;
  logic                                                          band_rsp_ready;
  logic                                                          band_rsp_valid;
  dof_read_rsp_t                                                 band_rsp;
  dof_row_done_t                                                 band_rsp_tag;
  logic                                                          j_window_rsp_valid;
  logic          [WIN_READ_ROWS-1:0][ READ_LANES-1:0][PIX_W-1:0] j_window_rsp;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                                                          started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // two frames with a reference, the second placed after the first
  logic                frame_push;
  logic                frame_waiting;
  logic          [1:0] pushed;
  logic          [1:0] retired;
  dof_cfg_t            held_cfg;
  dof_frame_t          held_frame;
  dof_ring_ptr_t       held_base;
  dof_ring_ptr_t       first_base;
  dof_ring_ptr_t       held_release;

  dof_front_t          front;

  assign frame_push  = frame_valid && frame_ready;
  assign front.frame = frame;
  assign front.base  = frame_base;
  assign front.rows  = cfg.height;

  always_ff @(posedge clk) begin
    held_cfg      <= cfg;
    held_frame    <= frame;
    held_base     <= frame_base;
    held_release  <= j_release_ptr;
    frame_waiting <= frame_valid && !frame_ready;
    if (frame_push && pushed == '0) begin
      first_base <= frame_base;
    end
    if (!rst_n) begin
      pushed  <= '0;
      retired <= '0;
    end else begin
      if (frame_push) begin
        pushed <= pushed + 1'b1;
      end
      if (frame_done) begin
        retired <= retired + 1'b1;
      end
    end
  end

  function automatic ring_t level_rows(int unsigned level);
    return ring_t'(level_size(32'(cfg.height), level));
  endfunction

  function automatic ring_t round_eight(ring_t count);
    return (count + ring_t'(7)) & ~ring_t'(7);
  endfunction

  // the oldest frame retires once its rows are resident
  logic all_resident;

  always_comb begin
    all_resident = 1'b1;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      ring_t oldest;
      oldest = (retired == '0) ? first_base[level] :
          round_eight(first_base[level] + level_rows(level));
      if (level < int'(cfg.levels) && j_resident_ptr[level] != oldest + level_rows(level)) begin
        all_resident = 1'b0;
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg);
      assume (!frame_waiting || frame_valid && frame == held_frame && frame_base == held_base);
      // Sched releases rows in order, and only rows that have been resident,
      // except that the end of a frame rounds the release up to the next base.
      for (int level = 0; level < MAX_LEVELS; level++) begin
        ring_t step;
        ring_t released;
        ring_t resident;
        ring_t frame_end;
        step = j_release_ptr[level] - held_release[level];
        released = j_release_ptr[level] - first_base[level];
        resident = j_resident_ptr[level] - first_base[level];
        frame_end = round_eight(level_rows(level));
        assume (!step[RING_W-1]);
        if (pushed == '0 || 32'(resident) > 32'(frame_end) + 32'(level_rows(level))) begin
          assume (j_release_ptr[level] == held_release[level]);
        end else if (resident == level_rows(
                level
            ) || resident == frame_end + level_rows(
                level
            )) begin
          assume (released <= round_eight(resident));
        end else begin
          assume (released <= resident);
        end
      end
    end
    assume (cfg.width >= WIDTH_W'(16) && cfg.width <= WIDTH_W'(MAX_WIDTH));
    assume (cfg.height >= HEIGHT_W'(8) && cfg.height <= HEIGHT_W'(16));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    assume (!frame_valid || pushed != 2'd2 && frame.reference_ok);
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (pushed == '0) begin
        assume (frame_base[level][2:0] == '0 && j_release_ptr[level] == frame_base[level]);
      end else begin
        assume (frame_base[level] == round_eight(first_base[level] + level_rows(level)));
      end
    end
    assume (!frame_done || retired < pushed && all_resident);
  end

  // Memory with up to eight rows in flight, answered in order with whole
  // 64-byte blocks and the last flag on the final beat of each row.
  localparam int unsigned QUEUE = 8;
  localparam int unsigned BEATS_W = ROW_BYTES_W;

  dof_row_done_t [  QUEUE-1:0]              queue_tag;
  logic          [  QUEUE-1:0][BEATS_W-1:0] queue_beats;
  logic          [        2:0]              queue_head;
  logic          [        2:0]              queue_tail;
  logic          [        3:0]              queue_count;
  logic          [BEATS_W-1:0]              beat;
  logic                                     request_taken;
  logic                                     beat_taken;
  logic                                     row_last;

  assign request_taken = band_req_valid && band_req_ready;
  assign band_rsp_valid = band_rsp_offered && queue_count != '0;
  assign band_rsp_tag = queue_tag[queue_head];
  assign row_last = beat == queue_beats[queue_head] - 1'b1;
  assign band_rsp.data = band_rsp_data;
  assign band_rsp.last = row_last;
  assign beat_taken = band_rsp_valid && band_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      beat        <= '0;
    end else begin
      if (request_taken) begin
        queue_tag[queue_tail].level <= band_req.level;
        queue_tag[queue_tail].row   <= band_req.row;
        queue_beats[queue_tail]     <= BEATS_W'(((32'(band_req.bytes) + 63) >> 6) << 2);
        queue_tail                  <= queue_tail + 1'b1;
      end
      if (beat_taken) begin
        beat <= row_last ? '0 : beat + 1'b1;
        if (row_last) begin
          queue_head <= queue_head + 1'b1;
        end
      end
      queue_count <= queue_count + 4'(request_taken) - 4'(beat_taken && row_last);
    end
  end

  always_comb begin
    assume (!band_req_ready || 32'(queue_count) < QUEUE);
  end

  dof_band u_band (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (front),
      .frame_done        (frame_done),
      .frame_aborted     (1'b0),
      .frame_abort       (1'b0),
      .frame_drop        (1'b0),
      .axi_drained       (1'b0),
      .front_rows_valid  (1'b0),
      .front_rows        (cfg.height),
      .j_release_ptr     (j_release_ptr),
      .j_resident_ptr    (j_resident_ptr),
      .j_base_slot       (j_base_slot),
      .received_frame    (received_frame),
      .received_rows     (received_rows),
      .pyr_start         (pyr_start),
      .pyr_frame         (pyr_frame),
      .pyr_done_valid    (pyr_done_valid),
      .pyr_done          (pyr_done),
      .pyr_done_frame    (pyr_done_frame),
      .band_req_valid    (band_req_valid),
      .band_req_ready    (band_req_ready),
      .band_req          (band_req),
      .band_rsp_valid    (band_rsp_valid),
      .band_rsp_ready    (band_rsp_ready),
      .band_rsp          (band_rsp),
      .band_rsp_tag      (band_rsp_tag),
      .prior_start       (1'b0),
      .prior_buffer      (1'b0),
      .prior_release     (1'b0),
      .prior_beat_valid  (),
      .prior_beat        (),
      .j_window_valid    (1'b0),
      .j_window_req      ('0),
      .j_window_rsp_valid(j_window_rsp_valid),
      .j_window_rsp      (j_window_rsp)
  );

  dof_formal_band_check u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .frame_push    (frame_push),
      .frame_base    (frame_base),
      .j_release_ptr (j_release_ptr),
      .j_resident_ptr(j_resident_ptr),
      .band_req_valid(band_req_valid),
      .band_req_ready(band_req_ready),
      .band_req      (band_req)
  );

endmodule
