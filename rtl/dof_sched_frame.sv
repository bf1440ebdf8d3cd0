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
    // only the geometry, the pyramid layout and PRIOR_ENABLE are read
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
    logic [OFFSET_W-1:0]                 prior_offset;
    logic [PITCH_W-1:0]                  prior_pitch;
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
    layout.prior_offset = cfg.prior_offset;
    layout.prior_pitch  = cfg.prior_pitch;
    return layout;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic    reference;
  logic    reference_clear;
  logic    tag_due;
  logic    usable;
  layout_t last_layout;
  logic    prior;

  // reference flag
  assign reference_clear = !enable || start_reject || drop || abort
      || front_end && front_outcome != OUTCOME_COMPLETE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= 1'b0;
    end else if (reference_clear) begin
      reference <= 1'b0;
    end else if (front_end) begin
      reference <= 1'b1;
    end
  end

  // The accept comes two cycles after the frame start, and the tag one cycle
  // after the accept, so the tag takes the flags as they stood in the cycle
  // after the start, as an accept in the start cycle would have. A clear in
  // the two cycles since comes after the start and still clears the prior
  // flag, and the drop made by this accept leaves the frame without a
  // reference.
  logic [1:0] reference_history;
  logic [1:0] prior_history;
  logic [1:0] clear_history;
  logic       dropped_at_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_history <= '0;
      prior_history     <= '0;
      clear_history     <= '0;
      dropped_at_accept <= 1'b0;
    end else begin
      reference_history <= {reference_history[0], reference};
      clear_history     <= {clear_history[0], reference_clear};
      prior_history     <= {prior_history[0], prior};
      dropped_at_accept <= drop;
    end
  end

  assign ref_valid = reference;
  assign usable = reference_history[1] && !dropped_at_accept && layout_of(cfg_front) == last_layout;

  // The prior flag is updated with the tag, a cycle after the accept. A clear
  // in that cycle comes after the start, so it wins over the update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior <= 1'b0;
    end else if (reference_clear) begin
      prior <= 1'b0;
    end else if (tag_due) begin
      prior <= cfg_front.prior_enable && usable && clear_history == '0;
    end
  end

  assign prior_valid = prior;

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
      front_prior <= 1'b0;
      last_layout <= '0;
    end else begin
      tag_due <= start_accept;
      if (start_accept) begin
        next_frame <= next_frame + 1'b1;
      end
      if (tag_due) begin
        front_tag.frame        <= next_frame - 1'b1;
        front_tag.buffer       <= next_frame[0] ^ 1'b1;
        front_tag.reference_ok <= usable;
        front_prior            <= prior_history[1] && usable && cfg_front.prior_enable;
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
  // the last accepted frame, and a clear of the reference since its tag
  logic                      check_last_enable;
  logic                      check_last_reference;
  logic                      check_cleared;
  logic                      check_uses_prior;
  logic                      check_clear_event;
  logic                      check_reference_now;
  logic    [            1:0] check_flag_history;
  logic    [            1:0] check_cleared_history;
  logic    [            1:0] check_clear_history;
  logic                      check_drop_before;

  assign check_clear_event = !enable || start_reject || drop || abort
      || front_end && front_outcome != OUTCOME_COMPLETE;
  // the tag sees the flag of the cycle after the start and the drop of its accept
  assign check_reference_now = check_flag_history[1] && !check_drop_before && layout_of(
      cfg_front
  ) == check_layout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_flag_history    <= '0;
      check_cleared_history <= '1;
      check_clear_history   <= '0;
      check_drop_before     <= 1'b0;
    end else begin
      check_flag_history    <= {check_flag_history[0], check_flag};
      check_cleared_history <= {check_cleared_history[0], check_cleared};
      check_clear_history   <= {check_clear_history[0], check_clear_event};
      check_drop_before     <= drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_last_enable    <= 1'b0;
      check_last_reference <= 1'b0;
      check_cleared        <= 1'b1;
      check_uses_prior     <= 1'b0;
    end else if (check_due) begin
      check_last_enable <= cfg_front.prior_enable;
      check_last_reference <= check_reference_now;
      check_cleared <= check_clear_event || check_clear_history != '0;
      check_uses_prior     <= cfg_front.prior_enable && check_reference_now
          && check_last_enable && check_last_reference && !check_cleared_history[1];
    end else if (check_clear_event) begin
      check_cleared <= 1'b1;
    end
  end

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
        check_reference <= check_reference_now;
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

  a_prior_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_valid == (check_last_enable && check_last_reference && !check_cleared))
  else $error("prior flag %0d, expected %0d", prior_valid, !prior_valid);

  a_tag_prior :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_tagged |-> front_prior == check_uses_prior)
  else $error("frame %0d tagged with the wrong use of the prior map", front_tag.frame);

  a_prior_needs_reference :
  assert property (@(posedge clk) disable iff (!rst_n) front_prior |-> front_tag.reference_ok);

  a_prior_held :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_due |=> $stable(front_prior));

  a_tag_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_tagged |-> front_tag.frame + 1'b1 == check_frames
      && front_tag.buffer == !check_frames[0])
  else $error("frame tag %0d, expected %0d", front_tag.frame, check_frames - 1'b1);
`endif

endmodule
