module dof_post_prior
  import dof_pkg::*;
#(
    parameter type result_t = dof_result_t,
    parameter type row_write_t = dof_row_write_t,
    localparam int unsigned BEAT_IDX_W = $clog2(PRIOR_BEATS + 1),
    localparam int unsigned COUNT_W = $clog2(PRIOR_ROW_BUFFERS + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // only the geometry, prior and pyramid base fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        frame_buffer,
    input  logic                        discard,
    input  logic                        in_valid,
    // the confidence of a result is not part of the prior word
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_t                     in_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        busy,
    output logic                        row_valid,
    input  logic                        row_pop,
    output row_write_t                  row_request,
    output logic       [BEAT_IDX_W-1:0] row_beats,
    output logic       [   COUNT_W-1:0] row_count,
    output logic                        write_busy,
    input  logic                        read_enable,
    input  logic       [BEAT_IDX_W-1:0] read_index,
    output logic       [AXI_DATA_W-1:0] read_data
);

  localparam int unsigned LANE_W = $clog2(PRIOR_BEAT_WORDS);
  localparam int unsigned WORDS = PRIOR_ROW_BUFFERS * PRIOR_BEATS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned BUFFER_W = (PRIOR_ROW_BUFFERS > 1) ? $clog2(PRIOR_ROW_BUFFERS) : 1;
  localparam int unsigned LOW_ADDR_W = AXI_ADDR_W / 2;
  localparam int unsigned HIGH_ADDR_W = AXI_ADDR_W - LOW_ADDR_W;

  typedef logic [ADDR_W-1:0] addr_t;

  function automatic addr_t buffer_base(logic [BUFFER_W-1:0] buffer);
    addr_t base;
    base = '0;
    for (int unsigned index = 0; index < PRIOR_ROW_BUFFERS; index++) begin
      if (buffer == BUFFER_W'(index)) base = ADDR_W'(index * PRIOR_BEATS);
    end
    return base;
  endfunction

  function automatic logic [PRIOR_COMP_W-1:0] extend_x(logic signed [FLOW_X_W-1:0] flow);
    return PRIOR_COMP_W'(flow);
  endfunction

  function automatic logic [PRIOR_COMP_W-1:0] extend_y(logic signed [FLOW_Y_W-1:0] flow);
    return PRIOR_COMP_W'(flow);
  endfunction

  // coarsest-level width and the map origin, from the back copy
  logic [   WIDTH_W-1:0] level_mask;
  logic [   LEVEL_W-1:0] top_level;
  logic [   WIDTH_W-1:0] coarse_width;
  logic [LOW_ADDR_W:0]   origin_low;
  logic [HIGH_ADDR_W-1:0] origin_high;
  logic [ AXI_ADDR_W-1:0] selected_base;
  logic [ AXI_ADDR_W-1:0] frame_base;
  logic [ AXI_ADDR_W-1:0] origin;

  assign top_level = LEVEL_W'(cfg.levels - 1'b1);
  assign level_mask = ~({WIDTH_W{1'b1}} << top_level);
  assign selected_base = cfg.pyr_base[frame_buffer];

  // The buffer base is registered before the add, and the 40-bit origin is
  // added in halves with the carry taken into the upper half a cycle later.
  // The back copy is loaded at least a slot before the first coarsest-level
  // result, so the sum has settled by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_width <= '0;
      frame_base   <= '0;
      origin_low   <= '0;
      origin_high  <= '0;
    end else begin
      coarse_width <= WIDTH_W'(({1'b0, cfg.width} + {1'b0, level_mask}) >> top_level);
      frame_base <= selected_base;
      origin_low <= {1'b0, frame_base[LOW_ADDR_W-1:0]} + (LOW_ADDR_W + 1)'(
          cfg.prior_offset[LOW_ADDR_W-1:0]);
      origin_high <= frame_base[AXI_ADDR_W-1:LOW_ADDR_W] + HIGH_ADDR_W'(
          cfg.prior_offset[OFFSET_W-1:LOW_ADDR_W]);
    end
  end

  assign origin = {origin_high + HIGH_ADDR_W'(origin_low[LOW_ADDR_W]), origin_low[LOW_ADDR_W-1:0]};

  // prior word packing
  logic                               packed_valid;
  logic            [PRIOR_WORD_W-1:0] packed_word;
  logic                               packed_line_end;
  logic                               packed_frame_end;
  dof_prior_word_t                    word;

  always_comb begin
    word = '0;
    if (in_result.valid) begin
      word.x = extend_x(in_result.flow.x);
      word.y = extend_y(in_result.flow.y);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packed_valid     <= 1'b0;
      packed_word      <= '0;
      packed_line_end  <= 1'b0;
      packed_frame_end <= 1'b0;
    end else begin
      packed_valid <= in_valid;
      if (in_valid) begin
        packed_word      <= word;
        packed_line_end  <= in_result.line_end;
        packed_frame_end <= in_result.frame_end;
      end
    end
  end

  // row assembly
  typedef struct packed {
    logic [BUFFER_W-1:0]   buffer;
    logic [BEAT_IDX_W-1:0] beats;
    row_write_t            request;
  } row_t;

  logic  [PRIOR_BEAT_WORDS-1:0][PRIOR_WORD_W-1:0] assembly;
  logic  [          LANE_W-1:0]                   lane;
  logic  [      BEAT_IDX_W-1:0]                   beat_index;
  logic  [        BUFFER_W-1:0]                   fill_buffer;
  logic  [             Y_W-1:0]                   fill_row;
  logic                                           first_row;
  logic  [      LOW_ADDR_W-1:0]                   fill_low;
  logic  [     HIGH_ADDR_W-1:0]                   fill_high;
  logic                                           fill_carry;
  logic  [     HIGH_ADDR_W-1:0]                   fill_high_now;
  logic  [        LOW_ADDR_W:0]                   low_sum;
  logic  [      AXI_ADDR_W-1:0]                   row_address;
  logic                                           beat_write;
  addr_t                                          beat_address;
  logic                                           row_push;
  row_t                                           row_in;
  logic                                           row_in_ready;

  assign fill_high_now = fill_high + HIGH_ADDR_W'(fill_carry);
  assign row_address = first_row ? origin : {fill_high_now, fill_low};
  assign low_sum = {1'b0, row_address[LOW_ADDR_W-1:0]} + (LOW_ADDR_W + 1)'(cfg.prior_pitch);

  always_ff @(posedge clk) begin
    if (packed_valid) begin
      assembly[lane] <= packed_word;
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
      beat_write <= packed_valid && (lane == LANE_W'(PRIOR_BEAT_WORDS - 1) || packed_line_end);
      row_push   <= packed_valid && packed_line_end;
      fill_high  <= fill_high_now;
      fill_carry <= 1'b0;
      if (discard) begin
        lane       <= '0;
        beat_index <= '0;
        fill_row   <= '0;
        first_row  <= 1'b1;
        beat_write <= 1'b0;
        row_push   <= 1'b0;
      end else if (packed_valid) begin
        beat_address <= buffer_base(fill_buffer) + addr_t'(beat_index);
        if (packed_line_end) begin
          lane <= '0;
          beat_index <= '0;
          fill_buffer <= (fill_buffer == BUFFER_W'(PRIOR_ROW_BUFFERS - 1)) ? '0 : fill_buffer + 1'b1;
          fill_row <= packed_frame_end ? '0 : fill_row + 1'b1;
          first_row <= packed_frame_end;
          fill_low <= low_sum[LOW_ADDR_W-1:0];
          fill_high <= row_address[AXI_ADDR_W-1:LOW_ADDR_W];
          fill_carry <= low_sum[LOW_ADDR_W];
          row_in.buffer <= fill_buffer;
          row_in.beats <= beat_index + 1'b1;
          row_in.request.addr <= row_address;
          row_in.request.bytes <= ROW_BYTES_W'({coarse_width, 2'b00});
          row_in.request.prior <= 1'b1;
          row_in.request.level <= '0;
          row_in.request.row <= fill_row;
        end else begin
          lane <= lane + 1'b1;
          if (lane == LANE_W'(PRIOR_BEAT_WORDS - 1)) begin
            beat_index <= beat_index + 1'b1;
          end
        end
      end
    end
  end

  assign busy       = packed_valid || row_push;
  assign write_busy = beat_write;

  // rows waiting for the write port
  row_t row_head;

  dof_fifo_flop #(
      .DEPTH    (PRIOR_ROW_BUFFERS),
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

  assign row_request = row_head.request;
  assign row_beats   = row_head.beats;

  dof_ram #(
      .WORDS(WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_buffers (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(beat_write || read_enable),
      .write (beat_write),
      .addr  (beat_write ? beat_address : buffer_base(row_head.buffer) + addr_t'(read_index)),
      .wdata (assembly),
      .rdata (read_data)
  );

`ifndef SYNTHESIS
  initial begin
    a_pitch_in_low_half : assert (PITCH_W <= LOW_ADDR_W);
    a_words_fill_beat : assert (PRIOR_BEAT_WORDS * PRIOR_WORD_W == AXI_DATA_W);
  end

  a_prior_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> cfg.prior_enable)
  else $error("prior result in a frame with PRIOR_ENABLE clear");

  a_first_row_flag :
  assert property (@(posedge clk) disable iff (!rst_n) first_row == (fill_row == '0));

  a_origin_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      packed_valid && packed_line_end && first_row |->
      $stable(
      {selected_base, cfg.prior_offset, cfg.width, cfg.levels}
  ) && $past(
      {selected_base, cfg.prior_offset}, 2
  ) == {selected_base, cfg.prior_offset});

  a_row_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      packed_valid && packed_line_end |->
      32'(beat_index) * PRIOR_BEAT_WORDS + 32'(lane) + 1 == 32'(coarse_width))
  else
    $error(
        "prior row of %0d words, the coarsest level is %0d wide",
        32'(beat_index) * PRIOR_BEAT_WORDS + 32'(lane) + 1,
        coarse_width
    );

  a_row_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      packed_valid |-> 32'(beat_index) < PRIOR_BEATS);

  // A buffer is free when fewer rows than buffers are queued, because rows
  // fill the buffers in turn and leave the queue in order.
  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_write |-> 32'(row_count) < PRIOR_ROW_BUFFERS)
  else $error("prior row written into a buffer that holds a queued row");

  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_in_ready);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> !beat_write);

  a_read_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable |-> row_valid && read_index < row_head.beats);

  // row numbers of the pushed rows, restarting after a frame end or a discard
  logic [Y_W-1:0] next_row;
  logic           row_frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row      <= '0;
      row_frame_end <= 1'b0;
    end else begin
      if (packed_valid && packed_line_end) row_frame_end <= packed_frame_end;
      if (discard) next_row <= '0;
      else if (row_push) next_row <= row_frame_end ? '0 : row_in.request.row + 1'b1;
    end
  end

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_in.request.row == next_row)
  else $error("prior row %0d pushed, row %0d expected", row_in.request.row, next_row);

  a_quiet_after_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |=> row_count == '0 && !row_push && !beat_write && lane == '0 && beat_index == '0);
`endif

endmodule
