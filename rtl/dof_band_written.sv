module dof_band_written
  import dof_pkg::*;
#(
    parameter type row_done_t = dof_row_done_t
) (
    input logic clk,
    input logic rst_n,

    input logic                        frame_abort,
    input logic                        pyr_start,
    input logic      [FRAME_CNT_W-1:0] pyr_frame,
    input logic      [   LEVELS_W-1:0] pyr_levels,
    input logic                        front_rows_valid,
    input logic      [   HEIGHT_W-1:0] front_rows,
    input logic                        pyr_done_valid,
    input row_done_t                   pyr_done,

    input  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] query_frame,
    input  logic [MAX_LEVELS-1:0][        Y_W-1:0] query_row,
    output logic [MAX_LEVELS-1:0]                  query_written
);

  typedef logic [Y_W:0] count_t;

  typedef struct packed {
    logic [FRAME_CNT_W-1:0] frame;
    logic [LEVELS_W-1:0]    levels;
    logic                   height_known;
    logic [HEIGHT_W-1:0]    height;
    logic                   aborted;
  } pyramid_t;

  function automatic count_t level_height(logic [LEVELS_W-1:0] levels, logic [HEIGHT_W-1:0] height,
                                          int unsigned level);
    if (32'(level) >= 32'(levels)) begin
      return '0;
    end
    return count_t'((32'(height) + (1 << level) - 1) >> level);
  endfunction

  // rows of the two newest pyramids, per level
  pyramid_t                         newest;
  pyramid_t                         older;
  logic     [MAX_LEVELS-1:0][Y_W:0] newest_rows;
  logic     [MAX_LEVELS-1:0][Y_W:0] older_rows;
  logic     [MAX_LEVELS-1:0]        older_open;
  logic                             newest_open;
  logic                             started;

  // Row-done events come in write order, but the last rows of a short pyramid
  // can complete after the next pyramid has started. An event therefore
  // belongs to the older pyramid while that level still lacks rows, which
  // its final height tells once its front end has ended. The master reports
  // no write of a pyramid in flight at an abort once the abort has taken
  // effect, so such a pyramid is closed and nothing waits for its rows.
  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      older_open[level] = started && older.height_known && !older.aborted &&
          older_rows[level] < level_height(older.levels, older.height, level);
    end
  end

  assign newest_open = started && !newest.aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest      <= '0;
      older       <= '0;
      newest_rows <= '0;
      older_rows  <= '0;
      started     <= 1'b0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        logic event_here;
        event_here = pyr_done_valid && 32'(pyr_done.level) == level;
        if (pyr_start) begin
          older_rows[level] <= newest_rows[level]
              + count_t'(event_here && !older_open[level] && newest_open);
          newest_rows[level] <= '0;
        end else if (event_here && older_open[level]) begin
          older_rows[level] <= older_rows[level] + 1'b1;
        end else if (event_here && newest_open) begin
          newest_rows[level] <= newest_rows[level] + 1'b1;
        end
      end

      if (pyr_start) begin
        older <= newest;
        if (front_rows_valid) begin
          older.height_known <= 1'b1;
          older.height <= front_rows;
        end
        newest.frame <= pyr_frame;
        newest.levels <= pyr_levels;
        newest.height_known <= 1'b0;
        newest.height <= '0;
        newest.aborted <= frame_abort;
        started <= 1'b1;
      end else if (front_rows_valid) begin
        newest.height_known <= 1'b1;
        newest.height <= front_rows;
      end
      if (frame_abort) begin
        older.aborted <= 1'b1;
        if (!pyr_start) begin
          newest.aborted <= 1'b1;
        end
      end
    end
  end

  // a pyramid older than both is complete
  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (started && query_frame[level] == newest.frame) begin
        query_written[level] = (Y_W + 1)'(query_row[level]) < newest_rows[level];
      end else if (started && query_frame[level] == older.frame) begin
        query_written[level] = (Y_W + 1)'(query_row[level]) < older_rows[level];
      end else begin
        query_written[level] = started;
      end
    end
  end

`ifndef SYNTHESIS
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pyr_done_valid && (older_open[pyr_done.level] || newest_open)
      |-> (Y_W + 1)'(pyr_done.row) == (older_open[pyr_done.level] ?
      older_rows[pyr_done.level] : newest_rows[pyr_done.level]))
  else $error("pyramid rows completed out of order");

  // rows of a pyramid caught by an abort complete only while it drains
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pyr_done_valid && !frame_abort |-> older_open[pyr_done.level] || newest_open)
  else $error("pyramid row of an aborted pyramid completed after the abort");

  a_done_started :
  assert property (@(posedge clk) disable iff (!rst_n) pyr_done_valid |-> started)
  else $error("pyramid row completed before any pyramid started");

  // only two pyramids are tracked
  logic [MAX_LEVELS-1:0] older_left;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      older_left[level] = older_open[level] && !(pyr_done_valid && 32'(pyr_done.level) == level
          && older_rows[level] + 1'b1 == level_height(older.levels, older.height, level));
    end
  end

  a_older_finished :
  assert property (@(posedge clk) disable iff (!rst_n) pyr_start |-> older_left == '0)
  else $error("a third pyramid started before the oldest was written");
`endif

endmodule
