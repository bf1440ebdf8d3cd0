// the proof takes the initializer of started as its first state, and the checks
// read the reset as a plain condition
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dof_sched_group_miter
  import dof_pkg::*;
#(
    localparam int unsigned TABLE_ROWS  = SLOT_MAX * WARP_ROWS + 1,
    localparam int unsigned GRAD_SLOT_W = $clog2(GRAD_ROWS)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            frame_start,
    input logic                                            flush,
    input logic          [           2:0]                  half,
    input logic          [MAX_LEVELS-1:0][    WIDTH_W-1:0] level_widths,
    input logic          [MAX_LEVELS-1:0][   HEIGHT_W-1:0] level_heights,
    input dof_ring_ptr_t                                   i_base,
    input logic          [MAX_LEVELS-1:0][     SLOT_W-1:0] i_base_slot,
    input dof_frame_t                                      frame,
    input logic                                            row_valid,
    input logic          [   LEVEL_W-1:0]                  row_level,
    input logic          [       Y_W-1:0]                  row_index,
    input logic                                            group_ready
);

  logic                                   design_row_ready;
  logic                                   mutant_row_ready;
  logic                                   design_valid;
  logic                                   mutant_valid;
  dof_group_t                             design_group;
  dof_group_t                             mutant_group;
  logic       [TABLE_ROWS-1:0][SLOT_W-1:0] design_i_slot;
  logic       [TABLE_ROWS-1:0][SLOT_W-1:0] mutant_i_slot;
  logic [TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] design_grad_slot;
  logic [TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] mutant_grad_slot;

  dof_sched_group u_design (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .flush          (flush),
      .half           (half),
      .level_widths   (level_widths),
      .level_heights  (level_heights),
      .i_base         (i_base),
      .i_base_slot    (i_base_slot),
      .frame          (frame),
      .row_valid      (row_valid),
      .row_ready      (design_row_ready),
      .row_level      (row_level),
      .row_index      (row_index),
      .group_valid    (design_valid),
      .group_ready    (group_ready),
      .group          (design_group),
      .group_i_slot   (design_i_slot),
      .group_grad_slot(design_grad_slot)
  );

  dof_sched_group_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .flush          (flush),
      .half           (half),
      .level_widths   (level_widths),
      .level_heights  (level_heights),
      .i_base         (i_base),
      .i_base_slot    (i_base_slot),
      .frame          (frame),
      .row_valid      (row_valid),
      .row_ready      (mutant_row_ready),
      .row_level      (row_level),
      .row_index      (row_index),
      .group_valid    (mutant_valid),
      .group_ready    (group_ready),
      .group          (mutant_group),
      .group_i_slot   (mutant_i_slot),
      .group_grad_slot(mutant_grad_slot)
  );

  // start from reset, so that both copies hold the same state
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the issue stage reads the slots only when it accepts a group
  always_comb begin
    assert (design_row_ready == mutant_row_ready);
    assert (design_valid == mutant_valid);
    assert (design_i_slot == mutant_i_slot);
    if (design_valid) begin
      assert (design_group == mutant_group);
      assert (design_grad_slot == mutant_grad_slot);
    end
  end

endmodule
