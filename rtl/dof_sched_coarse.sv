module dof_sched_coarse
  import dof_pkg::*;
#(
    localparam int unsigned GUESS_BUFFER_W = 2
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    frame_start,
    input  logic                                                    flush,
    input  logic                                                    frame_end,
    // the frame was cut, read by the checks only
    input  logic                                                    frame_cut,
    input  logic            [           LEVELS_W-1:0]               levels,
    input  logic            [         MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths,
    input  logic            [         MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights,
    input  logic                                                    write_valid,
    input  logic            [            LEVEL_W-1:0]               write_level,
    input  logic            [                    1:0]               write_row_mod,
    input  logic            [                X_W-1:0]               write_x,
    input  logic                                                    write_row_last,
    input  dof_flow_t                                               write_flow,
    input  logic                                                    prepare_valid,
    input  logic            [     GUESS_BUFFER_W-1:0]               prepare_buffer,
    // the frame tag and most row flags of the group are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_group_t                                              prepare_group,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                    prepare_ready,
    output logic            [(1<<GUESS_BUFFER_W)-1:0]               guess_ready,
    input  logic            [     GUESS_BUFFER_W-1:0]               read_buffer,
    input  logic            [        GROUP_IDX_W-1:0]               read_index,
    output dof_flow_t                                               read_flow,
    output logic            [         MAX_LEVELS-1:0]               row_done,
    // prior map rows of a frame that uses them, from row 0 in order
    input  logic                                                    prior_use,
    input  logic                                                    prior_beat_valid,
    input  dof_prior_beat_t                                         prior_beat,
    output logic            [           HEIGHT_W-1:0]               prior_rows,
    output logic                                                    prior_release
);

  localparam int unsigned LANES = GROUP_PIX / 2;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned FLOW_W = $bits(dof_flow_t);
  localparam int unsigned WORD_W = LANES * FLOW_W;
  localparam int unsigned SUM_X_W = FLOW_X_W + 2;
  localparam int unsigned SUM_Y_W = FLOW_Y_W + 2;
  localparam int unsigned BUILD_LATENCY = 3;
  localparam int unsigned GROUP_BEATS = GROUP_PIX / PRIOR_BEAT_WORDS;
  localparam int unsigned PRIOR_ROW_BEATS = (PRIOR_BEATS + GROUP_BEATS - 1) / GROUP_BEATS * GROUP_BEATS;
  localparam int unsigned BEAT_W = (PRIOR_ROW_BEATS > 1) ? $clog2(PRIOR_ROW_BEATS) : 1;

  // coarse store layout, four rows of every level from 1 up
  function automatic int unsigned row_words(int unsigned level);
    return (level_width(level) + LANES - 1) / LANES;
  endfunction

  function automatic int unsigned region_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned index = 1; index < level; index++) begin
      base += COARSE_ROWS * row_words(index);
    end
    return base;
  endfunction

  // one spare word takes the read past the last row word of the last slot
  localparam int unsigned WORDS = (MAX_LEVELS > 1) ? region_base(MAX_LEVELS) + 1 : 1;
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [X_W-LANE_W-1:0] word_t;

  function automatic addr_t row_address(logic [LEVEL_W-1:0] level, logic [1:0] row_mod);
    addr_t address;
    address = '0;
    for (int unsigned index = 1; index < MAX_LEVELS; index++) begin
      for (int unsigned slot = 0; slot < COARSE_ROWS; slot++) begin
        if (level == LEVEL_W'(index) && row_mod == 2'(slot)) begin
          address = ADDR_W'(region_base(index) + slot * row_words(index));
        end
      end
    end
    return address;
  endfunction

  // result word assembly
  dof_flow_t [  LANES-1:0] assembly;
  logic                    store_pending;
  logic                    store_row_last;
  logic      [LEVEL_W-1:0] store_level;
  addr_t                   store_base;
  word_t                   store_word;
  addr_t                   store_address;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      assembly[write_x[LANE_W-1:0]] <= write_flow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_pending  <= 1'b0;
      store_row_last <= 1'b0;
      store_level    <= '0;
      store_base     <= '0;
      store_word     <= '0;
    end else begin
      store_pending <= write_valid && (write_x[LANE_W-1:0] == LANE_W'(LANES - 1) || write_row_last);
      if (write_valid) begin
        store_row_last <= write_row_last;
        store_level    <= write_level;
        store_base     <= row_address(write_level, write_row_mod);
        store_word     <= write_x[X_W-1:LANE_W];
      end
    end
  end

  assign store_address = store_base + addr_t'(store_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done <= '0;
    end else begin
      row_done <= '0;
      if (store_pending && store_row_last) begin
        row_done[store_level] <= 1'b1;
      end
    end
  end

  // two words of each coarse row
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_READ,
    FETCH_BUILD
  } fetch_state_e;

  fetch_state_e                                             fetch_state;
  logic            [  GUESS_BUFFER_W-1:0]                   fetch_buffer;
  logic            [       GROUP_IDX_W:0]                   fetch_count;
  addr_t                                                    fetch_row0;
  addr_t                                                    fetch_row1;
  word_t                                                    fetch_word;
  word_t                                                    fetch_word_next;
  logic            [                 1:0]                   read_count;
  logic                                                     read_issue;
  logic                                                     fetch_prior;
  logic                                                     fetch_row_last;
  logic            [             Y_W-1:0]                   fetch_prior_row;
  logic            [          BEAT_W-1:0]                   fetch_beat;
  logic                                                     prior_frame;
  logic                                                     prior_read;
  logic                                                     fetch_read;
  logic                                                     prepare_coarsest;
  logic                                                     build_end;
  logic                                                     read_staged;
  logic            [                 1:0]                   staged_tag;
  logic                                                     read_returned;
  logic            [                 1:0]                   returned_tag;
  logic            [       GROUP_IDX_W:0]                   build_index;
  logic                                                     window_complete;
  logic            [         WIDTH_W-1:0]                   coarse_last;
  logic            [             X_W-1:0]                   coarse_first;
  dof_flow_t       [                 1:0][         LANES:0] window;
  dof_prior_word_t [       GROUP_PIX-1:0]                   prior_window;
  logic            [PRIOR_BEAT_WORDS-1:0][PRIOR_WORD_W-1:0] prior_rdata;
  logic            [          WORD_W-1:0]                   ram_rdata;
  addr_t                                                    ram_addr;

  assign read_issue = fetch_state == FETCH_READ && !fetch_prior && !store_pending;
  assign prior_read = fetch_state == FETCH_READ && fetch_prior && !prior_beat_valid;
  assign fetch_read = read_issue || prior_read;
  assign prepare_ready = fetch_state == FETCH_IDLE;
  assign prepare_coarsest = LEVELS_W'(prepare_group.level) + 1'b1 >= levels;
  assign build_end = fetch_state == FETCH_BUILD
      && build_index == fetch_count + (GROUP_IDX_W + 1)'(BUILD_LATENCY);

  always_comb begin
    case (read_count)
      2'd0: ram_addr = fetch_row0 + addr_t'(fetch_word);
      2'd1: ram_addr = fetch_row0 + addr_t'(fetch_word_next);
      2'd2: ram_addr = fetch_row1 + addr_t'(fetch_word);
      default: ram_addr = fetch_row1 + addr_t'(fetch_word_next);
    endcase
    if (store_pending) begin
      ram_addr = store_address;
    end
  end

  // A word past the last row word is read from the next row or the spare word
  // and never selected, because the column clamp keeps every tap inside the row.
  // The request is registered ahead of the macros, because the address feeds
  // every macro row, so read data returns two cycles after the read.
  if (MAX_LEVELS > 1) begin : g_store
    logic ram_enable;

    assign ram_enable = store_pending || read_issue;

    dof_ram #(
        .WORDS        (WORDS),
        .WIDTH        (WORD_W),
        .ADDRESS_STAGE(1'b1)
    ) u_store (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(ram_enable),
        .write (store_pending),
        .addr  (ram_addr),
        .wdata (assembly),
        .rdata (ram_rdata)
    );
  end else begin : g_no_store
    assign ram_rdata = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FETCH_IDLE;
      fetch_buffer <= '0;
      fetch_count <= '0;
      fetch_row0 <= '0;
      fetch_row1 <= '0;
      fetch_word <= '0;
      fetch_word_next <= '0;
      read_count <= '0;
      build_index <= '0;
      coarse_last <= '0;
      coarse_first <= '0;
      fetch_prior <= 1'b0;
      fetch_row_last <= 1'b0;
      fetch_prior_row <= '0;
      fetch_beat <= '0;
    end else if (flush || frame_start) begin
      fetch_state <= FETCH_IDLE;
    end else begin
      case (fetch_state)
        FETCH_IDLE: begin
          if (prepare_valid) begin
            logic [LEVEL_W-1:0] coarse;
            logic [Y_W-1:0] row0;
            logic [Y_W-1:0] row1;
            coarse = prepare_group.level + 1'b1;
            row0   = prepare_group.row >> 1;
            row1   = (prepare_group.row + 1'b1) >> 1;
            if (row1 >= Y_W'(level_heights[coarse])) begin
              row1 = row0;
            end
            fetch_buffer <= prepare_buffer;
            fetch_count <= prepare_group.count;
            fetch_row0 <= row_address(coarse, row0[1:0]);
            fetch_row1 <= row_address(coarse, row1[1:0]);
            fetch_word <= word_t'(prepare_group.x >> (LANE_W + 1));
            fetch_word_next <= word_t'(prepare_group.x >> (LANE_W + 1)) + 1'b1;
            coarse_first <= prepare_group.x >> 1;
            coarse_last <= level_widths[coarse] - 1'b1;
            read_count <= '0;
            build_index <= '0;
            fetch_prior <= prepare_coarsest && prior_frame;
            fetch_row_last <= prepare_group.row_last;
            fetch_prior_row <= prepare_group.row;
            fetch_beat <= BEAT_W'(prepare_group.x >> $clog2(PRIOR_BEAT_WORDS));
            fetch_state <= (prepare_coarsest && !prior_frame) ? FETCH_IDLE : FETCH_READ;
          end
        end
        FETCH_READ: begin
          if (fetch_read) begin
            read_count <= read_count + 1'b1;
            if (read_count == 2'd3) begin
              fetch_state <= FETCH_BUILD;
            end
          end
        end
        FETCH_BUILD: begin
          if (window_complete) begin
            build_index <= build_index + 1'b1;
          end
          if (build_end) begin
            fetch_state <= FETCH_IDLE;
          end
        end
        default: fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // read data capture
  // A read issued as the fetch is flushed would return after the next fetch
  // has started, so it is dropped from the return pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_staged     <= 1'b0;
      staged_tag      <= '0;
      read_returned   <= 1'b0;
      returned_tag    <= '0;
      window_complete <= 1'b0;
    end else begin
      read_staged   <= fetch_read && !flush && !frame_start;
      staged_tag    <= read_count;
      read_returned <= read_staged && !flush && !frame_start;
      returned_tag  <= staged_tag;
      if (flush || frame_start || fetch_state == FETCH_IDLE) begin
        window_complete <= 1'b0;
      end else if (read_returned && returned_tag == 2'd3) begin
        window_complete <= 1'b1;
      end
    end
  end


  always_ff @(posedge clk) begin
    if (read_returned && fetch_prior) begin
      prior_window[PRIOR_BEAT_WORDS*returned_tag+:PRIOR_BEAT_WORDS] <= prior_rdata;
    end else if (read_returned) begin
      case (returned_tag)
        2'd0: window[0][LANES-1:0] <= ram_rdata;
        2'd1: window[0][LANES] <= ram_rdata[FLOW_W-1:0];
        2'd2: window[1][LANES-1:0] <= ram_rdata;
        default: window[1][LANES] <= ram_rdata[FLOW_W-1:0];
      endcase
    end
  end

  // upsampling, one pixel a cycle

  logic                                    build_valid;
  logic            [ GROUP_IDX_W-1:0]      build_pixel;
  dof_flow_t       [             1:0][1:0] taps;
  logic                                    tap_valid;
  logic            [ GROUP_IDX_W-1:0]      tap_pixel;
  dof_flow_t       [             1:0][1:0] taps_q;
  logic                                    sum_valid;
  logic            [ GROUP_IDX_W-1:0]      sum_pixel;
  logic signed     [     SUM_X_W-1:0]      sum_x0;
  logic signed     [     SUM_X_W-1:0]      sum_x1;
  logic signed     [     SUM_Y_W-1:0]      sum_y0;
  logic signed     [     SUM_Y_W-1:0]      sum_y1;
  logic                                    guess_valid;
  logic            [ GROUP_IDX_W-1:0]      guess_pixel;
  dof_flow_t                               guess_flow;
  logic                                    tap_prior;
  dof_prior_word_t                         prior_tap;
  logic                                    sum_prior;
  dof_flow_t                               prior_guess;
  logic signed     [PRIOR_COMP_W-1:0]      limit_x;
  logic signed     [PRIOR_COMP_W-1:0]      limit_y;

  assign build_valid = fetch_state == FETCH_BUILD && window_complete && build_index < fetch_count;
  assign build_pixel = build_index[GROUP_IDX_W-1:0];

  // The right tap stops at the last column of the level. It is picked by
  // comparison so that no index can pass the end of the window. The span to
  // the last column is registered, as the fetch takes several cycles after
  // its columns are set and before the first pixel is built.
  logic [X_W:0] span;

  always_ff @(posedge clk) begin
    span <= (X_W + 1)'(coarse_last) - (X_W + 1)'(coarse_first);
  end

  always_comb begin
    logic [LANE_W-1:0] left;
    logic [  LANE_W:0] right;
    left  = LANE_W'(build_pixel >> 1);
    right = (LANE_W + 1)'(({1'b0, build_pixel} + 1'b1) >> 1);
    if (span < (X_W + 1)'(right)) begin
      right = (LANE_W + 1)'(span);
    end
    for (int unsigned row = 0; row < 2; row++) begin
      taps[row][0] = window[row][left];
      taps[row][1] = window[row][LANES];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (right == (LANE_W + 1)'(lane)) begin
          taps[row][1] = window[row][lane];
        end
      end
    end
  end

  // the taps are registered ahead of the sums, to keep the tap select and an
  // add out of one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
      tap_pixel <= '0;
      taps_q    <= '0;
      tap_prior <= 1'b0;
      prior_tap <= '0;
    end else begin
      tap_valid <= build_valid;
      tap_pixel <= build_pixel;
      taps_q    <= taps;
      tap_prior <= fetch_prior;
      prior_tap <= prior_window[build_pixel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid   <= 1'b0;
      sum_pixel   <= '0;
      sum_x0      <= '0;
      sum_x1      <= '0;
      sum_y0      <= '0;
      sum_y1      <= '0;
      guess_valid <= 1'b0;
      guess_pixel <= '0;
      guess_flow  <= '0;
      sum_prior   <= 1'b0;
      prior_guess <= '0;
    end else begin
      sum_valid <= tap_valid;
      sum_pixel <= tap_pixel;
      sum_prior <= tap_prior;
      prior_guess.x <= FLOW_X_W'(prior_tap.x);
      if (prior_tap.x > limit_x) prior_guess.x <= FLOW_X_W'(limit_x);
      else if (prior_tap.x < -limit_x) prior_guess.x <= FLOW_X_W'(-limit_x);
      prior_guess.y <= FLOW_Y_W'(prior_tap.y);
      if (prior_tap.y > limit_y) prior_guess.y <= FLOW_Y_W'(limit_y);
      else if (prior_tap.y < -limit_y) prior_guess.y <= FLOW_Y_W'(-limit_y);
      sum_x0    <= SUM_X_W'(taps_q[0][0].x) + SUM_X_W'(taps_q[0][1].x);
      sum_x1    <= SUM_X_W'(taps_q[1][0].x) + SUM_X_W'(taps_q[1][1].x);
      sum_y0    <= SUM_Y_W'(taps_q[0][0].y) + SUM_Y_W'(taps_q[0][1].y);
      sum_y1    <= SUM_Y_W'(taps_q[1][0].y) + SUM_Y_W'(taps_q[1][1].y);
      guess_valid <= sum_valid;
      guess_pixel <= sum_pixel;
      guess_flow.x <= sum_prior ? prior_guess.x : FLOW_X_W'((sum_x0 + sum_x1 + 1'b1) >>> 1);
      guess_flow.y <= sum_prior ? prior_guess.y : FLOW_Y_W'((sum_y0 + sum_y1 + 1'b1) >>> 1);
    end
  end

  // guess buffers, taken by groups in turn
  dof_flow_t [(1<<GUESS_BUFFER_W)-1:0][GROUP_PIX-1:0] guess;
  logic [(1<<GUESS_BUFFER_W)-1:0] guess_zero;

  always_ff @(posedge clk) begin
    if (guess_valid) begin
      guess[fetch_buffer][guess_pixel] <= guess_flow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guess_ready <= '0;
      guess_zero  <= '0;
    end else if (flush || frame_start) begin
      guess_ready <= '0;
    end else begin
      if (prepare_valid && fetch_state == FETCH_IDLE) begin
        guess_ready[prepare_buffer] <= prepare_coarsest && !prior_frame;
        guess_zero[prepare_buffer]  <= prepare_coarsest && !prior_frame;
      end else if (fetch_state == FETCH_BUILD && guess_valid && guess_pixel == '0) begin
        // The group may start at its first guess, because the build writes one
        // guess a cycle and the issue reads at most one a slot.
        guess_ready[fetch_buffer] <= 1'b1;
      end
    end
  end

  always_comb begin
    read_flow = guess[read_buffer][read_index];
    if (guess_zero[read_buffer]) begin
      read_flow = '0;
    end
  end

  // prior map
  // A word outside the clamps of the level is clamped, so that the guess never
  // reaches a J row that the band does not hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_x <= '0;
      limit_y <= '0;
    end else begin
      limit_x <= PRIOR_COMP_W'(CLAMP_X0 >> (levels - 1'b1));
      limit_y <= PRIOR_COMP_W'(CLAMP_Y0 >> (levels - 1'b1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_frame <= 1'b0;
    end else if (flush) begin
      prior_frame <= 1'b0;
    end else if (frame_start) begin
      prior_frame <= prior_use;
    end
  end

  // width of the coarsest level, for the store's checks
  logic [WIDTH_W-1:0] coarsest_width;

  always_comb begin
    coarsest_width = '0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (32'(level) + 1 == 32'(levels)) coarsest_width = level_widths[level];
    end
  end

  // Rows that a cut frame read past its own height are never released, so the
  // store is emptied at every frame end rather than kept for the next frame.
  dof_sched_prior u_prior (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .flush      (flush || frame_end),
      .width      (coarsest_width),
      .beat_valid (prior_beat_valid),
      .beat       (prior_beat),
      .read_valid (prior_read),
      .read_row   (fetch_prior_row),
      .read_beat  (fetch_beat + BEAT_W'(read_count)),
      .read_data  (prior_rdata),
      .release_row(prior_release),
      .rows       (prior_rows)
  );

  // the last group of a row frees its prior row once its guesses are built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_release <= 1'b0;
    end else begin
      prior_release <= build_end && fetch_prior && fetch_row_last && !flush && !frame_start;
    end
  end

`ifndef SYNTHESIS
  a_prepare_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      prepare_valid && !flush && !frame_start |-> fetch_state == FETCH_IDLE);

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) store_pending |-> !write_valid);

  a_write_coarse_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_level != '0 && LEVELS_W'(write_level) < levels);

  a_write_row_mod :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_x < X_W'(level_widths[write_level]));

  a_store_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_pending |-> 32'(store_address) < WORDS);
`endif


  // coarse rows held in the store
`ifndef SYNTHESIS
  logic [MAX_LEVELS-1:0][COARSE_ROWS-1:0][Y_W-1:0] check_slot_row;
  logic [MAX_LEVELS-1:0][COARSE_ROWS-1:0]          check_slot_full;
  logic [MAX_LEVELS-1:0][        Y_W-1:0]          check_write_row;
  logic [   LEVEL_W-1:0]                           check_fetch_level;
  logic [       Y_W-1:0]                           check_fetch_row0;
  logic [       Y_W-1:0]                           check_fetch_row1;
  logic [       Y_W-1:0]                           check_read_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_slot_row    <= '0;
      check_slot_full   <= '0;
      check_write_row   <= '0;
      check_fetch_level <= '0;
      check_fetch_row0  <= '0;
      check_fetch_row1  <= '0;
    end else if (flush || frame_start) begin
      check_slot_full <= '0;
      check_write_row <= '0;
    end else begin
      if (write_valid) begin
        check_slot_row[write_level][write_row_mod]  <= check_write_row[write_level];
        check_slot_full[write_level][write_row_mod] <= write_row_last;
        if (write_row_last) begin
          check_write_row[write_level] <= check_write_row[write_level] + 1'b1;
        end
      end
      if (prepare_valid && fetch_state == FETCH_IDLE) begin
        check_fetch_level <= prepare_group.level + 1'b1;
        check_fetch_row0  <= prepare_group.row >> 1;
        check_fetch_row1  <= (prepare_group.row + 1'b1) >> 1;
        if (((prepare_group.row + 1'b1) >> 1) >= Y_W'(level_heights[prepare_group.level+1'b1])) begin
          check_fetch_row1 <= prepare_group.row >> 1;
        end
      end
    end
  end

  assign check_read_row = read_count[1] ? check_fetch_row1 : check_fetch_row0;

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_row_mod == check_write_row[write_level][1:0]);

  a_read_own_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> check_slot_row[check_fetch_level][check_read_row[1:0]] == check_read_row &&
      check_slot_full[check_fetch_level][check_read_row[1:0]]);

  // a frame without the map starts with no prior row held or in transfer
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start && !flush && !prior_use |-> u_prior.held == '0 && u_prior.write_beat == '0
      && !prior_beat_valid);

  // At the last release of a frame a whole frame holds only its last prior
  // row. A cut frame can also hold up to PRIOR_CUT_ROWS rows read past its own
  // height before the cut was known, which are emptied at the frame end.
  localparam int unsigned PRIOR_CUT_ROWS = 4;

  int check_past_rows;

  assign check_past_rows = int'(u_prior.rows) + int'(u_prior.write_beat != '0 || prior_beat_valid)
      - int'(level_heights[levels-1'b1]);

  a_last_release_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_release && prior_frame && 32'(u_prior.released) + 1 == 32'(level_heights[levels-1'b1])
      |-> check_past_rows <= (frame_cut ? PRIOR_CUT_ROWS : 0))
  else $error("%0d prior rows past the frame height, cut %0b", check_past_rows, frame_cut);

  a_prior_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_state != FETCH_IDLE && fetch_prior |-> prior_frame);
`endif

endmodule
