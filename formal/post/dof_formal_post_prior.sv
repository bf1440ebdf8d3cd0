module dof_formal_post_prior
  import dof_pkg::*;
#(
    parameter  int unsigned READY      = 0,
    parameter  int unsigned ABORTS     = 0,
    parameter  int unsigned DATA       = 0,
    parameter  int unsigned WRITE_WAIT = 12,
    localparam int unsigned WAIT_W     = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input dof_cfg_t              cfg,
    input logic                  frame_abort,
    input logic                  frame_end,
    input logic                  frame_buffer,
    input logic                  result_offered,
    input dof_result_t           result_payload,
    input logic                  prior_offered,
    input dof_result_t           prior_payload,
    input logic                  flow_req_ready,
    input logic                  flow_beat_ready,
    input logic        [Y_W-1:0] watch_row,
    input logic        [X_W-1:0] watch_column
);

  localparam int unsigned COUNT_W = HEIGHT_W + 1;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned BEATS_W = ROW_BYTES_W;

  typedef logic [COUNT_W-1:0] count_t;

  logic                             flow_credit;
  logic                             prior_credit;
  logic                             flow_req_valid;
  dof_row_write_t                   flow_req;
  logic                             flow_beat_valid;
  dof_beat_t                        flow_beat;
  logic                             stats_done;
  logic           [     31:0]       stats_count;
  logic           [TILES-1:0][31:0] stats_tiles;
  logic                             result_valid;
  dof_result_t                      result;
  logic                             prior_result_valid;
  dof_result_t                      prior_result;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                             started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // geometry
  logic   [LEVEL_W-1:0] coarsest;
  logic   [WIDTH_W-1:0] coarsest_width;
  count_t               coarsest_height;

  assign coarsest        = LEVEL_W'(cfg.levels - 1'b1);
  assign coarsest_width  = WIDTH_W'(level_size(32'(cfg.width), 32'(coarsest)));
  assign coarsest_height = COUNT_W'(level_size(32'(cfg.height), 32'(coarsest)));

  // Sched sends both streams in raster order and starts a row only into a
  // free buffer of its kind. Sched itself gets back the buffer of a row cut
  // by an abort. The frame ends once post has passed every row on, or some
  // cycles after an abort.
  logic     [X_W-1:0] flow_x;
  count_t             flow_y;
  count_t             flow_rows;
  count_t             flow_credits;
  logic     [X_W-1:0] prior_x;
  count_t             prior_y;
  count_t             prior_rows;
  count_t             prior_credits;
  logic               aborted;
  logic     [    4:0] abort_age;
  logic               held_buffer;
  dof_cfg_t           held_cfg;

  always_comb begin
    result = result_payload;
    result.line_end = WIDTH_W'(flow_x) == cfg.width - 1'b1;
    result.frame_end = result.line_end && flow_y == COUNT_W'(cfg.height) - 1'b1;
    result_valid     = result_offered && !aborted && flow_y < COUNT_W'(cfg.height)
        && (flow_x != '0 || count_t'(flow_rows - flow_credits) < count_t'(POST_ROW_BUFFERS));

    prior_result = prior_payload;
    prior_result.line_end = WIDTH_W'(prior_x) == coarsest_width - 1'b1;
    prior_result.frame_end = prior_result.line_end && prior_y == coarsest_height - 1'b1;
    prior_result_valid     = prior_offered && !aborted && prior_y < coarsest_height
        && (prior_x != '0 || count_t'(prior_rows - prior_credits) < count_t'(PRIOR_ROW_BUFFERS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_x        <= '0;
      flow_y        <= '0;
      flow_rows     <= '0;
      flow_credits  <= '0;
      prior_x       <= '0;
      prior_y       <= '0;
      prior_rows    <= '0;
      prior_credits <= '0;
      aborted       <= 1'b0;
      abort_age     <= '0;
    end else begin
      if (aborted && abort_age != '1) begin
        abort_age <= abort_age + 1'b1;
      end
      if (result_valid) begin
        flow_x <= result.line_end ? '0 : flow_x + 1'b1;
        if (result.line_end) begin
          flow_y <= flow_y + 1'b1;
        end
        if (result.line_end) begin
          flow_rows <= flow_rows + 1'b1;
        end
      end
      if (prior_result_valid) begin
        prior_x <= prior_result.line_end ? '0 : prior_x + 1'b1;
        if (prior_result.line_end) begin
          prior_y <= prior_y + 1'b1;
        end
        if (prior_result.line_end) begin
          prior_rows <= prior_rows + 1'b1;
        end
      end
      if (flow_credit) begin
        flow_credits <= flow_credits + 1'b1;
      end
      if (prior_credit) begin
        prior_credits <= prior_credits + 1'b1;
      end
      if (frame_abort) begin
        aborted <= 1'b1;
      end
      if (frame_end) begin
        flow_x    <= '0;
        flow_y    <= '0;
        prior_x   <= '0;
        prior_y   <= '0;
        aborted   <= 1'b0;
        abort_age <= '0;
      end
    end
  end

  logic frame_finished;

  assign frame_finished = flow_y == COUNT_W'(cfg.height) && prior_y == coarsest_height
      && flow_credits == flow_rows && prior_credits == prior_rows;

  logic ended;
  logic [Y_W-1:0] held_row;
  logic [X_W-1:0] held_column;

  always_ff @(posedge clk) begin
    held_cfg    <= cfg;
    held_buffer <= frame_buffer;
    ended       <= frame_end;
    held_row    <= watch_row;
    held_column <= watch_column;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg);
      assume (frame_buffer == held_buffer || ended);
    end
    assume (cfg.width == WIDTH_W'(16) && cfg.height == HEIGHT_W'(8));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    assume (cfg.prior_enable && !cfg.median_en);
    assume (32'(coarsest_width) <= PRIOR_MAX_WIDTH);
    assume (32'(cfg.prior_pitch) >= 4 * 32'(coarsest_width));
    assume (32'(cfg.flow_pitch) >= 4 * 32'(cfg.width));
    assume (!frame_end || aborted && abort_age > 5'd20 && !frame_abort || frame_finished);
    if (ABORTS == 0) begin
      assume (!frame_abort);
    end
    if (READY != 0) begin
      assume (flow_req_ready && flow_beat_ready);
    end
    assume (32'(watch_row) < 32'(coarsest_height) && 32'(watch_column) < 32'(coarsest_width));
    if (started) begin
      assume (watch_row == held_row && watch_column == held_column);
    end
  end

  dof_post u_post (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_abort       (frame_abort),
      .frame_written     (frame_end && !aborted),
      .frame_buffer      (frame_buffer),
      .result_valid      (result_valid),
      .result            (result),
      .flow_credit       (flow_credit),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .prior_credit      (prior_credit),
      .flow_req_valid    (flow_req_valid),
      .flow_req_ready    (flow_req_ready),
      .flow_req          (flow_req),
      .flow_beat_valid   (flow_beat_valid),
      .flow_beat_ready   (flow_beat_ready),
      .flow_beat         (flow_beat),
      .stats_done        (stats_done),
      .stats_count       (stats_count),
      .stats_tiles       (stats_tiles)
  );

  // rows requested, and the beats of each in request order
  logic   [  QUEUE-1:0]              queue_prior;
  logic   [  QUEUE-1:0][    Y_W-1:0] queue_row;
  logic   [  QUEUE-1:0][BEATS_W-1:0] queue_beats;
  logic   [QUEUE_W-1:0]              queue_head;
  logic   [QUEUE_W-1:0]              queue_tail;
  logic   [  QUEUE_W:0]              queue_count;
  logic   [BEATS_W-1:0]              beat;
  logic                              request_taken;
  logic                              beat_taken;
  logic                              row_last;
  count_t                            prior_requested;
  count_t                            prior_written;

  assign request_taken = flow_req_valid && flow_req_ready;
  assign beat_taken    = flow_beat_valid && flow_beat_ready;
  assign row_last      = beat == queue_beats[queue_head] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head      <= '0;
      queue_tail      <= '0;
      queue_count     <= '0;
      beat            <= '0;
      prior_requested <= '0;
      prior_written   <= '0;
    end else begin
      if (request_taken) begin
        queue_prior[queue_tail] <= flow_req.prior;
        queue_row[queue_tail]   <= flow_req.row;
        queue_beats[queue_tail] <= BEATS_W'((32'(flow_req.bytes) + 15) / 16);
        queue_tail              <= queue_tail + 1'b1;
        if (flow_req.prior) begin
          prior_requested <= prior_requested + 1'b1;
        end
      end
      if (beat_taken) begin
        beat <= row_last ? '0 : beat + 1'b1;
        if (row_last) begin
          queue_head <= queue_head + 1'b1;
          if (queue_prior[queue_head]) begin
            prior_written <= prior_written + 1'b1;
          end
        end
      end
      queue_count <= queue_count + (QUEUE_W + 1)'(request_taken)
          - (QUEUE_W + 1)'(beat_taken && row_last);
      if (frame_end) begin
        prior_requested <= '0;
      end
    end
  end

  // The row offset is summed one pitch per request, because a multiply
  // would dominate the solver's work.
  logic [AXI_ADDR_W-1:0] row_offset;
  logic [AXI_ADDR_W-1:0] prior_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_offset <= '0;
    end else if (frame_end) begin
      row_offset <= '0;
    end else if (request_taken && flow_req.prior) begin
      row_offset <= row_offset + AXI_ADDR_W'(cfg.prior_pitch);
    end
  end

  assign prior_addr = cfg.pyr_base[frame_buffer] + AXI_ADDR_W'(cfg.prior_offset) + row_offset;

  // every prior row is written once, in order, at its place in the map
  p_prior_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flow_req_valid || !flow_req.prior || aborted || frame_abort
      || count_t'(flow_req.row) == prior_requested && prior_requested < prior_y + count_t'(prior_x != '0)
      && flow_req.level == '0 && 32'(flow_req.bytes) == 4 * 32'(coarsest_width)
      && flow_req.addr == prior_addr);

  // the buffer of a prior row is freed once its last beat is accepted
  p_prior_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_credit || aborted || frame_abort || prior_credits < prior_written
      + count_t'(beat_taken && row_last && queue_prior[queue_head]));
  p_credit_for_row :
  assert property (@(posedge clk) disable iff (!rst_n) !prior_credit || prior_credits < prior_rows);
  p_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flow_beat_valid || queue_count == '0 || flow_beat.last == row_last);
  p_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_taken || queue_count != '0);

  // the watched word of the map, as the prior word of its result
  logic [PRIOR_WORD_W-1:0] watch_word;
  logic                    watch_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held <= 1'b0;
    end else begin
      if (prior_result_valid && count_t'(watch_row) == prior_y && watch_column == prior_x) begin
        watch_held <= 1'b1;
        watch_word <= prior_result.valid ? {PRIOR_COMP_W'(prior_result.flow.y),
            PRIOR_COMP_W'(prior_result.flow.x)} : '0;
      end
      if (frame_end) begin
        watch_held <= 1'b0;
      end
    end
  end

  logic watch_beat;

  assign watch_beat = beat_taken && queue_count != '0 && queue_prior[queue_head]
      && queue_row[queue_head] == watch_row && 32'(beat) == 32'(watch_column) / PRIOR_BEAT_WORDS;

  // the data properties only in their own tasks, where the row buffers stay
  // in the model
  if (DATA != 0) begin : g_data
    p_prior_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        !watch_beat || aborted || frame_abort || watch_held
        && flow_beat.data[PRIOR_WORD_W*(watch_column%PRIOR_BEAT_WORDS)+:PRIOR_WORD_W] == watch_word);
  end

  // With the memory always ready and no abort, every prior row is written
  // and its buffer freed within WRITE_WAIT cycles of its last word, whatever
  // the frame events and flow rows around it.
  logic [WAIT_W-1:0] credit_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wait <= '0;
    end else if (prior_credit || prior_rows == prior_credits) begin
      credit_wait <= '0;
    end else begin
      credit_wait <= credit_wait + 1'b1;
    end
  end

  if (READY != 0 && ABORTS == 0) begin : g_wait
    p_write_wait :
    assert property (@(posedge clk) disable iff (!rst_n) credit_wait <= WAIT_W'(WRITE_WAIT));
  end

  // an aborted frame ends with the credit of every whole prior row returned
  if (ABORTS != 0) begin : g_abort
    p_abort_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
        !frame_end || !aborted || prior_credits == prior_rows);
  end

  c_prior_row :
  cover property (@(posedge clk) disable iff (!rst_n) prior_result_valid && prior_result.line_end);
  c_prior_requested :
  cover property (@(posedge clk) disable iff (!rst_n) request_taken && flow_req.prior);
  c_prior_written :
  cover property (@(posedge clk) disable iff (!rst_n) prior_credit);

  // the deeper covers of an abort and of both row kinds, in the abort task
  if (ABORTS != 0) begin : g_abort_reach
    c_abort_returned :
    cover property (@(posedge clk) disable iff (!rst_n)
        frame_end && aborted && prior_rows != '0 && prior_y != coarsest_height);
    c_both_kinds :
    cover property (@(posedge clk) disable iff (!rst_n)
        beat_taken && row_last && queue_prior[queue_head] && flow_credits != '0);
  end

endmodule
