module dof_band_written
  import dof_pkg::*;
#(
    parameter type row_done_t = dof_row_done_t
) (
    input logic clk,
    input logic rst_n,

    input logic                        pyr_start,
    input logic      [FRAME_CNT_W-1:0] pyr_frame,
    input logic                        pyr_done_valid,
    input row_done_t                   pyr_done,

    input  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] query_frame,
    input  logic [MAX_LEVELS-1:0][        Y_W-1:0] query_row,
    output logic [MAX_LEVELS-1:0]                  query_written
);

  // rows of the two newest pyramids, per level
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] newest_frame;
  logic [MAX_LEVELS-1:0][          Y_W:0] newest_rows;
  logic [MAX_LEVELS-1:0]                  newest_open;
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] older_frame;
  logic [MAX_LEVELS-1:0][          Y_W:0] older_rows;
  logic                                   started;

  // Row-done events come in write order, so a level's row 0 after a frame
  // start is the first row of the newest pyramid and every earlier event
  // still belongs to the older one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_frame <= '0;
      newest_rows <= '0;
      newest_open <= '0;
      older_frame <= '0;
      older_rows <= '0;
      started <= 1'b0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (pyr_start) begin
          older_frame[level] <= newest_frame[level];
          if (pyr_done_valid && 32'(pyr_done.level) == level) begin
            older_rows[level] <= (Y_W + 1)'(pyr_done.row) + 1'b1;
          end else begin
            older_rows[level] <= newest_rows[level];
          end
          newest_frame[level] <= pyr_frame;
          newest_rows[level]  <= '0;
          newest_open[level]  <= 1'b1;
        end else if (pyr_done_valid && 32'(pyr_done.level) == level) begin
          if (newest_open[level] && pyr_done.row == '0) begin
            newest_open[level] <= 1'b0;
            newest_rows[level] <= (Y_W + 1)'(1);
          end else if (!newest_open[level]) begin
            newest_rows[level] <= (Y_W + 1)'(pyr_done.row) + 1'b1;
          end else begin
            older_rows[level] <= (Y_W + 1)'(pyr_done.row) + 1'b1;
          end
        end
      end
      if (pyr_start) begin
        started <= 1'b1;
      end
    end
  end

  // a pyramid older than both is complete
  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (started && query_frame[level] == newest_frame[level]) begin
        query_written[level] = (Y_W + 1)'(query_row[level]) < newest_rows[level];
      end else if (started && query_frame[level] == older_frame[level]) begin
        query_written[level] = (Y_W + 1)'(query_row[level]) < older_rows[level];
      end else begin
        query_written[level] = started;
      end
    end
  end

`ifndef SYNTHESIS
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pyr_done_valid && !pyr_start && !newest_open[pyr_done.level]
      |-> (Y_W + 1)'(pyr_done.row) == newest_rows[pyr_done.level])
  else $error("pyramid rows completed out of order");
`endif

endmodule
