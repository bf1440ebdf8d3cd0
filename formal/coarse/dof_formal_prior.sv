module dof_formal_prior
  import dof_pkg::*;
#(
    parameter int unsigned LEVELS = 4,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned HEIGHT = 64
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              frame_start,
    input logic                              flush,
    input logic                              prior_use,
    input logic                              next_use,
    input logic                              beat_valid,
    input dof_prior_beat_t                   beat_data,
    input logic                              prepare_valid,
    input logic            [            1:0] prepare_buffer,
    input logic            [            1:0] read_buffer,
    input logic            [GROUP_IDX_W-1:0] read_index
);

  localparam int unsigned ROWS_W = HEIGHT_W + 2;
  localparam int unsigned SLOTS = PRIOR_STORE_ROWS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned GROUP_BEATS = GROUP_PIX / PRIOR_BEAT_WORDS;
  localparam int unsigned ROW_BEATS = (PRIOR_BEATS + GROUP_BEATS - 1) / GROUP_BEATS * GROUP_BEATS;
  localparam int unsigned BEAT_W = (ROW_BEATS > 1) ? $clog2(ROW_BEATS) : 1;

  typedef logic [ROWS_W-1:0] rows_t;

  if (LEVELS == 0 || LEVELS > MAX_LEVELS || WIDTH > MAX_WIDTH || level_size(
          WIDTH, LEVELS - 1
      ) > PRIOR_MAX_WIDTH) begin : g_geometry_check
    $error("geometry outside the build");
  end

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // geometry of the task
  logic [LEVELS_W-1:0] levels;
  logic [ WIDTH_W-1:0] width;
  logic [HEIGHT_W-1:0] height;

  assign levels = LEVELS_W'(LEVELS);
  assign width  = WIDTH_W'(WIDTH);
  assign height = HEIGHT_W'(HEIGHT);

  logic  [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths;
  logic  [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights;
  logic  [   WIDTH_W-1:0]               coarse_width;
  rows_t                                coarse_height;
  logic  [   WIDTH_W-1:0]               row_beats;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_widths[level]  = WIDTH_W'(level_size(32'(width), level));
      level_heights[level] = HEIGHT_W'(level_size(32'(height), level));
    end
    coarse_width  = level_widths[levels-1'b1];
    coarse_height = rows_t'(level_heights[levels-1'b1]);
    row_beats     = (coarse_width + WIDTH_W'(PRIOR_BEAT_WORDS - 1)) >> $clog2(PRIOR_BEAT_WORDS);
  end

  // Frames follow each other once every group of the last one has been
  // prepared and every prior row of it released. The band reads the rows of
  // the running frame, and those of the next frame ahead of its start once
  // the running frame is done, never more than the store holds.
  logic                     in_frame;
  logic                     frame_use;
  logic                     pending_use;
  rows_t                    sent;
  rows_t                    sent_next;
  rows_t                    released;
  rows_t                    sent_total;
  rows_t                    next_base;
  rows_t                    frame_base;
  logic       [WIDTH_W-1:0] band_beat;
  logic                     frame_done;
  logic                     band_next;
  logic                     band_row_end;
  rows_t                    held;

  // groups of the coarsest level in raster order
  logic                     prepare_ready;
  rows_t                    prepare_row;
  logic       [    X_W-1:0] prepare_x;
  logic                     prepare_row_last;
  logic                     prepare_take;
  dof_group_t               prepare_group;

  assign frame_done = !in_frame || !frame_use
      || prepare_row == coarse_height && prepare_ready && released == coarse_height;
  assign band_next = frame_done && in_frame && pending_use;
  assign band_row_end = beat_valid && WIDTH_W'(band_beat) == row_beats - 1'b1;
  assign held = sent - released + sent_next;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_frame    <= 1'b0;
      frame_use   <= 1'b0;
      pending_use <= 1'b0;
      sent        <= '0;
      sent_next   <= '0;
      released    <= '0;
      sent_total  <= '0;
      next_base   <= '0;
      frame_base  <= '0;
      band_beat   <= '0;
    end else begin
      if (beat_valid) begin
        band_beat <= band_row_end ? '0 : band_beat + 1'b1;
      end
      if (band_row_end) begin
        sent_total <= sent_total + 1'b1;
      end
      if (frame_done && !band_next) begin
        pending_use <= next_use;
      end

      if (frame_start) begin
        in_frame   <= 1'b1;
        frame_use  <= prior_use;
        sent       <= sent_next + rows_t'(band_row_end);
        sent_next  <= '0;
        released   <= '0;
        frame_base <= (sent_next != '0 || band_beat != '0) ? next_base : sent_total;
      end else begin
        if (band_row_end && !band_next) begin
          sent <= sent + 1'b1;
        end
        if (band_row_end && band_next) begin
          sent_next <= sent_next + 1'b1;
        end
        if (u_coarse.prior_release) begin
          released <= released + 1'b1;
        end
      end
      if (beat_valid && band_beat == '0 && band_next && sent_next == '0) begin
        next_base <= sent_total;
      end
    end
  end

  assign prepare_row_last = WIDTH_W'(prepare_x) + WIDTH_W'(GROUP_PIX) >= coarse_width;

  always_comb begin
    prepare_group = '0;
    prepare_group.level = LEVEL_W'(levels - 1'b1);
    prepare_group.row = Y_W'(prepare_row);
    prepare_group.x = prepare_x;
    prepare_group.count = prepare_row_last ? (GROUP_IDX_W + 1)'(coarse_width - WIDTH_W'(prepare_x)) :
        (GROUP_IDX_W + 1)'(GROUP_PIX);
    prepare_group.row_first = prepare_x == '0;
    prepare_group.row_last = prepare_row_last;
    prepare_group.level_last = prepare_row_last && prepare_row == coarse_height - 1'b1;
  end

  assign prepare_take = prepare_valid && prepare_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      prepare_row <= '0;
      prepare_x   <= '0;
    end else if (prepare_take) begin
      if (prepare_row_last) begin
        prepare_row <= prepare_row + 1'b1;
        prepare_x   <= '0;
      end else begin
        prepare_x <= prepare_x + X_W'(GROUP_PIX);
      end
    end
  end

  logic      [           3:0] guess_ready;
  dof_flow_t                  read_flow;
  logic      [MAX_LEVELS-1:0] row_done;
  logic      [  HEIGHT_W-1:0] prior_rows;
  logic                       prior_release;

  dof_sched_coarse u_coarse (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .flush           (flush),
      .frame_end       (1'b0),
      .frame_cut       (1'b0),
      .levels          (levels),
      .level_widths    (level_widths),
      .level_heights   (level_heights),
      .write_valid     (1'b0),
      .write_level     ('0),
      .write_row_mod   ('0),
      .write_x         ('0),
      .write_row_last  (1'b0),
      .write_flow      ('0),
      .prepare_valid   (prepare_valid),
      .prepare_buffer  (prepare_buffer),
      .prepare_group   (prepare_group),
      .prepare_ready   (prepare_ready),
      .guess_ready     (guess_ready),
      .read_buffer     (read_buffer),
      .read_index      (read_index),
      .read_flow       (read_flow),
      .row_done        (row_done),
      .prior_use       (prior_use),
      .prior_beat_valid(beat_valid),
      .prior_beat      ({beat_data.words, band_row_end}),
      .prior_rows      (prior_rows),
      .prior_release   (prior_release)
  );

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (!(frame_start && flush));
    if (frame_start) begin
      assume (frame_done && prior_use == (in_frame ? pending_use : prior_use));
      assume (prior_use || sent_next == '0 && band_beat == '0 && !beat_valid);
    end
    if (beat_valid) begin
      assume (!flush);
      assume (band_next ? sent_next < coarse_height : in_frame && frame_use && sent < coarse_height);
      assume (band_beat != '0 || 32'(held) < SLOTS);
    end
    if (prepare_valid) begin
      assume (!flush && !frame_start && in_frame && prepare_ready && prepare_row < coarse_height);
      assume (!frame_use || sent > prepare_row);
    end
  end

  // rows written to each slot since the last flush, counted from 0
  rows_t [SLOTS-1:0] slot_row;
  logic  [SLOTS-1:0] slot_full;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_row  <= '0;
      slot_full <= '0;
    end else if (beat_valid) begin
      slot_row[sent_total[SLOT_W-1:0]]  <= sent_total;
      slot_full[sent_total[SLOT_W-1:0]] <= band_row_end;
    end
  end

  // the group being built
  rows_t           fetch_row;
  logic  [X_W-1:0] fetch_x;

  always_ff @(posedge clk) begin
    if (prepare_take) begin
      fetch_row <= prepare_row;
      fetch_x   <= prepare_x;
    end
  end

  rows_t                     read_row;
  logic  [SLOT_W+BEAT_W-1:0] read_address;

  always_comb begin
    read_row = frame_base + fetch_row;
    read_address = {
      read_row[SLOT_W-1:0],
      BEAT_W'(fetch_x >> $clog2(PRIOR_BEAT_WORDS)) + BEAT_W'(u_coarse.read_count)
    };
  end

  p_prior_read_own_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_coarse.prior_read || flush || slot_row[read_row[SLOT_W-1:0]] == read_row
      && slot_full[read_row[SLOT_W-1:0]] && u_coarse.u_prior.ram_addr == read_address);

  p_prior_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prior_rows) == 32'(sent) + 32'(sent_next));

  p_prior_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_release || in_frame && frame_use && released < prepare_row);

  // invariants that carry the induction
  logic  fetching;
  logic  fetch_row_last;
  rows_t built_rows;

  assign fetching   = u_coarse.fetch_state != 2'd0;
  assign built_rows = prepare_row - rows_t'(fetching && fetch_row_last);

  always_ff @(posedge clk) begin
    if (prepare_take) begin
      fetch_row_last <= prepare_row_last;
    end
  end

  p_store_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.u_prior.write_slot == sent_total[SLOT_W-1:0]
      && WIDTH_W'(u_coarse.u_prior.write_beat) == band_beat && band_beat < row_beats
      && rows_t'(u_coarse.u_prior.released) == released
      && u_coarse.u_prior.base_slot == frame_base[SLOT_W-1:0]);
  p_band_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_total == frame_base + sent + sent_next && 32'(held) + 32'(band_beat != '0) <= SLOTS
      && released <= sent && sent <= coarse_height && sent_next <= coarse_height);
  p_band_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      !band_next && sent_next == '0 && (band_beat == '0 || in_frame && frame_use && sent < coarse_height)
      || band_next && (sent_next == '0 && band_beat == '0 || next_base == frame_base + sent));
  p_frame_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_coarse.prior_frame == (in_frame && frame_use) && (in_frame || frame_base == sent_total
      && sent == '0 && released == '0 && prepare_row == '0 && prepare_x == '0 && !fetching)
      && (frame_use || sent == '0 && released == '0));
  p_fetch_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fetching || u_coarse.fetch_state != 2'd3 && in_frame && frame_use && u_coarse.fetch_prior
      && rows_t'(u_coarse.fetch_prior_row) == fetch_row
      && u_coarse.fetch_beat == BEAT_W'(fetch_x >> $clog2(
      PRIOR_BEAT_WORDS
  )) && u_coarse.fetch_row_last == fetch_row_last && fetch_row < sent && fetch_row >= released &&
      (fetch_row_last ? prepare_row == fetch_row + 1'b1 && prepare_x == '0 :
       prepare_row == fetch_row && prepare_x == fetch_x + X_W'(GROUP_PIX)) &&
      fetch_row_last == (WIDTH_W'(fetch_x) + WIDTH_W'(GROUP_PIX) >= coarse_width) &&
      (u_coarse.fetch_state == 2'd1 || u_coarse.read_count == 2'd0));
  p_release_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      released + rows_t'(prior_release) == (frame_use ? built_rows : '0)
      && (!prior_release || !fetching) && prepare_row <= coarse_height
      && (prepare_row < coarse_height || prepare_x == '0) && 32'(prepare_x) < 32'(coarse_width) + 1);
  // The row counts wrap, so the rows held are counted back from the next row.
  for (genvar back = 1; back <= SLOTS; back++) begin : g_slot
    rows_t row;

    assign row = sent_total - rows_t'(back);

    p_slot_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows_t'(back) > held || slot_row[row[SLOT_W-1:0]] == row && slot_full[row[SLOT_W-1:0]]);
  end
  p_slot_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_beat == '0 || slot_row[sent_total[SLOT_W-1:0]] == sent_total && !slot_full[sent_total[SLOT_W-1:0]]);

  // reach a read of a row that came before its frame start, in a frame after
  // one that used the map
  logic early_row;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      early_row <= 1'b0;
    end else if (frame_start) begin
      early_row <= in_frame && frame_use && (sent_next != '0 || band_row_end);
    end
  end

  c_early_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_coarse.prior_read && early_row && fetch_row == '0);

endmodule
