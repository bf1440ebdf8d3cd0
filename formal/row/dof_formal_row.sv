module dof_formal_row
  import dof_pkg::*;
#(
    parameter  int unsigned FRAMES      = 0,
    parameter  int unsigned GRANT_WAIT  = 3,
    parameter  int unsigned FRONT_WAIT  = 8,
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
`ifdef DOF_FORMAL_PRIOR
    input logic                                       prior_enable,
    input logic                                       prior_use,
    input logic                                       prior_arrive,
    input logic                                       prior_credit,
    input logic                                       prior_row_sent,
`endif
    input logic                                       credit_restore
);

  `include "dof_formal_front_env.svh"

  // a frame that runs after one was aborted with a row granted and not done
  logic after_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_abort <= 1'b0;
    end else if (running && hold && u_ready.next_row[0] != done_rows[0]) begin
      after_abort <= 1'b1;
    end
  end

  // reach: both waits at their bounds, a level-1 row granted behind level-0
  // rows, the last group of a four-group row
  c_grant_wait :
  cover property (@(posedge clk) disable iff (!rst_n) grant_wait == COUNT_W'(GRANT_WAIT));
  c_front_wait :
  cover property (@(posedge clk) disable iff (!rst_n) front_wait == COUNT_W'(FRONT_WAIT));
  if (FRAMES != 0) begin : g_restart
    c_restart_grant :
    cover property (@(posedge clk) disable iff (!rst_n) grant && running && after_abort);
  end
  c_coarse_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant && u_ready.pick == LEVEL_W'(1) && next_row[0] >= rows_t'(2));
  c_row_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      row_end && active_level == '0 && active_groups == COUNT_W'(3));

`ifdef DOF_FORMAL_PRIOR
  // reach: a third coarsest row of a frame that uses the map, which needs a
  // prior row buffer back from post
  c_prior_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant && u_ready.pick == coarsest && prior_use && next_row[coarsest] == rows_t'(2));
`endif

endmodule
