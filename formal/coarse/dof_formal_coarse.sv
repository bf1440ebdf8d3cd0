module dof_formal_coarse
  import dof_pkg::*;
#(
    parameter int unsigned COARSE_LEVEL = 1,
    parameter int unsigned MAX_ROWS     = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [   LEVELS_W-1:0] levels,
    input logic       [    WIDTH_W-1:0] width,
    input logic       [   HEIGHT_W-1:0] height,
    input logic                         write_valid,
    input dof_flow_t                    write_flow,
    input logic                         prepare_valid,
    input logic       [            1:0] prepare_buffer,
    input dof_frame_t                   prepare_frame,
    input logic       [            1:0] read_buffer,
    input logic       [GROUP_IDX_W-1:0] read_index
);

  localparam int unsigned LANES = GROUP_PIX / 2;
  localparam int unsigned ROWS_W = HEIGHT_W + 1;
  localparam int unsigned READ_LEVEL = COARSE_LEVEL - 1;

  // store layout, four rows of every level from 1 up and one spare word
  function automatic int unsigned words_of(int unsigned level);
    return (level_width(level) + LANES - 1) / LANES;
  endfunction

  function automatic int unsigned base_of(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned index = 1; index < level; index++) begin
      base += COARSE_ROWS * words_of(index);
    end
    return base;
  endfunction

  localparam int unsigned ROW_WORDS = words_of(COARSE_LEVEL);
  localparam int unsigned LEVEL_BASE = base_of(COARSE_LEVEL);
  localparam int unsigned ADDRESS_W = $clog2(base_of(MAX_LEVELS) + 1);

  typedef logic [ROWS_W-1:0] rows_t;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // frame held for the trace
  logic [LEVELS_W-1:0] held_levels;
  logic [ WIDTH_W-1:0] held_width;
  logic [HEIGHT_W-1:0] held_height;

  always_ff @(posedge clk) begin
    held_levels <= levels;
    held_width  <= width;
    held_height <= height;
  end

  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights;

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      level_widths[level]  = WIDTH_W'(level_size(32'(width), level));
      level_heights[level] = HEIGHT_W'(level_size(32'(height), level));
    end
  end

  // results of the coarse level in raster order
  rows_t           write_row;
  logic  [X_W-1:0] write_x;
  logic            write_row_last;

  assign write_row_last = WIDTH_W'(write_x) == level_widths[COARSE_LEVEL] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_row <= '0;
      write_x   <= '0;
    end else if (write_valid) begin
      if (write_row_last) begin
        write_row <= write_row + 1'b1;
        write_x   <= '0;
      end else begin
        write_x <= write_x + 1'b1;
      end
    end
  end

  // groups of the level below prepared in raster order
  logic                 prepare_ready;
  rows_t                prepare_row;
  logic       [X_W-1:0] prepare_x;
  logic                 prepare_row_last;
  logic                 prepare_take;
  dof_group_t           prepare_group;

  assign prepare_row_last = WIDTH_W'(prepare_x) + WIDTH_W'(GROUP_PIX) >= level_widths[READ_LEVEL];

  always_comb begin
    prepare_group = '0;
    prepare_group.level = LEVEL_W'(READ_LEVEL);
    prepare_group.row = Y_W'(prepare_row);
    prepare_group.x = prepare_x;
    prepare_group.count = prepare_row_last ? (GROUP_IDX_W + 1)'(level_widths[READ_LEVEL] - WIDTH_W'(prepare_x)) :
        (GROUP_IDX_W + 1)'(GROUP_PIX);
    prepare_group.row_first = prepare_x == '0;
    prepare_group.row_last = prepare_row_last;
    prepare_group.level_last = prepare_row_last && prepare_row == rows_t'(level_heights[READ_LEVEL] - 1'b1);
    prepare_group.frame = prepare_frame;
  end

  assign prepare_take = prepare_valid && prepare_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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

  // coarse store
  logic      [           3:0] guess_ready;
  dof_flow_t                  read_flow;
  logic      [MAX_LEVELS-1:0] row_done;

  dof_sched_coarse u_coarse (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (1'b0),
      .flush         (1'b0),
      .frame_end       (1'b0),
      .frame_cut     (1'b0),
      .levels        (levels),
      .level_widths  (level_widths),
      .level_heights (level_heights),
      .write_valid   (write_valid),
      .write_level   (LEVEL_W'(COARSE_LEVEL)),
      .write_row_mod (write_row[1:0]),
      .write_x       (write_x),
      .write_row_last(write_row_last),
      .write_flow    (write_flow),
      .prepare_valid (prepare_valid),
      .prepare_buffer(prepare_buffer),
      .prepare_group (prepare_group),
      .prepare_ready (prepare_ready),
      .guess_ready   (guess_ready),
      .read_buffer   (read_buffer),
      .read_index    (read_index),
      .read_flow     (read_flow),
      .row_done      (row_done),
      .prior_use       (1'b0),
      .prior_beat_valid(1'b0),
      .prior_beat      ('0),
      .prior_rows      (),
      .prior_release   ()
  );

  // coarse rows reported done, and rows below whose every fetch has ended
  rows_t coarse_done;
  rows_t prepared_rows;
  logic  fetch_row_last;
  logic  fetching;
  rows_t fetched_rows;

  assign fetching     = u_coarse.fetch_state != 2'd0;
  assign fetched_rows = prepared_rows - rows_t'(fetching && fetch_row_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_done    <= '0;
      prepared_rows  <= '0;
      fetch_row_last <= 1'b0;
    end else begin
      if (row_done[COARSE_LEVEL]) begin
        coarse_done <= coarse_done + 1'b1;
      end
      if (prepare_take) begin
        fetch_row_last <= prepare_row_last;
        if (prepare_row_last) begin
          prepared_rows <= prepared_rows + 1'b1;
        end
      end
    end
  end

  // The ready unit grants a row of the level below once the coarse rows it
  // reads are done, and a coarse row r once rows up to 2r - 7 of the level
  // below are done, which takes every fetch of those rows. Results of a
  // coarse row follow its grant.
  function automatic rows_t smaller(rows_t value, logic [HEIGHT_W-1:0] limit);
    return (value < rows_t'(limit)) ? value : rows_t'(limit);
  endfunction

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (levels == held_levels && width == held_width && height == held_height);
    end
    assume (levels != '0 && 32'(levels) <= MAX_LEVELS);
    assume (width >= WIDTH_W'(16) && 32'(width) <= MAX_WIDTH);
    assume (height >= HEIGHT_W'(8) && height <= HEIGHT_W'(MAX_ROWS));
    if (write_valid) begin
      assume (32'(levels) > COARSE_LEVEL && write_row < rows_t'(level_heights[COARSE_LEVEL]));
      assume (!u_coarse.store_pending);
      assume (write_row < rows_t'(COARSE_ROWS) ||
              fetched_rows + rows_t'(2 * COARSE_ROWS - 2) >= 2 * write_row);
    end
    if (prepare_valid) begin
      assume (prepare_ready && prepare_row < rows_t'(level_heights[READ_LEVEL]));
      assume (32'(levels) <= COARSE_LEVEL || coarse_done >= smaller(
          (prepare_row + 1'b1) / 2 + 1'b1, level_heights[COARSE_LEVEL]
      ));
    end
  end

  // rows of the fetch, the first and the one below, clamped to the level
  rows_t [1:0] fetch_rows;
  rows_t fetch_group_row;
  logic [X_W-1:0] fetch_group_x;

  always_ff @(posedge clk) begin
    if (prepare_take) begin
      fetch_rows[0] <= prepare_row >> 1;
      fetch_rows[1] <= ((prepare_row + 1'b1) >> 1 >= rows_t'(level_heights[COARSE_LEVEL])) ?
          prepare_row >> 1 : (prepare_row + 1'b1) >> 1;
      fetch_group_row <= prepare_row;
      fetch_group_x <= prepare_x;
    end
  end

  // coarse rows written to each slot, and whether the row is complete
  rows_t [COARSE_ROWS-1:0] slot_row;
  logic  [COARSE_ROWS-1:0] slot_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_row  <= '0;
      slot_full <= '0;
    end else if (write_valid) begin
      slot_row[write_row[1:0]]  <= write_row;
      slot_full[write_row[1:0]] <= write_row_last;
    end
  end

  rows_t                 read_row;
  logic  [ADDRESS_W-1:0] read_address;

  always_comb begin
    read_row = fetch_rows[u_coarse.read_count[1]];
    read_address = ADDRESS_W'(LEVEL_BASE) + ADDRESS_W'(read_row[1:0]) * ADDRESS_W'(ROW_WORDS) +
        ADDRESS_W'(fetch_group_x >> (GROUP_IDX_W)) +
        ADDRESS_W'(u_coarse.read_count[0]);
  end

  p_read_own_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_coarse.read_issue || slot_row[read_row[1:0]] == read_row && slot_full[read_row[1:0]]
      && u_coarse.ram_addr == read_address);

  // invariants that carry the induction
  rows_t         fetch_first_need;
  logic  [X_W:0] fetch_next_x;

  assign fetch_first_need = smaller(
      (fetch_group_row + 1'b1) / 2 + 1'b1, level_heights[COARSE_LEVEL]
  );
  assign fetch_next_x = (X_W + 1)'(fetch_group_x) + (X_W + 1)'(GROUP_PIX);

  p_fetch_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fetching || u_coarse.fetch_state != 2'd3 && 32'(levels) > COARSE_LEVEL
      && u_coarse.fetch_row0 == ADDRESS_W'(LEVEL_BASE) + ADDRESS_W'(fetch_rows[0][1:0]) * ADDRESS_W'(ROW_WORDS)
      && u_coarse.fetch_row1 == ADDRESS_W'(LEVEL_BASE) + ADDRESS_W'(fetch_rows[1][1:0]) * ADDRESS_W'(ROW_WORDS)
      && u_coarse.fetch_word == fetch_group_x >> GROUP_IDX_W
      && u_coarse.fetch_word_next == (fetch_group_x >> GROUP_IDX_W) + 1'b1
      && (u_coarse.fetch_state == 2'd1 || u_coarse.read_count == 2'd0));
  p_fetch_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fetching || fetch_rows[0] == fetch_group_row >> 1
      && fetch_rows[1] == (((fetch_group_row + 1'b1) >> 1 >= rows_t'(level_heights[COARSE_LEVEL])) ?
      fetch_group_row >> 1 : (fetch_group_row + 1'b1) >> 1)
      && fetch_group_row < rows_t'(level_heights[READ_LEVEL]) && coarse_done >= fetch_first_need);
  p_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prepared_rows == prepare_row && (!fetching || (fetch_row_last ?
      prepare_row == fetch_group_row + 1'b1 && prepare_x == '0 :
      prepare_row == fetch_group_row && (X_W + 1)'(prepare_x) == fetch_next_x)
      && fetch_row_last == (fetch_next_x >= (X_W + 1)'(level_widths[READ_LEVEL]))));
  p_done_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      coarse_done + rows_t'(u_coarse.store_pending && u_coarse.store_row_last)
      + rows_t'(row_done[COARSE_LEVEL]) == write_row && (row_done & ~(MAX_LEVELS'(1) << COARSE_LEVEL)) == '0
      && (!u_coarse.store_pending || u_coarse.store_level == LEVEL_W'(COARSE_LEVEL))
      && write_row <= rows_t'(level_heights[COARSE_LEVEL]) && WIDTH_W'(write_x) < level_widths[COARSE_LEVEL]
      && (write_x == '0 || write_row < rows_t'(level_heights[COARSE_LEVEL])));
  p_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_x == '0 || write_row < rows_t'(COARSE_ROWS)
      || fetched_rows + rows_t'(2 * COARSE_ROWS - 2) >= 2 * write_row)
      && (write_row <= rows_t'(COARSE_ROWS)
      || fetched_rows + rows_t'(2 * COARSE_ROWS) >= 2 * write_row)
      && (!fetching || fetched_rows <= fetch_group_row));
  p_slots_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_x == '0 || slot_row[write_row[1:0]] == write_row && !slot_full[write_row[1:0]]));
  for (genvar back = 1; back <= COARSE_ROWS; back++) begin : g_slot
    rows_t row;

    assign row = write_row - rows_t'(back);

    p_slot_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_row < rows_t'(back) || back == COARSE_ROWS && write_x != '0
        || slot_row[row[1:0]] == row && slot_full[row[1:0]]);
  end

endmodule
