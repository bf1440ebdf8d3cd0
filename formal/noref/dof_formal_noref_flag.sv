module dof_formal_noref_flag
  import dof_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         start_accept,
    input logic         start_reject,
    input dof_cfg_t     cfg_front,
    input logic         front_end,
    input dof_outcome_e front_outcome,
    input logic         drop,
    input logic         abort
);

  // geometry and pyramid layout of a frame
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

  function automatic layout_t layout_of(dof_cfg_t cfg);
    layout_t layout;
    layout.width    = cfg.width;
    layout.height   = cfg.height;
    layout.levels   = cfg.levels;
    layout.pyr_base = cfg.pyr_base;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      layout.pyr_level_offset[level] = (32'(level) < 32'(cfg.levels)) ?
          cfg.pyr_level_offset[level] : '0;
      layout.pyr_pitch[level] = (32'(level) < 32'(cfg.levels)) ? cfg.pyr_pitch[level] : '0;
    end
    layout.prior_offset = cfg.prior_offset;
    layout.prior_pitch  = cfg.prior_pitch;
    return layout;
  endfunction

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic                         front_busy;
  dof_frame_t                   front_tag;
  logic       [FRAME_CNT_W-1:0] next_frame;
  logic                         ref_valid;
  logic                         front_prior;
  logic                         prior_valid;

  dof_sched_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .start_accept (start_accept),
      .start_reject (start_reject),
      .cfg_front    (cfg_front),
      .front_end    (front_end),
      .front_outcome(front_outcome),
      .drop         (drop),
      .abort        (abort),
      .front_busy   (front_busy),
      .front_tag    (front_tag),
      .next_frame   (next_frame),
      .ref_valid    (ref_valid),
      .front_prior  (front_prior),
      .prior_valid  (prior_valid)
  );

  // environment
  logic accepted;

  always_ff @(posedge clk) begin
    accepted <= start_accept;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (!(start_accept && accepted));
      assume (!front_end || front_busy);
    end
    assume (!(start_accept && start_reject));
  end

  // Reference flag as the specification states it. The configuration copy
  // of an accepted start is written at the end of its cycle, so a frame's
  // layout is the copy in the cycle after its start.
  logic                      model_flag;
  layout_t                   model_layout;
  logic                      model_reference;
  logic                      tag_checked;
  logic    [FRAME_CNT_W-1:0] model_frames;
  logic                      model_due;
  logic                      frame_without;
  logic                      reference_after;
  logic    [            1:0] model_flag_history;
  logic    [            1:0] model_prior_history;
  logic    [            1:0] model_clear_history;
  logic                      model_drop_before;

  // the tag takes the flag of the cycle after the start, two cycles before
  // it, and the drop of its own accept
  assign model_reference = model_flag_history[1] && !model_drop_before
      && layout_of(cfg_front) == model_layout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_flag      <= 1'b0;
      model_layout    <= '0;
      model_frames    <= '0;
      model_due       <= 1'b0;
      tag_checked     <= 1'b0;
      frame_without   <= 1'b0;
      reference_after <= 1'b0;
    end else begin
      if (!enable || start_reject || drop || abort || front_end && front_outcome != OUTCOME_COMPLETE) begin
        model_flag <= 1'b0;
      end else if (front_end) begin
        model_flag <= 1'b1;
      end
      model_due   <= start_accept;
      tag_checked <= model_due;
      if (start_accept) begin
        model_frames <= model_frames + 1'b1;
      end
      if (model_due) begin
        model_layout <= layout_of(cfg_front);
        if (!model_reference) begin
          frame_without <= 1'b1;
        end else if (frame_without) begin
          reference_after <= 1'b1;
        end
      end
    end
  end

  // Prior flag: the last accepted frame had PRIOR_ENABLE and a usable
  // reference, and the reference flag has not been cleared since its start.
  logic model_clear;
  logic model_last_enable;
  logic model_last_reference;
  logic model_cleared;
  logic model_prior;

  assign model_clear = !enable || start_reject || drop || abort
      || front_end && front_outcome != OUTCOME_COMPLETE;
  assign model_prior = model_last_enable && model_last_reference && !model_cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_last_enable    <= 1'b0;
      model_last_reference <= 1'b0;
      model_cleared        <= 1'b1;
    end else if (model_due) begin
      model_last_enable    <= cfg_front.prior_enable;
      model_last_reference <= model_reference;
      model_cleared        <= model_clear || model_clear_history != '0;
    end else if (model_clear) begin
      model_cleared <= 1'b1;
    end
  end

  // the tag of every accepted frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_flag_history  <= '0;
      model_prior_history <= '0;
      model_clear_history <= '0;
      model_drop_before   <= 1'b0;
    end else begin
      model_flag_history  <= {model_flag_history[0], model_flag};
      model_prior_history <= {model_prior_history[0], model_prior};
      model_clear_history <= {model_clear_history[0], model_clear};
      model_drop_before   <= drop;
    end
  end

  logic expected_reference;
  logic expected_prior;

  always_ff @(posedge clk) begin
    if (model_due) begin
      expected_reference <= model_reference;
      expected_prior     <= model_prior_history[1] && model_reference && cfg_front.prior_enable;
    end
  end

  p_tag_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tag_checked || front_tag.reference_ok == expected_reference);
  p_tag_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tag_checked || front_tag.frame + 1'b1 == model_frames && front_tag.buffer == !model_frames[0]);
  p_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid == model_flag);
  p_prior_flag :
  assert property (@(posedge clk) disable iff (!rst_n) prior_valid == model_prior);
  p_tag_prior :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tag_checked || front_prior == expected_prior);
  p_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) next_frame == model_frames);

  // invariants that carry the induction
  p_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_frame.tag_due == model_due && layout_t'(u_frame.last_layout) == model_layout);
  p_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_frame.reference_history == model_flag_history
      && u_frame.prior_history == model_prior_history
      && u_frame.clear_history == model_clear_history
      && u_frame.dropped_at_accept == model_drop_before);

  // a frame with a reference after one without
  c_reference_after :
  cover property (@(posedge clk) disable iff (!rst_n) tag_checked && reference_after);

  // a frame that starts from the prior map
  c_prior_used :
  cover property (@(posedge clk) disable iff (!rst_n) tag_checked && front_prior);

endmodule
