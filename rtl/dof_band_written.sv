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
    // pyramid rows carry no prior flag
    /* verilator lint_off UNUSEDSIGNAL */
    input row_done_t                   pyr_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [FRAME_CNT_W-1:0] pyr_done_frame,

    input  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] query_frame,
    input  logic [MAX_LEVELS-1:0][        Y_W-1:0] query_row,
    output logic [MAX_LEVELS-1:0]                  query_written
);

  // Row-done events of one level come in write order over every pyramid, so
  // the last event of a level tells which rows of it are written: its own
  // row and those above it, and every row of an older pyramid. A frame cut
  // in the tail of the one before it can start a third pyramid before the
  // oldest has all its write responses, so no fixed number of pyramids is
  // tracked.
  logic [MAX_LEVELS-1:0]                  seen;
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] last_frame;
  logic [MAX_LEVELS-1:0][        Y_W-1:0] last_row;

  // A level that no pyramid has written for a quarter of the frame counter
  // range is forgotten, so that the age below keeps its sign when a level
  // comes back into use after a long run with fewer levels.
  logic [MAX_LEVELS-1:0]                  stale;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      logic [1:0] distance;
      distance = 2'((pyr_frame - last_frame[level]) >> (FRAME_CNT_W - 2));
      stale[level] = pyr_start && distance != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen       <= '0;
      last_frame <= '0;
      last_row   <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (pyr_done_valid && 32'(pyr_done.level) == level) begin
          seen[level]       <= 1'b1;
          last_frame[level] <= pyr_done_frame;
          last_row[level]   <= pyr_done.row;
        end else if (stale[level]) begin
          seen[level] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      logic [FRAME_CNT_W-1:0] age;
      age = last_frame[level] - query_frame[level];
      if (!seen[level]) begin
        query_written[level] = 1'b0;
      end else if (age == '0) begin
        query_written[level] = query_row[level] <= last_row[level];
      end else begin
        query_written[level] = !age[FRAME_CNT_W-1];
      end
    end
  end

`ifndef SYNTHESIS
  logic [FRAME_CNT_W-1:0] done_age;

  assign done_age = pyr_done_frame - last_frame[pyr_done.level];

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pyr_done_valid && seen[pyr_done.level] |-> done_age == '0
      && pyr_done.row == last_row[pyr_done.level] + 1'b1
      || done_age != '0 && !done_age[FRAME_CNT_W-1] && pyr_done.row == '0)
  else $error("pyramid rows completed out of order");
`endif

endmodule
