module dof_solve
  import dof_pkg::*;
#(
    parameter type tensor_t = dof_tensor_t,
    parameter type issue_t = dof_issue_t,
    parameter type mismatch_t = dof_mismatch_t,
    parameter type update_t = dof_update_t,
    // each divider is owned for 22 cycles from its tensor's acceptance, so 11
    // of them keep one tensor every 2 cycles
    parameter int unsigned DIVIDERS = 11,
    localparam int unsigned CONTEXTS = 1 << CTX_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     abort,
    // only the confidence threshold is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     tensor_valid,
    output logic                     tensor_ready,
    // the context tag of a tensor is replaced by the solver's own count
    /* verilator lint_off UNUSEDSIGNAL */
    input  tensor_t                  tensor,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     issue_valid,
    // the window slots and position of an issue are for the warp
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                   issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     mismatch_valid,
    input  mismatch_t                mismatch,
    output logic                     update_valid,
    output update_t                  update,
    output logic      [CONTEXTS-1:0] context_ready
);

  // cycles from a mismatch to its update
  localparam int unsigned SOLVE_B_LATENCY = 12;
  // Cycles from an accepted tensor until a mismatch of its context may
  // arrive. Published for the scheduler, not used here.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned SOLVE_G_LATENCY = 23;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned NORM_W = 16;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned SHIFT_BIAS_W = 7;

  // G side
  logic tensor_accept;
  logic tensor_accepted_last;
  logic divider_available;
  logic [CONTEXTS-1:0] context_loaded;
  logic [CTX_W-1:0] tensor_context;
  tensor_t numbered;

  // The scheduler gives each group the next contexts of a ring in the order
  // in which dof_grad accepts groups, and tensors arrive in that order, so the
  // count of accepted tensors names the context. Both sides restart the count
  // at an abort. tensor_ready ignores the abort, so that no path runs from
  // abort to the port, and a tensor taken in the abort cycle is discarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tensor_context <= '0;
    end else if (abort) begin
      tensor_context <= '0;
    end else if (tensor_accept) begin
      tensor_context <= tensor_context + 1'b1;
    end
  end

  always_comb begin
    numbered = tensor;
    numbered.ctx = tensor_context;
  end

  assign tensor_ready = !tensor_accepted_last && divider_available
      && !context_loaded[tensor_context];
  assign tensor_accept = tensor_valid && tensor_ready && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tensor_accepted_last <= 1'b0;
    end else begin
      tensor_accepted_last <= tensor_accept;
    end
  end

  logic field_write;
  logic [CTX_W-1:0] field_ctx;
  logic [NORM_W-1:0] field_a;
  logic signed [NORM_W-1:0] field_b;
  logic [NORM_W-1:0] field_c;
  logic [SHIFT_BIAS_W-1:0] field_shift_bias;
  logic field_usable;
  logic [CONF_W-1:0] field_conf;
  logic recip_write;
  logic [CTX_W-1:0] recip_ctx;
  logic [RECIP_W-1:0] recip;

  dof_solve_gside #(
      .DIVIDERS(DIVIDERS)
  ) u_gside (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .conf_threshold   (cfg.conf_threshold),
      .tensor_valid     (tensor_accept),
      .tensor           (numbered),
      .divider_available(divider_available),
      .field_write      (field_write),
      .field_ctx        (field_ctx),
      .field_a          (field_a),
      .field_b          (field_b),
      .field_c          (field_c),
      .field_shift_bias (field_shift_bias),
      .field_usable     (field_usable),
      .field_conf       (field_conf),
      .recip_write      (recip_write),
      .recip_ctx        (recip_ctx),
      .recip            (recip)
  );

  // context table
  typedef struct packed {
    logic [NORM_W-1:0]        a;
    logic signed [NORM_W-1:0] b;
    logic [NORM_W-1:0]        c;
    logic [SHIFT_BIAS_W-1:0]  shift_bias;
    logic                     usable;
    logic [CONF_W-1:0]        conf;
  } g_fields_t;

  typedef struct packed {
    dof_flow_t flow;
    logic [LEVEL_W-1:0] level;
    logic               reference_ok;
    logic               last_iteration;
  } issue_fields_t;

  g_fields_t g_table[CONTEXTS];
  logic [RECIP_W-1:0] recip_table[CONTEXTS];
  issue_fields_t issue_table[CONTEXTS];

  always_ff @(posedge clk) begin
    if (field_write) begin
      g_table[field_ctx] <= '{
          a: field_a,
          b: field_b,
          c: field_c,
          shift_bias: field_shift_bias,
          usable: field_usable,
          conf: field_conf
      };
    end
    if (recip_write) begin
      recip_table[recip_ctx] <= recip;
    end
    if (issue_valid) begin
      issue_table[issue.ctx] <= '{
          flow : issue.flow,
          level: issue.level,
          reference_ok: issue.reference_ok,
          last_iteration: issue.last_iteration
      };
    end
  end

  // Context state. An abort frees every context at once, except one whose
  // issue is still on its way through the warp and the b side: that one is
  // marked abandoned and freed by its update, which the scheduler waits for.
  logic [CONTEXTS-1:0] context_issued;
  logic [CONTEXTS-1:0] context_in_flight;
  logic [CONTEXTS-1:0] context_abandoned;
  logic [CONTEXTS-1:0] context_update;
  logic [CONTEXTS-1:0] context_retire;
  logic [CONTEXTS-1:0] context_kept;

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      context_update[index] = update_valid && update.ctx == CTX_W'(index);
      context_retire[index] = context_update[index]
          && (issue_table[index].last_iteration || context_abandoned[index]);
      context_kept[index] = context_in_flight[index] && !context_update[index]
          || issue_valid && issue.ctx == CTX_W'(index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_in_flight <= '0;
      context_abandoned <= '0;
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (issue_valid && issue.ctx == CTX_W'(index)) begin
          context_in_flight[index] <= 1'b1;
        end else if (context_update[index]) begin
          context_in_flight[index] <= 1'b0;
        end
        if (abort) begin
          context_abandoned[index] <= context_kept[index];
        end else if (context_update[index]) begin
          context_abandoned[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_loaded <= '0;
      context_ready  <= '0;
      context_issued <= '0;
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (abort && !context_kept[index] || context_retire[index]) begin
          context_loaded[index] <= 1'b0;
        end else if (tensor_accept && tensor_context == CTX_W'(index)) begin
          context_loaded[index] <= 1'b1;
        end
        if (abort && !context_kept[index] || context_retire[index]) begin
          context_ready[index] <= 1'b0;
        end else if (recip_write && recip_ctx == CTX_W'(index)) begin
          context_ready[index] <= 1'b1;
        end
        if (issue_valid && issue.ctx == CTX_W'(index)) begin
          context_issued[index] <= 1'b1;
        end else if (mismatch_valid && mismatch.ctx == CTX_W'(index)) begin
          context_issued[index] <= 1'b0;
        end
      end
    end
  end

  // b side
  g_fields_t entry_g;
  dof_flow_t entry_flow;
  logic [LEVEL_W-1:0] entry_level;
  logic entry_reference_ok;

  assign entry_g = g_table[mismatch.ctx];
  assign entry_flow = issue_table[mismatch.ctx].flow;
  assign entry_level = issue_table[mismatch.ctx].level;
  assign entry_reference_ok = issue_table[mismatch.ctx].reference_ok;

  dof_solve_bside u_bside (
      .clk               (clk),
      .rst_n             (rst_n),
      .mismatch_valid    (mismatch_valid),
      .mismatch          (mismatch),
      .entry_a           (entry_g.a),
      .entry_b           (entry_g.b),
      .entry_c           (entry_g.c),
      .entry_shift_bias  (entry_g.shift_bias),
      .entry_usable      (entry_g.usable),
      .entry_conf        (entry_g.conf),
      .entry_recip       (recip_table[mismatch.ctx]),
      .entry_flow        (entry_flow),
      .entry_level       (entry_level),
      .entry_reference_ok(entry_reference_ok),
      .update_valid      (update_valid),
      .update            (update)
  );

`ifndef SYNTHESIS
  // an abort may withdraw a waiting tensor
  a_tensor_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tensor_valid && !tensor_ready && !abort |=> abort || tensor_valid && $stable(
      tensor
  ));

  a_mismatch_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch_valid |-> context_issued[mismatch.ctx]);

  a_mismatch_after_g_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch_valid |-> context_ready[mismatch.ctx]);

  a_issue_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> context_loaded[issue.ctx]);

  a_issue_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !context_issued[issue.ctx]);

  logic [SOLVE_B_LATENCY-1:0] expect_valid;
  logic [SOLVE_B_LATENCY-1:0][CTX_W-1:0] expect_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[SOLVE_B_LATENCY-2:0], mismatch_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_ctx <= {expect_ctx[SOLVE_B_LATENCY-2:0], mismatch.ctx};
  end

  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid == expect_valid[SOLVE_B_LATENCY-1] &&
      (!update_valid || update.ctx == expect_ctx[SOLVE_B_LATENCY-1]));

  a_no_tensor_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !tensor_accept);

  a_abandoned_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (context_abandoned & ~context_in_flight) == '0);

  a_free_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> ((context_loaded | context_ready) & ~context_abandoned) == '0);

  a_update_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> context_in_flight[update.ctx]);

  // context writes since the last release
  logic [CONTEXTS-1:0] context_release;
  logic [CONTEXTS-1:0] fields_since_release;
  logic [CONTEXTS-1:0] recip_since_release;
  logic [CONTEXTS-1:0] issue_since_release;

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      context_release[index] = abort && !context_kept[index] || context_retire[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_since_release <= '0;
      recip_since_release  <= '0;
      issue_since_release  <= '0;
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (context_release[index]) begin
          fields_since_release[index] <= 1'b0;
          recip_since_release[index]  <= 1'b0;
          issue_since_release[index]  <= 1'b0;
        end else begin
          if (field_write && field_ctx == CTX_W'(index)) fields_since_release[index] <= 1'b1;
          if (recip_write && recip_ctx == CTX_W'(index)) recip_since_release[index] <= 1'b1;
          if (issue_valid && issue.ctx == CTX_W'(index)) issue_since_release[index] <= 1'b1;
        end
      end
    end
  end

  // tensors accepted into each context, recorded with its writes and first issue
  int unsigned owner_serial[CONTEXTS];
  int unsigned fields_serial[CONTEXTS];
  int unsigned recip_serial[CONTEXTS];
  int unsigned issue_serial[CONTEXTS];
  logic reads_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        owner_serial[index]  <= 0;
        fields_serial[index] <= 0;
        recip_serial[index]  <= 0;
        issue_serial[index]  <= 0;
      end
    end else begin
      if (tensor_accept) owner_serial[tensor_context] <= owner_serial[tensor_context] + 1;
      if (field_write) fields_serial[field_ctx] <= owner_serial[field_ctx];
      if (recip_write) recip_serial[recip_ctx] <= owner_serial[recip_ctx];
      if (issue_valid && issue.iteration == ITER_W'(1)) begin
        issue_serial[issue.ctx] <= owner_serial[issue.ctx];
      end
    end
  end

  assign reads_owner = context_loaded[mismatch.ctx] && fields_since_release[mismatch.ctx]
      && recip_since_release[mismatch.ctx] && issue_since_release[mismatch.ctx]
      && fields_serial[mismatch.ctx] == owner_serial[mismatch.ctx]
      && recip_serial[mismatch.ctx] == owner_serial[mismatch.ctx]
      && issue_serial[mismatch.ctx] == owner_serial[mismatch.ctx];

  a_fields_into_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      field_write |-> context_loaded[field_ctx] && !fields_since_release[field_ctx]
      && !context_release[field_ctx]);

  a_recip_after_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_write |-> context_loaded[recip_ctx] && fields_since_release[recip_ctx]
      && !recip_since_release[recip_ctx] && !context_release[recip_ctx]);

  // The b side reads only what the G side wrote for the pixel that owns the
  // context now, and that pixel's first issue.
  a_bside_reads_owner :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch_valid |-> reads_owner)
  else
    $error(
        "b side read context %0d: owned %0d, fields %0d, reciprocal %0d, issue %0d, tensor %0d, fields of tensor %0d, reciprocal of tensor %0d, first issue at tensor %0d",
        mismatch.ctx,
        context_loaded[mismatch.ctx],
        fields_since_release[mismatch.ctx],
        recip_since_release[mismatch.ctx],
        issue_since_release[mismatch.ctx],
        owner_serial[mismatch.ctx],
        fields_serial[mismatch.ctx],
        recip_serial[mismatch.ctx],
        issue_serial[mismatch.ctx]
    );

  a_no_reload_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      tensor_accept |-> !context_loaded[tensor_context]);
`endif

endmodule
