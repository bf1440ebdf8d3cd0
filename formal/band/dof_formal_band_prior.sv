module dof_formal_band_prior
  import dof_pkg::*;
#(
    parameter  int unsigned QUEUE   = 8,
    localparam int unsigned EPOCH_W = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input dof_cfg_t                       cfg,
    input logic                           frame_valid,
    input dof_ring_ptr_t                  frame_base,
    input logic                           frame_done,
    input logic                           frame_drop,
    input dof_ring_ptr_t                  j_release_ptr,
    input logic                           abort,
    input logic                           resume,
    input logic                           prior_start,
    input logic                           prior_buffer,
    input logic                           prior_release,
    input logic                           band_req_ready,
    input logic                           band_rsp_offered,
    input logic          [AXI_DATA_W-1:0] band_rsp_data
);

  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned COUNT_W = HEIGHT_W + 1;
  localparam int unsigned BEATS_W = ROW_BYTES_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // the owner of a beat travels in its first word
  typedef struct packed {
    logic stale;
    epoch_t epoch;
    logic [14-EPOCH_W:0] unused;
    logic [7:0] row;
    logic [7:0] beat;
  } mark_t;

  logic                                                            frame_ready;
  dof_ring_ptr_t                                                   j_resident_ptr;
  logic            [   MAX_LEVELS-1:0][     SLOT_W-1:0]            j_base_slot;
  logic            [   MAX_LEVELS-1:0][FRAME_CNT_W-1:0]            received_frame;
  dof_ring_ptr_t                                                   received_rows;
  logic                                                            band_req_valid;
  dof_read_req_t                                                   band_req;
  logic                                                            band_rsp_valid;
  logic                                                            band_rsp_ready;
  dof_read_rsp_t                                                   band_rsp;
  dof_row_done_t                                                   band_rsp_tag;
  logic                                                            prior_beat_valid;
  dof_prior_beat_t                                                 prior_beat;
  logic                                                            j_window_rsp_valid;
  logic            [WIN_READ_ROWS-1:0][ READ_LANES-1:0][PIX_W-1:0] j_window_rsp;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                                                            started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // front frames without a reference, so that band reads no J row
  logic                            frame_push;
  logic                            frame_waiting;
  logic          [            1:0] in_band;
  dof_cfg_t                        held_cfg;
  dof_ring_ptr_t                   held_base;
  logic          [FRAME_CNT_W-1:0] next_number;
  dof_front_t                      front;

  assign frame_push = frame_valid && frame_ready;
  assign front.frame.frame = next_number;
  assign front.frame.buffer = next_number[0];
  assign front.frame.reference_ok = 1'b0;
  assign front.base = frame_base;
  assign front.rows = cfg.height;

  always_ff @(posedge clk) begin
    held_cfg      <= cfg;
    held_base     <= frame_base;
    frame_waiting <= frame_valid && !frame_ready;
    if (!rst_n) begin
      in_band     <= '0;
      next_number <= '0;
    end else begin
      in_band <= in_band + 2'(frame_push) - 2'(frame_done) - 2'(frame_drop);
      if (frame_push) begin
        next_number <= next_number + 1'b1;
      end
    end
  end

  // drain after an abort, ended by the register file once the memory is idle
  logic halted;
  logic drained;
  logic [QUEUE_W:0] queue_count;

  assign drained = halted && queue_count == '0 && !band_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted <= 1'b0;
    end else if (abort) begin
      halted <= 1'b1;
    end else if (resume && drained) begin
      halted <= 1'b0;
    end
  end

  // owner of the map reads, advanced by every prior_start and every abort
  epoch_t epoch;
  logic reading;
  count_t rows_requested;
  count_t rows_received;
  count_t rows_released;
  logic [BEATS_W-1:0] beat_index;
  logic [LEVEL_W-1:0] coarsest;
  count_t coarsest_height;
  logic [WIDTH_W-1:0] coarsest_width;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [BEATS_W-1:0] row_beats;

  assign coarsest        = LEVEL_W'(cfg.levels - 1'b1);
  assign coarsest_height = COUNT_W'(level_size(32'(cfg.height), 32'(coarsest)));
  assign coarsest_width  = WIDTH_W'(level_size(32'(cfg.width), 32'(coarsest)));
  assign row_bytes       = ROW_BYTES_W'(16 * ((32'(coarsest_width) + 3) / 4));
  assign row_beats       = BEATS_W'((32'(coarsest_width) + 3) / 4);

  mark_t beat_mark;

  assign beat_mark = mark_t'(prior_beat.words[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch          <= '0;
      reading        <= 1'b0;
      rows_requested <= '0;
      rows_received  <= '0;
      rows_released  <= '0;
      beat_index     <= '0;
    end else begin
      if (abort && !halted || prior_start) begin
        epoch <= epoch + 1'b1;
      end
      if (abort) begin
        reading <= 1'b0;
      end else if (prior_start) begin
        reading <= 1'b1;
      end
      if (abort || prior_start) begin
        rows_requested <= '0;
        rows_received  <= '0;
        rows_released  <= '0;
        beat_index     <= '0;
      end else begin
        if (band_req_valid && band_req_ready && band_req.prior) begin
          rows_requested <= rows_requested + 1'b1;
        end
        if (prior_beat_valid) begin
          beat_index <= prior_beat.last ? '0 : beat_index + 1'b1;
          if (prior_beat.last) begin
            rows_received <= rows_received + 1'b1;
          end
        end
        if (prior_release) begin
          rows_released <= rows_released + 1'b1;
        end
      end
    end
  end

  // The back end takes the oldest frame of the band once the frame before
  // has ended, and starts its map at most once. A frame that uses the map
  // ends only once every prior row has been used, or after a drain. Sched
  // releases only rows that it holds.
  logic started_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_map <= 1'b0;
    end else if (frame_done) begin
      started_map <= 1'b0;
    end else if (prior_start) begin
      started_map <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg);
      assume (!frame_waiting || frame_valid && frame_base == held_base);
    end
    assume (cfg.width >= WIDTH_W'(16) && cfg.width <= WIDTH_W'(MAX_WIDTH));
    assume (cfg.height >= HEIGHT_W'(8) && cfg.height <= HEIGHT_W'(16));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    assume (cfg.prior_enable);
    assume (32'(coarsest_width) <= PRIOR_MAX_WIDTH);
    assume (32'(cfg.prior_pitch) >= 4 * 32'(coarsest_width));
    assume (!frame_valid || in_band != 2'd2);
    assume (!frame_done || in_band != '0 && !frame_drop && (halted || !reading
            || rows_received == coarsest_height && rows_released == coarsest_height));
    assume (!frame_drop || in_band == 2'd2 && !halted);
    assume (!abort || !prior_start);
    assume (!prior_start || !halted && in_band != '0 && !frame_done && !started_map
            && (!reading || rows_received == coarsest_height && rows_released == coarsest_height));
    assume (!prior_release || reading && !halted && rows_released < rows_received);
    for (int level = 0; level < MAX_LEVELS; level++) begin
      assume (frame_base[level][2:0] == '0);
    end
    assume (!band_req_ready || 32'(queue_count) < QUEUE);
  end

  // Memory with up to QUEUE rows in flight, answered in order with whole
  // 64-byte blocks. A request taken during a drain is marked stale.
  dof_row_done_t [  QUEUE-1:0]              queue_tag;
  logic          [  QUEUE-1:0][BEATS_W-1:0] queue_beats;
  logic          [  QUEUE-1:0]              queue_stale;
  epoch_t        [  QUEUE-1:0]              queue_epoch;
  logic          [QUEUE_W-1:0]              queue_head;
  logic          [QUEUE_W-1:0]              queue_tail;
  logic          [BEATS_W-1:0]              beat;
  logic                                     request_taken;
  logic                                     beat_taken;
  logic                                     row_last;
  mark_t                                    response_mark;

  assign request_taken = band_req_valid && band_req_ready;
  assign band_rsp_valid = band_rsp_offered && queue_count != '0;
  assign band_rsp_tag = queue_tag[queue_head];
  assign row_last = beat == queue_beats[queue_head] - 1'b1;
  assign beat_taken = band_rsp_valid && band_rsp_ready;

  always_comb begin
    response_mark       = mark_t'(band_rsp_data[31:0]);
    response_mark.stale = queue_stale[queue_head];
    response_mark.epoch = queue_epoch[queue_head];
    response_mark.row   = 8'(queue_tag[queue_head].row);
    response_mark.beat  = 8'(beat);
    band_rsp.data       = band_rsp_data;
    band_rsp.data[31:0] = response_mark;
    band_rsp.last       = row_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      beat        <= '0;
    end else begin
      if (request_taken) begin
        queue_tag[queue_tail].prior <= band_req.prior;
        queue_tag[queue_tail].level <= band_req.level;
        queue_tag[queue_tail].row   <= band_req.row;
        queue_beats[queue_tail]     <= BEATS_W'(((32'(band_req.bytes) + 63) >> 6) << 2);
        queue_stale[queue_tail]     <= halted;
        queue_epoch[queue_tail]     <= epoch;
        queue_tail                  <= queue_tail + 1'b1;
      end
      if (beat_taken) begin
        beat <= row_last ? '0 : beat + 1'b1;
        if (row_last) begin
          queue_head <= queue_head + 1'b1;
        end
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(request_taken)
          - (QUEUE_W + 1)'(beat_taken && row_last);
    end
  end

  dof_band u_band (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (front),
      .frame_done        (frame_done),
      .frame_aborted     (frame_done && halted),
      .frame_abort       (halted),
      .frame_drop        (frame_drop),
      .axi_drained       (drained),
      .front_rows_valid  (1'b0),
      .front_rows        (cfg.height),
      .j_release_ptr     (j_release_ptr),
      .j_resident_ptr    (j_resident_ptr),
      .j_base_slot       (j_base_slot),
      .received_frame    (received_frame),
      .received_rows     (received_rows),
      .pyr_start         (1'b0),
      .pyr_frame         ('0),
      .pyr_done_valid    (1'b0),
      .pyr_done          ('0),
      .pyr_done_frame    ('0),
      .band_req_valid    (band_req_valid),
      .band_req_ready    (band_req_ready),
      .band_req          (band_req),
      .band_rsp_valid    (band_rsp_valid),
      .band_rsp_ready    (band_rsp_ready),
      .band_rsp          (band_rsp),
      .band_rsp_tag      (band_rsp_tag),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .j_window_valid    (1'b0),
      .j_window_req      ('0),
      .j_window_rsp_valid(j_window_rsp_valid),
      .j_window_rsp      (j_window_rsp)
  );

  // prior_buffer is sampled with prior_start
  logic held_buffer;

  always_ff @(posedge clk) begin
    if (prior_start) begin
      held_buffer <= prior_buffer;
    end
  end

  // The row offset is summed one pitch per request, because a multiply
  // would dominate the solver's work.
  logic [AXI_ADDR_W-1:0] row_offset;
  logic [AXI_ADDR_W-1:0] row_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_offset <= '0;
    end else if (abort || prior_start) begin
      row_offset <= '0;
    end else if (band_req_valid && band_req_ready && band_req.prior) begin
      row_offset <= row_offset + AXI_ADDR_W'(cfg.prior_pitch);
    end
  end

  assign row_addr = cfg.pyr_base[held_buffer] + AXI_ADDR_W'(cfg.prior_offset) + row_offset;

  // every beat on the prior port was read for the frame that owns the map
  p_prior_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_beat_valid || reading && !halted && !beat_mark.stale && beat_mark.epoch == epoch);

  // rows in order from row 0, each beat once, the last flag on the last one
  p_prior_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_beat_valid || count_t'(beat_mark.row) == rows_received
      && BEATS_W'(beat_mark.beat) == beat_index);
  p_prior_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_beat_valid || prior_beat.last == (beat_index == row_beats - 1'b1));
  p_prior_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_beat_valid || rows_received < coarsest_height);

  // reads only for the map, at its address, at most PRIOR_STORE_ROWS ahead
  p_no_j_read :
  assert property (@(posedge clk) disable iff (!rst_n) !band_req_valid || band_req.prior);
  p_prior_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !band_req_valid || halted || reading && count_t'(band_req.row) == rows_requested
      && rows_requested < coarsest_height && band_req.bytes == row_bytes
      && band_req.addr == row_addr);
  p_prior_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !band_req_valid || halted || rows_requested < rows_released + count_t'(PRIOR_STORE_ROWS));

  // reach: a row of a second map after an abort, and a beat after a drop
  logic second_map;
  logic after_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_map <= 1'b0;
      after_drop <= 1'b0;
    end else begin
      if (prior_start && epoch != '0) begin
        second_map <= 1'b1;
      end
      if (frame_drop && reading) begin
        after_drop <= 1'b1;
      end
    end
  end

  c_prior_row :
  cover property (@(posedge clk) disable iff (!rst_n) prior_beat_valid && prior_beat.last);
  c_second_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      second_map && prior_beat_valid && prior_beat.last);
  c_after_drop :
  cover property (@(posedge clk) disable iff (!rst_n) after_drop && prior_beat_valid);
  c_stale_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_taken && (queue_stale[queue_head] || queue_epoch[queue_head] != epoch));

endmodule
