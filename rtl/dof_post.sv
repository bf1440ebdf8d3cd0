module dof_post
  import dof_pkg::*;
#(
    parameter type result_t = dof_result_t,
    parameter type row_write_t = dof_row_write_t,
    parameter type beat_t = dof_beat_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // only the geometry, median and flow buffer fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         frame_abort,
    input  logic                         frame_written,
    input  logic                         frame_buffer,
    input  logic                         result_valid,
    input  result_t                      result,
    output logic                         flow_credit,
    input  logic                         prior_result_valid,
    input  result_t                      prior_result,
    output logic                         prior_credit,
    output logic                         flow_req_valid,
    input  logic                         flow_req_ready,
    output row_write_t                   flow_req,
    output logic                         flow_beat_valid,
    input  logic                         flow_beat_ready,
    output beat_t                        flow_beat,
    output logic                         stats_done,
    output logic       [     31:0]       stats_count,
    output logic       [TILES-1:0][31:0] stats_tiles
);

  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam int unsigned LANE_W = $clog2(BEAT_WORDS);
  localparam int unsigned ROW_BEATS = (MAX_WIDTH + BEAT_WORDS - 1) / BEAT_WORDS;
  localparam int unsigned BEAT_IDX_W = $clog2(ROW_BEATS + 1);
  localparam int unsigned WORDS = POST_ROW_BUFFERS * ROW_BEATS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned BUFFER_W = $clog2(POST_ROW_BUFFERS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;

  // rounded output flow, 1/32 px, motion from the previous frame
  function automatic logic signed [OUT_X_W-1:0] round_x(logic signed [FLOW_X_W-1:0] flow);
    logic signed [FLOW_X_W+1:0] negated;
    negated = -(FLOW_X_W + 2)'(flow) + 1'b1;
    return OUT_X_W'(negated >>> 1);
  endfunction

  function automatic logic signed [OUT_Y_W-1:0] round_y(logic signed [FLOW_Y_W-1:0] flow);
    logic signed [FLOW_Y_W+1:0] negated;
    negated = -(FLOW_Y_W + 2)'(flow) + 1'b1;
    return OUT_Y_W'(negated >>> 1);
  endfunction

  function automatic addr_t buffer_base(logic [BUFFER_W-1:0] buffer);
    addr_t base;
    base = '0;
    for (int unsigned index = 0; index < POST_ROW_BUFFERS; index++) begin
      if (buffer == BUFFER_W'(index)) base = ADDR_W'(index * ROW_BEATS);
    end
    return base;
  endfunction

  // packing
  logic      packed_valid;
  dof_word_t packed_word;
  logic      packed_line_end;
  logic      packed_frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packed_valid     <= 1'b0;
      packed_word      <= '0;
      packed_line_end  <= 1'b0;
      packed_frame_end <= 1'b0;
    end else begin
      packed_valid <= result_valid;
      if (result_valid) begin
        packed_word.x    <= round_x(result.flow.x);
        packed_word.y    <= round_y(result.flow.y);
        packed_word.conf <= result.valid ? result.conf : '0;
        packed_line_end  <= result.line_end;
        packed_frame_end <= result.frame_end;
      end
    end
  end

  // Words go to the median or around it. The two paths never hold words at
  // once because the configuration changes only between frames.
  logic      bypass_valid;
  dof_word_t bypass_word;
  logic      bypass_line_end;
  logic      bypass_frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid     <= 1'b0;
      bypass_word      <= '0;
      bypass_line_end  <= 1'b0;
      bypass_frame_end <= 1'b0;
    end else begin
      bypass_valid     <= packed_valid && !cfg.median_en;
      bypass_word      <= packed_word;
      bypass_line_end  <= packed_line_end;
      bypass_frame_end <= packed_frame_end;
    end
  end

  // An abort stops the last-row sweep and drops the partial row, the held
  // rows and the queued flow rows once the words ahead of them have drained.
  // It is held until then because frame_abort can be a single cycle.
  logic aborting;
  logic abort_held;
  logic held_back;
  logic discard;
  logic median_busy;
  logic row_free;
  logic row_push;
  logic [$clog2(POST_ROW_BUFFERS + 1)-1:0] row_count;
  logic prior_busy;

  assign aborting = frame_abort || abort_held;
  assign discard = aborting && !result_valid && !packed_valid && !bypass_valid && !median_busy
      && !row_push && !prior_result_valid && !prior_busy;
  assign row_free = 32'(row_count) < POST_ROW_BUFFERS && !row_push;

  // frame_written comes from a register, one cycle behind the abort, so the
  // statistics are flushed from the cycle after the abort
  logic abort_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_held <= 1'b0;
      abort_late <= 1'b0;
    end else begin
      abort_held <= aborting && !discard;
      abort_late <= frame_abort;
    end
  end

  // The master drops requests and beats only while it is halted, and the halt
  // can end before the words ahead of the abort have drained. Rows of the
  // aborted frame are therefore kept from the master from the cycle after the
  // abort until they are dropped. The abort cycle itself is left open, so that
  // no path runs from frame_abort to the master, and the halted master drops
  // what it takes then.
  assign held_back = abort_held;

  logic      filtered_valid;
  dof_word_t filtered_word;
  logic      filtered_line_end;
  logic      filtered_frame_end;
  logic      filtered_credit;
  logic      first_row_done;

  dof_post_median u_median (
      .clk           (clk),
      .rst_n         (rst_n),
      .width         (cfg.width),
      .abort         (aborting),
      .discard       (discard),
      .row_free      (row_free),
      .in_valid      (packed_valid && cfg.median_en),
      .in_word       (packed_word),
      .in_line_end   (packed_line_end),
      .in_frame_end  (packed_frame_end),
      .out_valid     (filtered_valid),
      .out_word      (filtered_word),
      .out_line_end  (filtered_line_end),
      .out_frame_end (filtered_frame_end),
      .out_credit    (filtered_credit),
      .first_row_done(first_row_done),
      .busy          (median_busy)
  );

  logic      median_valid;
  dof_word_t median_word;
  logic      median_line_end;
  logic      median_frame_end;
  logic      median_credit;

  assign median_valid     = filtered_valid || bypass_valid;
  assign median_word      = filtered_valid ? filtered_word : bypass_word;
  assign median_line_end  = filtered_valid ? filtered_line_end : bypass_line_end;
  assign median_frame_end = filtered_valid ? filtered_frame_end : bypass_frame_end;
  assign median_credit    = !filtered_valid || filtered_credit;

  // statistics, handed over with the frame end
  dof_post_stats u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .width     (cfg.width),
      .height    (cfg.height),
      .flush     ((abort_late || abort_held) && !frame_written),
      .word_valid(median_valid),
      .word      (median_word),
      .line_end  (median_line_end),
      .frame_end (median_frame_end),
      .done      (stats_done),
      .count     (stats_count),
      .tiles     (stats_tiles)
  );

  // row assembly into the row buffers
  typedef struct packed {
    logic [BUFFER_W-1:0]   buffer;
    logic [BEAT_IDX_W-1:0] beats;
    logic                  credit;
    row_write_t            request;
  } row_t;

  logic  [BEAT_WORDS-1:0][31:0] assembly;
  logic  [    LANE_W-1:0]       lane;
  logic  [BEAT_IDX_W-1:0]       beat_index;
  logic  [  BUFFER_W-1:0]       fill_buffer;
  logic  [       Y_W-1:0]       fill_row;
  logic  [AXI_ADDR_W-1:0]       row_address;
  logic                         beat_write;
  addr_t                        beat_address;
  row_t                         row_in;
  logic                         row_in_ready;

  // The row address is kept in two halves, and the upper half takes the carry
  // of the lower one a cycle later, so that no cycle holds the whole add.
  localparam int unsigned LOW_ADDR_W = AXI_ADDR_W / 2;
  localparam int unsigned HIGH_ADDR_W = AXI_ADDR_W - LOW_ADDR_W;

  logic                   first_row;
  logic [ LOW_ADDR_W-1:0] fill_low;
  logic [HIGH_ADDR_W-1:0] fill_high;
  logic                   fill_carry;
  logic [HIGH_ADDR_W-1:0] fill_high_now;
  logic [   LOW_ADDR_W:0] low_sum;

  assign fill_high_now = fill_high + HIGH_ADDR_W'(fill_carry);
  assign row_address = first_row ? cfg.flow_base : {fill_high_now, fill_low};
  assign low_sum = {1'b0, row_address[LOW_ADDR_W-1:0]} + (LOW_ADDR_W + 1)'(cfg.flow_pitch);

  always_ff @(posedge clk) begin
    if (median_valid) begin
      assembly[lane] <= median_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane         <= '0;
      beat_index   <= '0;
      fill_buffer  <= '0;
      fill_row     <= '0;
      first_row    <= 1'b1;
      fill_low     <= '0;
      fill_high    <= '0;
      fill_carry   <= 1'b0;
      beat_write   <= 1'b0;
      beat_address <= '0;
      row_push     <= 1'b0;
      row_in       <= '0;
    end else begin
      beat_write <= median_valid && (lane == LANE_W'(BEAT_WORDS - 1) || median_line_end);
      row_push   <= median_valid && median_line_end;
      fill_high  <= fill_high_now;
      fill_carry <= 1'b0;
      if (discard) begin
        lane       <= '0;
        beat_index <= '0;
        fill_row   <= '0;
        first_row  <= 1'b1;
        beat_write <= 1'b0;
        row_push   <= 1'b0;
      end else if (median_valid) begin
        beat_address <= buffer_base(fill_buffer) + addr_t'(beat_index);
        if (median_line_end) begin
          lane <= '0;
          beat_index <= '0;
          fill_buffer <= (fill_buffer == BUFFER_W'(POST_ROW_BUFFERS - 1)) ? '0 : fill_buffer + 1'b1;
          fill_row <= median_frame_end ? '0 : fill_row + 1'b1;
          first_row <= median_frame_end;
          fill_low <= low_sum[LOW_ADDR_W-1:0];
          fill_high <= row_address[AXI_ADDR_W-1:LOW_ADDR_W];
          fill_carry <= low_sum[LOW_ADDR_W];
          row_in.buffer <= fill_buffer;
          row_in.beats <= beat_index + 1'b1;
          row_in.credit <= median_credit;
          row_in.request.addr <= row_address;
          row_in.request.bytes <= ROW_BYTES_W'({cfg.width, 2'b00});
          row_in.request.prior <= 1'b0;
          row_in.request.level <= '0;
          row_in.request.row <= fill_row;
        end else begin
          lane <= lane + 1'b1;
          if (lane == LANE_W'(BEAT_WORDS - 1)) begin
            beat_index <= beat_index + 1'b1;
          end
        end
      end
    end
  end

  // completed rows waiting for the write client
  logic row_valid;
  row_t row_head;
  logic row_pop;

  dof_fifo_flop #(
      .DEPTH    (POST_ROW_BUFFERS),
      .payload_t(row_t)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (row_push),
      .in_ready (row_in_ready),
      .in_data  (row_in),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (row_count)
  );

  // prior map rows
  localparam int unsigned PRIOR_IDX_W = $clog2(PRIOR_BEATS + 1);
  localparam int unsigned PRIOR_COUNT_W = $clog2(PRIOR_ROW_BUFFERS + 1);

  logic                           prior_row_valid;
  logic                           prior_pop;
  row_write_t                     prior_request;
  logic       [  PRIOR_IDX_W-1:0] prior_beats;
  logic       [PRIOR_COUNT_W-1:0] prior_count;
  logic                           prior_write_busy;
  logic                           prior_read;
  logic       [   AXI_DATA_W-1:0] prior_rdata;
  logic       [   BEAT_IDX_W-1:0] read_index;

  dof_post_prior #(
      .result_t   (result_t),
      .row_write_t(row_write_t)
  ) u_prior (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .frame_buffer(frame_buffer),
      .discard     (discard),
      .in_valid    (prior_result_valid),
      .in_result   (prior_result),
      .busy        (prior_busy),
      .row_valid   (prior_row_valid),
      .row_pop     (prior_pop),
      .row_request (prior_request),
      .row_beats   (prior_beats),
      .row_count   (prior_count),
      .write_busy  (prior_write_busy),
      .read_enable (prior_read),
      .read_index  (PRIOR_IDX_W'(read_index)),
      .read_data   (prior_rdata)
  );

  // Flow and prior rows share the write port a whole row at a time. After a
  // row of one kind a waiting row of the other kind goes first, and a request
  // once offered keeps its kind until it is taken.
  logic                  requested;
  logic                  offer_held;
  logic                  serving_prior;
  logic                  prior_turn;
  logic                  select_prior;
  logic                  head_valid;
  logic [BEAT_IDX_W-1:0] head_beats;
  logic                  head_write_busy;

  assign select_prior = (requested || offer_held) ? serving_prior :
      prior_row_valid && (!row_valid || prior_turn);
  assign head_valid = select_prior ? prior_row_valid : row_valid;
  assign head_beats = select_prior ? BEAT_IDX_W'(prior_beats) : row_head.beats;
  assign head_write_busy = select_prior ? prior_write_busy : beat_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held    <= 1'b0;
      serving_prior <= 1'b0;
      prior_turn    <= 1'b0;
    end else begin
      offer_held    <= flow_req_valid && !flow_req_ready && !discard;
      serving_prior <= select_prior && !discard;
      if (flow_req_valid && flow_req_ready) begin
        prior_turn <= !select_prior;
      end
    end
  end

  // row request, then its beats
  logic                   read_issue;
  logic                   read_returned;
  logic                   read_prior;
  logic                   read_last;
  logic                   returned_last;
  logic [ AXI_DATA_W-1:0] ram_rdata;
  logic                   out_in_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   last_beat_sent;
  logic                   beats_valid;

  assign flow_req_valid = head_valid && !requested && !held_back;
  assign flow_req = select_prior ? prior_request : row_head.request;
  assign read_last = read_index + 1'b1 == head_beats;
  assign read_issue     = head_valid && requested && read_index != head_beats && !head_write_busy &&
      !aborting && 32'(out_count) + 32'(read_returned) < OUT_DEPTH;
  assign prior_read = read_issue && select_prior;
  assign last_beat_sent = flow_beat_valid && flow_beat_ready && flow_beat.last;
  assign row_pop = last_beat_sent && !select_prior;
  assign prior_pop = last_beat_sent && select_prior;

  // A median frame returns the credit of its first row when that row enters
  // the median rows, and none for its last row, which comes from the sweep.
  // Queued rows that an abort drops return their credits as if written.
  localparam int unsigned QUEUED_W = $clog2(POST_ROW_BUFFERS + 1);
  localparam int unsigned OWED_W = $clog2(POST_ROW_BUFFERS + 3);

  logic                row_credit;
  logic [QUEUED_W-1:0] queued_credits;
  logic [QUEUED_W-1:0] dropped_credits;
  logic [  OWED_W-1:0] credits_due;
  logic [  OWED_W-1:0] credits_owed;

  assign row_credit = row_pop && row_head.credit;
  assign dropped_credits = discard ? queued_credits - QUEUED_W'(row_credit) : '0;
  assign credits_due = credits_owed + OWED_W'(row_credit) + OWED_W'(first_row_done)
      + OWED_W'(dropped_credits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_credits <= '0;
    end else if (discard) begin
      queued_credits <= '0;
    end else begin
      queued_credits <= queued_credits + QUEUED_W'(row_push && row_in.credit)
          - QUEUED_W'(row_credit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested     <= 1'b0;
      read_index    <= '0;
      read_returned <= 1'b0;
      read_prior    <= 1'b0;
      returned_last <= 1'b0;
      flow_credit   <= 1'b0;
      credits_owed  <= '0;
    end else begin
      read_returned <= read_issue;
      read_prior    <= prior_read;
      returned_last <= read_issue && read_last;
      flow_credit   <= credits_due != '0;
      credits_owed  <= credits_due - OWED_W'(credits_due != '0);
      if (flow_req_valid && flow_req_ready) begin
        requested <= 1'b1;
      end
      if (read_issue) begin
        read_index <= read_index + 1'b1;
      end
      if (last_beat_sent || discard) begin
        requested  <= 1'b0;
        read_index <= '0;
      end
    end
  end

  dof_ram #(
      .WORDS(WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_buffers (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(beat_write || read_issue && !select_prior),
      .write (beat_write),
      .addr  (beat_write ? beat_address : buffer_base(row_head.buffer) + addr_t'(read_index)),
      .wdata (assembly),
      .rdata (ram_rdata)
  );

  beat_t beat_in;

  always_comb begin
    beat_in      = '0;
    beat_in.data = read_prior ? prior_rdata : ram_rdata;
    beat_in.last = returned_last;
  end

  dof_fifo_flop #(
      .DEPTH    (OUT_DEPTH),
      .payload_t(beat_t)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (read_returned),
      .in_ready (out_in_ready),
      .in_data  (beat_in),
      .out_valid(beats_valid),
      .out_ready(flow_beat_ready && !held_back),
      .out_data (flow_beat),
      .count    (out_count)
  );

  assign flow_beat_valid = beats_valid && !held_back;

  // Every prior row holds a credit, returned when its last beat is taken or
  // when an abort drops it. At most one credit leaves per cycle.
  localparam int unsigned PRIOR_OWED_W = $clog2(PRIOR_ROW_BUFFERS + 1);

  logic [PRIOR_OWED_W-1:0] prior_owed;
  logic [PRIOR_OWED_W-1:0] prior_due;

  assign prior_due = prior_owed + (discard ? PRIOR_OWED_W'(prior_count) : PRIOR_OWED_W'(prior_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_credit <= 1'b0;
      prior_owed   <= '0;
    end else begin
      prior_credit <= prior_due != '0;
      prior_owed   <= prior_due - PRIOR_OWED_W'(prior_due != '0);
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_pitch_in_low_half : assert (PITCH_W <= LOW_ADDR_W);
  end

  a_first_row_flag :
  assert property (@(posedge clk) disable iff (!rst_n) first_row == (fill_row == '0));

  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_in_ready);

  a_rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(row_count) <= POST_ROW_BUFFERS);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_returned |-> out_in_ready);

  a_result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) beat_write |-> !median_valid);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_req_valid && !flow_req_ready |=> flow_req_valid && $stable(
      flow_req
  ));

  a_beats_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) flow_beat_valid |-> requested);

  a_row_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      median_valid |-> BEAT_IDX_W'(beat_index) < BEAT_IDX_W'(ROW_BEATS));

  a_credit_for_row :
  assert property (@(posedge clk) disable iff (!rst_n) flow_credit |-> $past(credits_due != '0));

  a_credits_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_owed) <= POST_ROW_BUFFERS + 1);

  a_queued_credits :
  assert property (@(posedge clk) disable iff (!rst_n) queued_credits <= row_count);

  // nothing of an aborted frame is left for the next one
  a_abort_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |=> row_count == '0 && out_count == '0 && !read_returned && !requested
      && read_index == '0 && queued_credits == '0)
  else $error("flow row of an aborted frame left after the discard");

  a_held_back_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_back |-> !flow_req_valid && !flow_beat_valid)
  else $error("flow row offered to the master after its halt");

  a_abort_drains :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |-> ##[0:16] discard);

  // prior rows and their credits
  logic [PRIOR_OWED_W:0] prior_held;
  logic [       Y_W-1:0] prior_next_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_held     <= '0;
      prior_next_row <= '0;
    end else begin
      prior_held <= prior_held + (PRIOR_OWED_W + 1)'(u_prior.row_push)
          - (PRIOR_OWED_W + 1)'(prior_credit);
      if (discard) begin
        prior_next_row <= '0;
      end else if (flow_req_valid && flow_req_ready && select_prior) begin
        prior_next_row <= flow_req.row + 1'b1;
      end
    end
  end

  a_prior_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prior_held) == 32'(prior_count) + 32'(prior_owed) + 32'(prior_credit))
  else
    $error(
        "%0d prior rows held, %0d queued and %0d credits owed",
        prior_held,
        prior_count,
        32'(prior_owed) + 32'(prior_credit)
    );

  a_prior_rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(prior_held) <= PRIOR_ROW_BUFFERS)
  else $error("more prior rows held than prior row buffers");

  a_prior_credit_for_row :
  assert property (@(posedge clk) disable iff (!rst_n) prior_credit |-> $past(prior_due != '0));

  a_prior_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_req_valid && select_prior |-> flow_req.row == '0 || flow_req.row == prior_next_row)
  else $error("prior row %0d requested after row %0d", flow_req.row, prior_next_row - 1'b1);

  a_row_kind_held :
  assert property (@(posedge clk) disable iff (!rst_n) offer_held || requested && $past(
      requested
  ) |-> $stable(
      select_prior
  ));

  a_request_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_req_valid |-> flow_req.prior == select_prior && flow_req.level == '0);

  // The expected addresses are products, which only simulation can afford.
  a_prior_request_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_req_valid && flow_req.prior |->
      flow_req.addr == AXI_ADDR_W'(64'(cfg.pyr_base[frame_buffer]) + 64'(cfg.prior_offset)
      + 64'(flow_req.row) * 64'(cfg.prior_pitch))
      && 32'(flow_req.bytes) == 4 * level_size(
      32'(cfg.width), 32'(cfg.levels) - 1
  ))
  else $error("prior row %0d at %h, %0d bytes", flow_req.row, flow_req.addr, flow_req.bytes);

  a_flow_request_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_req_valid && !flow_req.prior |->
      flow_req.addr == AXI_ADDR_W'(64'(cfg.flow_base) + 64'(flow_req.row) * 64'(cfg.flow_pitch))
      && 32'(flow_req.bytes) == 4 * 32'(cfg.width))
  else $error("flow row %0d at %h, %0d bytes", flow_req.row, flow_req.addr, flow_req.bytes);

  a_prior_abort_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |=> prior_count == '0 && !serving_prior && !offer_held && !read_prior)
  else $error("prior row of an aborted frame left after the discard");
`endif

endmodule
