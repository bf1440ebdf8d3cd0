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
  localparam int unsigned TILE_W = $clog2(TILES);
  localparam int unsigned MEAN_W = 16;
  // means are within the output range, so the quotient has few bits
  localparam int unsigned QUOTIENT_W = OUT_X_W + 1;
  localparam int unsigned NUM_W = SUM_W + 2;
  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 2);

  typedef struct packed {
    logic signed [SUM_W-1:0] x;
    logic signed [SUM_W-1:0] y;
    logic [TILE_COUNT_W-1:0] count;
  } sums_t;

  typedef enum logic [1:0] {
    COLLECT,
    DIVIDE,
    HOLD
  } state_e;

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
  sums_t  [TILE_GRID-1:0] row_base;
  sums_t  [TILE_GRID-1:0] row_sums_next;

  // A finished tile row stays in row_sums for one more cycle and is stored
  // from there by registered strobes, one copy for every tile or column, so
  // that no strobe computed from the word drives the whole tile array. The
  // keep stops synthesis from merging the copies.
  (* keep *)logic   [    TILES-1:0] tile_store;
  (* keep *)logic   [    TILES-1:0] tile_clear;
  (* keep *)logic   [TILE_GRID-1:0] row_clear;

  assign word_ok = word.conf != '0;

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
      tile_store <= '0;
      tile_clear <= '0;
      row_clear  <= '0;
      tile_sums  <= '0;
    end else if (flush) begin
      tile_store <= '0;
      tile_clear <= '0;
      row_clear  <= '0;
      tile_sums  <= '0;
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        tile_store[tile] <= row_done && tile_row == GRID_W'(tile / TILE_GRID);
        tile_clear[tile] <= word_valid && state != COLLECT;
        if (tile_store[tile]) begin
          tile_sums[tile] <= row_sums[tile%TILE_GRID];
        end else if (tile_clear[tile]) begin
          tile_sums[tile] <= '0;
        end
      end
      for (int unsigned tile = 0; tile < TILE_GRID; tile++) begin
        row_clear[tile] <= row_done;
      end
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
      if (state != COLLECT) begin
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

  // Tile means by restoring division, x and y side by side. The sign is
  // taken off first so that the quotient rounds toward minus infinity. The
  // division starts a cycle after the last word, once its tile row is stored.
  // Each tile takes one cycle to select its sums, one for the numerator, one
  // for its magnitude and one per quotient bit, so that no cycle holds more
  // than one wide add and the tile select has a cycle of its own.
  localparam int unsigned PARTIAL_W = TILE_COUNT_W + 2;
  localparam int unsigned SIGN_STEP = QUOTIENT_W + 1;

  logic  [    TILE_W-1:0]                 tile;
  logic  [    STEP_W-1:0]                 step;
  logic                                   tile_wait;
  logic                                   tile_load;
  logic                                   tile_sum;
  logic                                   loading;
  sums_t                                  selected;
  logic  [           1:0][     NUM_W-1:0] numerator;
  logic  [           1:0]                 negative;
  logic  [           1:0][ PARTIAL_W-1:0] partial;
  logic  [           1:0][QUOTIENT_W-1:0] dividend_low;
  logic  [           1:0][QUOTIENT_W-1:0] quotient;
  logic  [TILE_COUNT_W:0]                 divisor;
  logic                                   empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= COLLECT;
      tile      <= '0;
      step      <= '0;
      tile_wait <= 1'b0;
      tile_load <= 1'b0;
      tile_sum  <= 1'b0;
    end else if (flush) begin
      state     <= COLLECT;
      tile_wait <= 1'b0;
      tile_load <= 1'b0;
      tile_sum  <= 1'b0;
    end else begin
      case (state)
        COLLECT: begin
          if (word_valid && frame_end) begin
            state     <= DIVIDE;
            tile      <= '0;
            tile_wait <= 1'b1;
          end
        end
        DIVIDE: begin
          if (tile_wait) begin
            tile_wait <= 1'b0;
            tile_load <= 1'b1;
          end else if (tile_load) begin
            tile_load <= 1'b0;
            tile_sum  <= 1'b1;
          end else if (tile_sum) begin
            tile_sum <= 1'b0;
            step     <= STEP_W'(SIGN_STEP);
          end else if (step != '0) begin
            step <= step - 1'b1;
          end else if (tile == TILE_W'(TILES - 1)) begin
            state <= HOLD;
          end else begin
            tile      <= tile + 1'b1;
            tile_load <= 1'b1;
          end
        end
        HOLD: begin
          if (word_valid) begin
            state <= frame_end ? DIVIDE : COLLECT;
            tile <= '0;
            tile_wait <= frame_end;
          end
        end
        default: state <= COLLECT;
      endcase
    end
  end

  assign done = state == HOLD;
  assign loading = tile_wait || tile_load || tile_sum;

  always_ff @(posedge clk) begin
    if (state == DIVIDE && tile_load) begin
      selected <= tile_sums[tile];
    end
  end

  // numerator 2 s + n over the divisor 2 n
  always_ff @(posedge clk) begin
    if (state == DIVIDE && tile_sum) begin
      divisor <= {selected.count, 1'b0};
      empty <= selected.count == '0;
      numerator[0] <= ({{2{selected.x[SUM_W-1]}}, selected.x} <<< 1) + NUM_W'(selected.count);
      numerator[1] <= ({{2{selected.y[SUM_W-1]}}, selected.y} <<< 1) + NUM_W'(selected.count);
    end
  end

  // The partial remainder stays below twice the divisor, because the
  // magnitude over the divisor fits the quotient.
  always_ff @(posedge clk) begin
    if (state == DIVIDE && !loading && step == STEP_W'(SIGN_STEP)) begin
      for (int side = 0; side < 2; side++) begin
        logic [NUM_W-1:0] magnitude;
        magnitude = numerator[side][NUM_W-1] ? -numerator[side] : numerator[side];
        negative[side] <= numerator[side][NUM_W-1];
        partial[side] <= PARTIAL_W'(magnitude >> QUOTIENT_W);
        dividend_low[side] <= magnitude[QUOTIENT_W-1:0];
      end
      quotient <= '0;
    end else if (state == DIVIDE && !loading && step != '0) begin
      for (int side = 0; side < 2; side++) begin
        logic [PARTIAL_W-1:0] trial;
        logic [  PARTIAL_W:0] difference;
        trial = {partial[side][PARTIAL_W-2:0], dividend_low[side][QUOTIENT_W-1]};
        difference = {1'b0, trial} - (PARTIAL_W + 1)'(divisor);
        partial[side] <= difference[PARTIAL_W] ? trial : difference[PARTIAL_W-1:0];
        dividend_low[side] <= dividend_low[side] << 1;
        quotient[side] <= {quotient[side][QUOTIENT_W-2:0], !difference[PARTIAL_W]};
      end
    end
  end

  // the negative side rounds up by a nonzero remainder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles <= '0;
    end else if (state == DIVIDE && !loading && step == '0) begin
      logic [1:0][MEAN_W-1:0] mean;
      for (int side = 0; side < 2; side++) begin
        logic [QUOTIENT_W-1:0] magnitude;
        magnitude = quotient[side] + QUOTIENT_W'(negative[side] && partial[side] != '0);
        mean[side] = empty ? '0 : negative[side] ? MEAN_W'(-MEAN_W'(magnitude))
            : MEAN_W'(magnitude);
      end
      tiles[tile] <= {mean[1], mean[0]};
    end
  end

`ifndef SYNTHESIS
  a_column_in_grid :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> 32'(column) < TILE_GRID);

  a_partial_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DIVIDE && !loading && step != '0 && step != STEP_W'(SIGN_STEP) && !empty
      |-> PARTIAL_W'(partial[0]) < PARTIAL_W'(divisor)
      && PARTIAL_W'(partial[1]) < PARTIAL_W'(divisor));

  a_tile_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && word_ok |-> 32'(row_base[column].count) < TILE_WORDS);

  a_words_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> state != DIVIDE);
`endif

endmodule
