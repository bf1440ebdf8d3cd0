module dof_sched_frame
  import dof_pkg::*;
#(
    parameter type cfg_t   = dof_cfg_t,
    parameter type frame_t = dof_frame_t
) (
    input logic clk,
    input logic rst_n,

    input logic         enable,
    input logic         start_accept,
    input logic         start_reject,
    // only the geometry and the pyramid layout are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t         cfg_front,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         front_end,
    input dof_outcome_e front_outcome,
    input logic         drop,
    input logic         abort,

    output logic                     front_busy,
    output frame_t                   front_tag,
    output logic   [FRAME_CNT_W-1:0] next_frame,
    output logic                     ref_valid,
    // valid with front_tag
    output logic                     front_prior,
    output logic                     prior_valid
);

  typedef struct packed {
    logic [WIDTH_W-1:0]                  width;
    logic [HEIGHT_W-1:0]                 height;
    logic [LEVELS_W-1:0]                 levels;
    logic [1:0][AXI_ADDR_W-1:0]          pyr_base;
    logic [MAX_LEVELS-1:0][OFFSET_W-1:0] pyr_level_offset;
    logic [MAX_LEVELS-1:0][PITCH_W-1:0]  pyr_pitch;
  } layout_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic layout_t layout_of(cfg_t cfg);
    layout_t layout;
    layout.width    = cfg.width;
    layout.height   = cfg.height;
    layout.levels   = cfg.levels;
    layout.pyr_base = cfg.pyr_base;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (32'(level) < 32'(cfg.levels)) begin
        layout.pyr_level_offset[level] = cfg.pyr_level_offset[level];
        layout.pyr_pitch[level] = cfg.pyr_pitch[level];
      end else begin
        layout.pyr_level_offset[level] = '0;
        layout.pyr_pitch[level] = '0;
      end
    end
    return layout;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic    reference;
  logic    tag_due;
  layout_t last_layout;

  // reference flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= 1'b0;
    end else if (!enable || start_reject || drop || abort
        || front_end && front_outcome != OUTCOME_COMPLETE) begin
      reference <= 1'b0;
    end else if (front_end) begin
      reference <= 1'b1;
    end
  end

  assign ref_valid   = reference;

  // prior flag
  assign front_prior = 1'b0;
  assign prior_valid = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_busy <= 1'b0;
    end else if (start_accept) begin
      front_busy <= 1'b1;
    end else if (front_end) begin
      front_busy <= 1'b0;
    end
  end

  // The copy of an accepted start is written at the end of its cycle, so the
  // tag is made one cycle later from the copy. The first pixel of the frame
  // reaches the pyramid several cycles after that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_due     <= 1'b0;
      next_frame  <= '0;
      front_tag   <= '0;
      last_layout <= '0;
    end else begin
      tag_due <= start_accept;
      if (start_accept) begin
        next_frame <= next_frame + 1'b1;
      end
      if (tag_due) begin
        front_tag.frame        <= next_frame - 1'b1;
        front_tag.buffer       <= next_frame[0] ^ 1'b1;
        front_tag.reference_ok <= reference && layout_of(cfg_front) == last_layout;
        last_layout            <= layout_of(cfg_front);
      end
    end
  end

`ifndef SYNTHESIS
  a_accept_or_reject :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_accept && start_reject));

  a_starts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> !start_accept);

  // reference flag and tags as the specification states them
  logic                      check_flag;
  layout_t                   check_layout;
  logic                      check_due;
  logic                      check_tagged;
  logic                      check_reference;
  logic    [FRAME_CNT_W-1:0] check_frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_flag      <= 1'b0;
      check_layout    <= '0;
      check_due       <= 1'b0;
      check_tagged    <= 1'b0;
      check_reference <= 1'b0;
      check_frames    <= '0;
    end else begin
      if (!enable || start_reject || drop || abort) begin
        check_flag <= 1'b0;
      end else if (front_end) begin
        check_flag <= front_outcome == OUTCOME_COMPLETE;
      end
      check_due    <= start_accept;
      check_tagged <= check_due;
      if (start_accept) begin
        check_frames <= check_frames + 1'b1;
      end
      if (check_due) begin
        check_layout    <= layout_of(cfg_front);
        check_reference <= check_flag && layout_of(cfg_front) == check_layout;
      end
    end
  end

  a_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid == check_flag)
  else $error("reference flag %0d, expected %0d", ref_valid, check_flag);

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) next_frame == check_frames)
  else $error("frame count %0d, expected %0d", next_frame, check_frames);

  a_tag_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_tagged |-> front_tag.reference_ok == check_reference)
  else $error("frame %0d tagged with the wrong reference", front_tag.frame);

  a_tag_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_tagged |-> front_tag.frame + 1'b1 == check_frames
      && front_tag.buffer == !check_frames[0])
  else $error("frame tag %0d, expected %0d", front_tag.frame, check_frames - 1'b1);
`endif

endmodule
