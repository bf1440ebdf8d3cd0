module dof_formal_noref_rows
  import dof_pkg::*;
#(
    parameter  int unsigned FRAMES      = 1,
    parameter  int unsigned GRANT_WAIT  = 4,
    parameter  int unsigned FRONT_WAIT  = 10,
    parameter  int unsigned INPUT_WAIT  = 5,
    parameter  int unsigned ACCEPT_WAIT = 2,
    parameter  int unsigned DONE_WAIT   = 2,
    parameter  int unsigned CREDIT_WAIT = 2,
    parameter  int unsigned STALL_WAIT  = 5,
    localparam int unsigned TABLE_ROWS  = SLOT_MAX * WARP_ROWS + 1,
    localparam int unsigned GRAD_SLOT_W = $clog2(GRAD_ROWS),
    localparam int unsigned ROWS_W      = HEIGHT_W + 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic          [  LEVELS_W-1:0]             levels,
    input logic          [           2:0]             half,
    input logic          [   WIDTH_W-1:0]             width,
    input logic          [  HEIGHT_W-1:0]             height,
    input dof_ring_ptr_t                              i_base,
    input logic          [MAX_LEVELS-1:0][SLOT_W-1:0] i_base_slot,
    input dof_frame_t                                 frame,
    input logic          [MAX_LEVELS-1:0]             i_arrive,
    input logic          [MAX_LEVELS-1:0]             j_arrive,
    input logic          [MAX_LEVELS-1:0]             row_done,
    input logic                                       flow_credit,
    input logic                                       group_ready,
    input logic                                       hold,
    input logic                                       frame_start,
    input logic                                       credit_restore
);

  `include "dof_formal_front_env.svh"

  // Every unit outside the cut answers within a bounded time while the frame
  // runs: the pyramid and the band present the next I and J row, grad
  // accepts an offered group, the issue side ends a row whose last group
  // was accepted, and post frees a row buffer. The band marks the J rows of
  // a frame without a reference without reading them.
  logic [MAX_LEVELS-1:0][COUNT_W-1:0] i_wait;
  logic [MAX_LEVELS-1:0][COUNT_W-1:0] j_wait;
  logic [MAX_LEVELS-1:0][COUNT_W-1:0] done_wait;
  logic [COUNT_W-1:0]                 accept_wait;
  logic [COUNT_W-1:0]                 credit_wait;
  logic                               live;

  assign live = running && !hold && !frame_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_wait      <= '0;
      j_wait      <= '0;
      done_wait   <= '0;
      accept_wait <= '0;
      credit_wait <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        i_wait[level] <= (live && i_have[level] < rows_t'(level_heights[level]) && !i_arrive[level]) ?
            i_wait[level] + 1'b1 : '0;
        j_wait[level] <= (live && j_have[level] < rows_t'(level_heights[level]) && !j_arrive[level]) ?
            j_wait[level] + 1'b1 : '0;
        done_wait[level] <= (live && rows_t'(done_rows[level]) < ended_rows[level] && !row_done[level]) ?
            done_wait[level] + 1'b1 : '0;
      end
      accept_wait <= (group_valid && !group_ready && !hold) ? accept_wait + 1'b1 : '0;
      credit_wait <= (post_rows != '0 && !flow_credit) ? credit_wait + 1'b1 : '0;
    end
  end

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      assume (i_wait[level] < COUNT_W'(INPUT_WAIT));
      assume (j_wait[level] < COUNT_W'(INPUT_WAIT));
      assume (done_wait[level] < COUNT_W'(DONE_WAIT));
    end
    assume (accept_wait < COUNT_W'(ACCEPT_WAIT));
    assume (credit_wait < COUNT_W'(CREDIT_WAIT));
  end

  // While a frame runs and is not done, something happens at least every
  // STALL_WAIT cycles: an input row arrives, a row is granted, taken or
  // done, a group is accepted or a row buffer is freed.
  logic               event_seen;
  logic [COUNT_W-1:0] stall;

  assign event_seen = i_arrive != '0 || j_arrive != '0 || row_done != '0 || grant || take
      || group_accept || flow_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall <= '0;
    end else begin
      stall <= (live && !frame_done && !event_seen) ? stall + 1'b1 : '0;
    end
  end

  p_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall <= COUNT_W'(STALL_WAIT));

  // reach: a row done in a frame after an abort, and a stall one cycle short
  // of the bound
  logic after_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_abort <= 1'b0;
    end else if (running && hold && !frame_done) begin
      after_abort <= 1'b1;
    end
  end

  c_row_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) running && after_abort && row_done[0]);
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall == COUNT_W'(STALL_WAIT - 1));

endmodule
