// Stand-in for dof_sched_frame in the prior tasks. With no accepted start the
// unit keeps its reset outputs. The prior flag is taken from PRIOR_ENABLE of
// cfg_front, which the harness holds for the trace, because one frame of the
// harness cannot earn it.
module dof_sched_frame
  import dof_pkg::*;
#(
    parameter type cfg_t   = dof_cfg_t,
    parameter type frame_t = dof_frame_t
) (
    input logic clk,
    input logic rst_n,

    // the stand-in answers no start
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         enable,
    input logic         start_accept,
    input logic         start_reject,
    input cfg_t         cfg_front,
    input logic         front_end,
    input dof_outcome_e front_outcome,
    input logic         drop,
    input logic         abort,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     front_busy,
    output frame_t                   front_tag,
    output logic   [FRAME_CNT_W-1:0] next_frame,
    output logic                     ref_valid,
    output logic                     front_prior,
    output logic                     prior_valid
);

  assign front_busy  = 1'b0;
  assign front_tag   = '0;
  assign next_frame  = '0;
  assign ref_valid   = 1'b0;
  assign front_prior = cfg_front.prior_enable;
  assign prior_valid = cfg_front.prior_enable;

  // rst_n is kept for the ports of the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_unused;
  assign reset_unused = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
