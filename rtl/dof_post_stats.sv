module dof_post_stats
  import dof_pkg::*;
#(
    parameter type word_t = dof_word_t
) (
    input logic clk,
    input logic rst_n,

    input logic [ WIDTH_W-1:0] width,
    input logic [HEIGHT_W-1:0] height,
    input logic                flush,

    input logic  word_valid,
    input word_t word,
    input logic  line_end,
    input logic  frame_end,

    // statistics of the last frame, held until the next word
    output logic                   done,
    output logic [     31:0]       count,
    output logic [TILES-1:0][31:0] tiles
);

  // A tile spans at most a ceiling eighth of the frame each way, which bounds
  // its count and sums. The narrow count keeps the divider's subtract short.
  localparam int unsigned TILE_WORDS = ((MAX_WIDTH + TILE_GRID - 1) / TILE_GRID) *
      ((MAX_HEIGHT + TILE_GRID - 1) / TILE_GRID);
  localparam int unsigned TILE_COUNT_W = $clog2(TILE_WORDS + 1);
  localparam int unsigned SUM_W = TILE_COUNT_W + OUT_X_W;
  localparam int unsigned GRID_W = $clog2(TILE_GRID);
  localparam int unsigned ROWS_W = $clog2(TILE_GRID + 1);
  localparam int unsigned MEAN_W = 16;
  // means are within the output range, so the quotient has few bits
  localparam int unsigned QUOTIENT_W = OUT_X_W + 1;
  localparam int unsigned NUM_W = SUM_W + 2;
  localparam int unsigned BIT_W = $clog2(QUOTIENT_W + 1);
  localparam int unsigned PARTIAL_W = TILE_COUNT_W + 2;

  typedef struct packed {
    logic signed [SUM_W-1:0] x;
    logic signed [SUM_W-1:0] y;
    logic [TILE_COUNT_W-1:0] count;
  } sums_t;

  typedef enum logic [1:0] {
    COLLECT,
    FINISH,
    HOLD
  } state_e;

  typedef enum logic [2:0] {
    IDLE,
    NUMERATOR,
    MAGNITUDE,
    QUOTIENT,
    MEAN
  } phase_e;

  state_e                 state;
  sums_t  [TILE_GRID-1:0] row_sums;
  sums_t  [    TILES-1:0] tile_sums;
  logic   [   GRID_W-1:0] column;
  logic   [  WIDTH_W-1:0] column_rest;
  logic   [   GRID_W-1:0] tile_row;
  logic   [ HEIGHT_W-1:0] row_rest;
  logic                   row_moves;
  logic   [   HEIGHT_W:0] row_next;
  logic   [    WIDTH_W:0] column_next;
  logic                   word_ok;
  logic                   row_done;
  logic                   frame_first;
  sums_t  [TILE_GRID-1:0] row_base;
  sums_t  [TILE_GRID-1:0] row_sums_next;
  logic                   row_store;
  logic                   row_store_last;
  logic   [   ROWS_W-1:0] rows_stored;

  // A finished tile row stays in row_sums for one more cycle and is stored
  // from there by registered strobes, one copy for every tile or column, so
  // that no strobe computed from the word drives the whole tile array. The
  // keep stops synthesis from merging the copies.
  (* keep *)logic   [    TILES-1:0] tile_store;
  (* keep *)logic   [TILE_GRID-1:0] row_clear;

  assign word_ok = word.conf != '0;
  assign frame_first = word_valid && state == HOLD;

  // tile of the next column and row
  assign column_next = {1'b0, column_rest} + (WIDTH_W + 1)'(TILE_GRID);
  assign row_next = {1'b0, row_rest} + (HEIGHT_W + 1)'(TILE_GRID);

  assign row_moves = row_next >= {1'b0, height};
  assign row_done = word_valid && line_end && (row_moves || frame_end);

  // Every column has its own adder, so the word does not wait for a select of
  // the running sums.
  always_comb begin
    for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
      row_base[tile] = row_clear[tile] ? '0 : row_sums[tile];
      row_sums_next[tile] = row_base[tile];
      if (word_valid && word_ok && GRID_W'(tile) == column) begin
        row_sums_next[tile].x = row_base[tile].x + SUM_W'(word.x);
        row_sums_next[tile].y = row_base[tile].y + SUM_W'(word.y);
        row_sums_next[tile].count = row_base[tile].count + 1'b1;
      end
    end
  end

  // tile stores, a cycle after the word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_store     <= '0;
      row_clear      <= '0;
      row_store      <= 1'b0;
      row_store_last <= 1'b0;
      tile_sums      <= '0;
    end else if (flush) begin
      tile_store     <= '0;
      row_clear      <= '0;
      row_store      <= 1'b0;
      row_store_last <= 1'b0;
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        tile_store[tile] <= row_done && tile_row == GRID_W'(tile / TILE_GRID);
        if (tile_store[tile]) begin
          tile_sums[tile] <= row_sums[tile%TILE_GRID];
        end
      end
      for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
        row_clear[tile] <= row_done;
      end
      row_store      <= row_done;
      row_store_last <= row_done && frame_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_sums <= '0;
    end else if (flush) begin
      row_sums <= '0;
    end else begin
      row_sums <= row_sums_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column      <= '0;
      column_rest <= '0;
      tile_row    <= '0;
      row_rest    <= '0;
      count       <= '0;
    end else if (flush) begin
      column      <= '0;
      column_rest <= '0;
      tile_row    <= '0;
      row_rest    <= '0;
      count       <= '0;
    end else if (word_valid) begin
      if (frame_first) begin
        count <= 32'(word_ok);
      end else if (word_ok) begin
        count <= count + 1'b1;
      end

      if (line_end) begin
        column      <= '0;
        column_rest <= '0;
        if (row_moves || frame_end) begin
          tile_row <= frame_end ? '0 : tile_row + 1'b1;
          row_rest <= frame_end ? '0 : HEIGHT_W'(row_next - {1'b0, height});
        end else begin
          row_rest <= HEIGHT_W'(row_next);
        end
      end else if (column_next >= {1'b0, width}) begin
        column      <= column + 1'b1;
        column_rest <= WIDTH_W'(column_next - {1'b0, width});
      end else begin
        column_rest <= WIDTH_W'(column_next);
      end
    end
  end

  // Tile means by restoring division, one divider pair (x and y) per tile
  // column. A tile row is divided as soon as it is stored, during the frame.
  // Its eight tiles take 18 cycles together: one to select the sums, one for
  // the numerator, one for its magnitude, one per quotient bit and one for the
  // mean, in which the next stored row can already be selected. The sign is
  // taken off first so that the quotient rounds toward minus infinity.
  phase_e                                                 phase;
  logic   [   ROWS_W-1:0]                                 rows_started;
  logic   [   GRID_W-1:0]                                 divide_row;
  logic                                                   divide_last;
  logic   [    BIT_W-1:0]                                 bits_left;
  logic                                                   start;
  logic                                                   finished;
  sums_t  [TILE_GRID-1:0]                                 selected;
  logic   [TILE_GRID-1:0][           1:0][     NUM_W-1:0] numerator;
  logic   [TILE_GRID-1:0][           1:0]                 negative;
  logic   [TILE_GRID-1:0][           1:0][ PARTIAL_W-1:0] partial;
  logic   [TILE_GRID-1:0][           1:0][QUOTIENT_W-1:0] dividend_low;
  logic   [TILE_GRID-1:0][           1:0][QUOTIENT_W-1:0] quotient;
  logic   [TILE_GRID-1:0][TILE_COUNT_W:0]                 divisor;
  logic   [TILE_GRID-1:0]                                 empty;
  logic   [TILE_GRID-1:0][           1:0][    MEAN_W-1:0] mean;

  assign start = rows_started != rows_stored && (phase == IDLE || phase == MEAN);
  assign finished = phase == MEAN && divide_last;

  // frame state and stored rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= COLLECT;
      rows_stored <= '0;
    end else if (flush) begin
      state       <= COLLECT;
      rows_stored <= '0;
    end else begin
      if (frame_first) begin
        state       <= COLLECT;
        rows_stored <= '0;
      end else if (row_store) begin
        rows_stored <= rows_stored + 1'b1;
        if (row_store_last) begin
          state <= FINISH;
        end
      end else if (finished) begin
        state <= HOLD;
      end
    end
  end

  assign done = state == HOLD;

  // The last stored row of a finished frame is known once the frame is in
  // FINISH, because the frame end row is counted in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= IDLE;
      rows_started <= '0;
      divide_row   <= '0;
      divide_last  <= 1'b0;
      bits_left    <= '0;
    end else if (flush) begin
      phase        <= IDLE;
      rows_started <= '0;
      divide_last  <= 1'b0;
    end else begin
      if (frame_first) begin
        rows_started <= '0;
      end else if (start) begin
        rows_started <= rows_started + 1'b1;
      end

      case (phase)
        IDLE, MEAN: begin
          if (start) begin
            phase       <= NUMERATOR;
            divide_row  <= GRID_W'(rows_started);
            divide_last <= state == FINISH && rows_started + 1'b1 == rows_stored;
          end else begin
            phase       <= IDLE;
            divide_last <= 1'b0;
          end
        end
        NUMERATOR: phase <= MAGNITUDE;
        MAGNITUDE: begin
          phase     <= QUOTIENT;
          bits_left <= BIT_W'(QUOTIENT_W);
        end
        QUOTIENT: begin
          bits_left <= bits_left - 1'b1;
          if (bits_left == BIT_W'(1)) begin
            phase <= MEAN;
          end
        end
        default:   phase <= IDLE;
      endcase
    end
  end

  // sums of the started row
  always_ff @(posedge clk) begin
    if (start) begin
      for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
        selected[tile] <= tile_sums[{GRID_W'(rows_started), GRID_W'(tile)}];
      end
    end
  end

  // numerator 2 s + n over the divisor 2 n
  always_ff @(posedge clk) begin
    if (phase == NUMERATOR) begin
      for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
        divisor[tile] <= {selected[tile].count, 1'b0};
        empty[tile] <= selected[tile].count == '0;
        numerator[tile][0] <= ({{2{selected[tile].x[SUM_W-1]}}, selected[tile].x} <<< 1)
            + NUM_W'(selected[tile].count);
        numerator[tile][1] <= ({{2{selected[tile].y[SUM_W-1]}}, selected[tile].y} <<< 1)
            + NUM_W'(selected[tile].count);
      end
    end
  end

  // The partial remainder stays below twice the divisor, because the
  // magnitude over the divisor fits the quotient.
  always_ff @(posedge clk) begin
    for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
      for (int side = 0; side < 2; side++) begin
        logic [    NUM_W-1:0] magnitude;
        logic [PARTIAL_W-1:0] trial;
        logic [  PARTIAL_W:0] difference;
        magnitude = numerator[tile][side][NUM_W-1] ? -numerator[tile][side] : numerator[tile][side];
        trial = {partial[tile][side][PARTIAL_W-2:0], dividend_low[tile][side][QUOTIENT_W-1]};
        difference = {1'b0, trial} - (PARTIAL_W + 1)'(divisor[tile]);
        if (phase == MAGNITUDE) begin
          negative[tile][side] <= numerator[tile][side][NUM_W-1];
          partial[tile][side] <= PARTIAL_W'(magnitude >> QUOTIENT_W);
          dividend_low[tile][side] <= magnitude[QUOTIENT_W-1:0];
          quotient[tile][side] <= '0;
        end else if (phase == QUOTIENT) begin
          partial[tile][side] <= difference[PARTIAL_W] ? trial : difference[PARTIAL_W-1:0];
          dividend_low[tile][side] <= dividend_low[tile][side] << 1;
          quotient[tile][side] <= {quotient[tile][side][QUOTIENT_W-2:0], !difference[PARTIAL_W]};
        end
      end
    end
  end

  // the negative side rounds up by a nonzero remainder
  always_comb begin
    for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
      for (int side = 0; side < 2; side++) begin
        logic [QUOTIENT_W-1:0] magnitude;
        magnitude = quotient[tile][side]
            + QUOTIENT_W'(negative[tile][side] && partial[tile][side] != '0);
        mean[tile][side] = empty[tile] ? '0 : negative[tile][side] ?
            MEAN_W'(-MEAN_W'(magnitude)) : MEAN_W'(magnitude);
      end
    end
  end

  // Tile rows below the last one of a truncated frame hold no word, and their
  // means are cleared together with the last row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles <= '0;
    end else if (phase == MEAN) begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        if (GRID_W'(tile / TILE_GRID) == divide_row) begin
          tiles[tile] <= {mean[tile%TILE_GRID][1], mean[tile%TILE_GRID][0]};
        end else if (divide_last && GRID_W'(tile / TILE_GRID) > divide_row) begin
          tiles[tile] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // rows completed and rows divided in the present frame
  logic                 row_done_past;
  logic [   GRID_W-1:0] tile_row_past;
  logic [TILE_GRID-1:0] rows_complete;
  logic [TILE_GRID-1:0] rows_divided;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_past <= 1'b0;
      tile_row_past <= '0;
      rows_complete <= '0;
      rows_divided  <= '0;
    end else if (flush) begin
      row_done_past <= 1'b0;
      rows_complete <= '0;
      rows_divided  <= '0;
    end else begin
      row_done_past <= row_done;
      tile_row_past <= tile_row;
      if (frame_first) begin
        rows_complete <= '0;
        rows_divided  <= '0;
      end else begin
        if (row_done_past) begin
          rows_complete[tile_row_past] <= 1'b1;
        end
        if (start) begin
          rows_divided[GRID_W'(rows_started)] <= 1'b1;
        end
      end
    end
  end

  a_column_in_grid :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> 32'(column) < TILE_GRID);

  a_tile_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && word_ok |-> 32'(row_base[column].count) < TILE_WORDS);

  a_words_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> state != FINISH);

  a_rows_in_grid :
  assert property (@(posedge clk) disable iff (!rst_n) row_store |-> 32'(rows_stored) < TILE_GRID);

  // every row is divided once, and only after it is complete and stored
  a_row_complete_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> rows_complete[GRID_W'(rows_started)] && !rows_divided[GRID_W'(rows_started)]
      && 32'(rows_started) < TILE_GRID);

  a_rows_divided_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> rows_divided == rows_complete && phase == IDLE);

  a_done_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !done ##1 done |-> $past(finished));

  a_last_row_is_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> state == FINISH && !row_store && rows_started == rows_stored);

  for (genvar tile = 0; tile < TILE_GRID; tile++) begin : g_divider_checks
    a_partial_below_divisor :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase == QUOTIENT && !empty[tile]
        |-> PARTIAL_W'(partial[tile][0]) < PARTIAL_W'(divisor[tile])
        && PARTIAL_W'(partial[tile][1]) < PARTIAL_W'(divisor[tile]));
  end
`endif

endmodule
