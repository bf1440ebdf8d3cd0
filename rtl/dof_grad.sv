module dof_grad
  import dof_pkg::*;
  import dof_grad_pkg::*;
#(
    parameter type group_t = dof_group_t,
    parameter type word_req_t = dof_word_req_t,
    parameter type window_req_t = dof_window_req_t,
    parameter type tensor_t = dof_tensor_t,
    parameter int unsigned TENSOR_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    // only the geometry and the window size are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                            frame_base_valid,
    input dof_ring_ptr_t                   frame_base,
    input logic          [FRAME_CNT_W-1:0] frame_base_number,
    input logic                            back_start,
    input logic          [FRAME_CNT_W-1:0] back_frame,

    input  logic   group_valid,
    output logic   group_ready,
    input  group_t group,

    output logic                     i_word_valid,
    input  logic                     i_word_ready,
    output word_req_t                i_word_req,
    input  logic                     i_word_rsp_valid,
    input  logic      [I_WORD_W-1:0] i_word_rdata,

    input  logic                                                       window_valid,
    input  window_req_t                                                window_req,
    output logic                                                       window_rsp_valid,
    output logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][IXY_W-1:0] window_rsp,

    output dof_ring_ptr_t write_ptr,
    input  dof_ring_ptr_t release_ptr,

    output logic    tensor_valid,
    input  logic    tensor_ready,
    output tensor_t tensor
);

  localparam int unsigned GROUP_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned FETCH_JOB_DEPTH = 4;
  localparam int unsigned EMIT_DEPTH = 4;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned ROW_W = Y_W + 1;
  localparam int unsigned CREDIT_W = $clog2(TENSOR_DEPTH + 1);
  localparam int unsigned FLUSH_CYCLES = 2 * TENSOR_DEPTH;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CYCLES + 1);

  typedef struct packed {
    logic [LEVEL_W-1:0]     level;
    logic [Y_W-1:0]         row;
    logic [GROUP_IDX_W:0]   count;
    logic                   row_first;
    logic                   row_last;
    logic                   parity;
    logic [HEIGHT_W-1:0]    height;
    logic [SLOT_W-1:0]      i_slot;
    logic [FRAME_CNT_W-1:0] frame;
  } intake_t;

  typedef logic [MAX_LEVELS-1:0][SLOT_W:0] depth_table_t;

  function automatic depth_table_t i_depth_table();
    depth_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] = (SLOT_W + 1)'(store_rows(STORE_I, level));
    end
    return table_value;
  endfunction

  localparam depth_table_t I_DEPTH = i_depth_table();

  // Every input that feeds more than a gate or two is registered here, because
  // hold repair on the ports adds most of a cycle ahead of the first register.
  // A window request therefore reaches the store one cycle after the warp
  // sends it, and the geometry and the released rows follow cfg and
  // release_ptr one cycle late.
  logic abort_q;
  logic window_valid_q;
  window_req_t window_req_q;
  dof_ring_ptr_t release_q;
  logic [2:0] half;
  logic [MAX_LEVELS-1:0][WIDTH_W-1:0] width_of_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      window_valid_q <= 1'b0;
      release_q <= '0;
      half <= 3'd2;
      width_of_level <= '0;
    end else begin
      abort_q <= abort;
      window_valid_q <= window_valid;
      release_q <= release_ptr;
      half <= 3'd2 + 3'(cfg.window_sel);
      for (int level = 0; level < MAX_LEVELS; level++) begin
        width_of_level[level] <= WIDTH_W'(level_size(32'(cfg.width), level));
      end
    end
  end

  always_ff @(posedge clk) begin
    window_req_q <= window_req;
  end

  // An abort empties every queue and pipeline. The flush lasts long enough
  // for the deepest queue and the confidence pipeline to drain, and it is
  // extended while a store request from before the abort is still waiting.
  // The ports stay open in the cycle of the abort itself, so that no path runs
  // from abort to a port, and a group or tensor passed in that cycle is
  // dropped on both sides.
  logic [FLUSH_W-1:0] flush_count;
  logic flushing;
  logic holding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count <= '0;
    end else if (abort_q) begin
      flush_count <= FLUSH_W'(FLUSH_CYCLES);
    end else if (flush_count != '0 && !(flush_count == FLUSH_W'(1) && holding)) begin
      flush_count <= flush_count - 1'b1;
    end
  end

  assign flushing = abort_q || flush_count != '0;

  // groups in, numbered by parity
  logic parity;
  logic group_take;
  logic intake_valid;
  logic intake_ready;
  logic groups_room;
  intake_t intake_in;
  intake_t intake;

  assign intake_in = '{
          level: group.level,
          row: group.row,
          count: group.count,
          row_first: group.row_first,
          row_last: group.row_last,
          parity: parity,
          height: group.height,
          i_slot: group.i_slot,
          frame: group.frame.frame
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity <= 1'b0;
    end else if (group_take) begin
      parity <= !parity;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (GROUP_DEPTH),
      .payload_t(intake_t)
  ) u_groups (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_take),
      .in_ready (groups_room),
      .in_data  (intake_in),
      .out_valid(intake_valid),
      .out_ready(intake_ready || flushing),
      .out_data (intake),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign group_ready = groups_room && !flushing;
  assign group_take  = group_valid && group_ready && !abort;

  // level geometry
  logic [WIDTH_W-1:0] level_width_now;
  logic [  ROW_W-1:0] last_row;

  assign level_width_now = width_of_level[intake.level];
  assign last_row = ROW_W'(intake.height) - 1'b1;

  function automatic logic [SLOT_W-1:0] i_slot_at(
      logic [SLOT_W-1:0] slot, logic signed [SLOT_W+1:0] offset, logic [LEVEL_W-1:0] level);
    logic signed [SLOT_W+1:0] position;
    position = signed'((SLOT_W + 2)'(slot)) + offset;
    if (position < 0) position += signed'((SLOT_W + 2)'(I_DEPTH[level]));
    else if (position >= signed'((SLOT_W + 2)'(I_DEPTH[level])))
      position -= signed'((SLOT_W + 2)'(I_DEPTH[level]));
    return SLOT_W'(position);
  endfunction

  // pass planning: h preload passes at the top of a level, then one per row
  typedef logic signed [SLOT_W+1:0] offset_t;

  typedef struct packed {
    logic               preload;
    logic               first_pass;
    logic               enter_new;
    logic [ROW_W-1:0]   enter_row;
    logic [ROW_W-1:0]   leave_row;
    logic               top;
    logic               bottom;
    offset_t            offset_mid;
    offset_t            offset_up;
    offset_t            offset_down;
    logic [RING_W-1:0]  base;
    logic [WIDTH_W-1:0] width;
  } plan_t;

  // The Ix/Iy rows of a frame share the ring counters of its I rows, whose
  // base the pyramid announces at each frame start. Any number of frames can
  // start and be dropped while one frame stays in the back end, so the base is
  // copied when the back end takes its frame. That frame is always one of the
  // last two announced.
  localparam int unsigned ANNOUNCED = 2;

  dof_ring_ptr_t [ANNOUNCED-1:0] announced_base;
  logic [ANNOUNCED-1:0][FRAME_CNT_W-1:0] announced_number;
  logic [ANNOUNCED-1:0] announced_valid;
  logic back_start_q;
  logic [FRAME_CNT_W-1:0] back_frame_q;
  dof_ring_ptr_t back_base;
  logic [FRAME_CNT_W-1:0] back_number;
  logic back_found;
  dof_ring_ptr_t found_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_base   <= '0;
      announced_number <= '0;
      announced_valid  <= '0;
    end else if (frame_base_valid) begin
      if (!(announced_valid[0] && announced_number[0] == frame_base_number)) begin
        announced_base[1]   <= announced_base[0];
        announced_number[1] <= announced_number[0];
        announced_valid[1]  <= announced_valid[0];
      end
      announced_base[0]   <= frame_base;
      announced_number[0] <= frame_base_number;
      announced_valid[0]  <= 1'b1;
    end
  end

  // newest first
  always_comb begin
    back_found = 1'b0;
    found_base = '0;
    for (int entry = ANNOUNCED - 1; entry >= 0; entry--) begin
      if (announced_valid[entry] && announced_number[entry] == back_frame_q) begin
        back_found = 1'b1;
        found_base = announced_base[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_start_q <= 1'b0;
      back_frame_q <= '0;
      back_base    <= '0;
      back_number  <= '0;
    end else begin
      back_start_q <= back_start;
      if (back_start) back_frame_q <= back_frame;
      if (back_start_q) begin
        back_base   <= found_base;
        back_number <= back_frame_q;
      end
    end
  end

  logic [STEP_W-1:0] preload_step;
  logic [MAX_LEVELS-1:0][RING_W-1:0] row_base;
  logic [RING_W-1:0] frame_start_base;
  logic [ROW_W-1:0] below_row;
  offset_t rows_left;
  logic level_start;
  plan_t plan_in;
  plan_t plan;
  logic prepared;
  dof_grad_job_t job;
  logic job_push;
  logic emit_push;
  logic jobs_room;
  logic emit_room;
  logic i_job_room;
  logic leave_job_room;
  logic engine_job_room;

  assign frame_start_base = back_base[intake.level];
  assign below_row = ROW_W'(intake.row) + ROW_W'(half);
  // used only where the entering row is clamped, at most h rows on
  assign rows_left = offset_t'(last_row - ROW_W'(intake.row));
  assign level_start = intake.row_first && intake.row == '0;

  // rows of the next pass, registered to keep the slot arithmetic short
  always_comb begin
    plan_in = '0;
    plan_in.preload = level_start && preload_step < half;
    plan_in.first_pass = level_start && preload_step == '0;
    plan_in.base = plan_in.first_pass ? frame_start_base : row_base[intake.level];
    plan_in.width = level_width_now;
    if (plan_in.preload) begin
      plan_in.enter_new  = ROW_W'(preload_step) <= last_row;
      plan_in.enter_row  = plan_in.enter_new ? ROW_W'(preload_step) : last_row;
      plan_in.offset_mid = offset_t'(plan_in.enter_row);
      plan_in.leave_row  = '0;
    end else begin
      plan_in.enter_new = below_row <= last_row;
      plan_in.enter_row = plan_in.enter_new ? below_row : last_row;
      plan_in.offset_mid = plan_in.enter_new ? offset_t'(half) : rows_left;
      plan_in.leave_row = (ROW_W'(intake.row) > ROW_W'(half)) ?
          ROW_W'(intake.row) - ROW_W'(half) - 1'b1 : '0;
    end
    plan_in.top = plan_in.enter_row == '0;
    plan_in.bottom = plan_in.enter_row == last_row;
    plan_in.offset_up = plan_in.offset_mid - 1'b1;
    plan_in.offset_down = plan_in.offset_mid + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared <= 1'b0;
    end else begin
      prepared <= !flushing && intake_valid && !intake_ready && !job_push;
    end
  end

  always_ff @(posedge clk) begin
    plan <= plan_in;
  end

  always_comb begin
    job = '0;
    job.level = intake.level;
    job.width = plan.width;
    job.weight = plan.first_pass ? 3'd2 + half : 3'd1;
    job.clear = plan.first_pass;
    job.leave = !plan.preload;
    job.emit = !plan.preload;
    job.write = plan.enter_new;
    job.counter = plan.base + RING_W'(plan.enter_row);
    job.leave_counter = plan.base + RING_W'(plan.leave_row);
    job.slot_mid = i_slot_at(intake.i_slot, plan.offset_mid, intake.level);
    job.slot_up = plan.top ? job.slot_mid : i_slot_at(intake.i_slot, plan.offset_up, intake.level);
    job.slot_down = plan.bottom ? job.slot_mid :
        i_slot_at(intake.i_slot, plan.offset_down, intake.level);
  end

  assign jobs_room = i_job_room && leave_job_room && engine_job_room;
  assign job_push = !flushing && prepared && intake.row_first && jobs_room
      && (plan.preload || emit_room);
  assign emit_push = !flushing && prepared && !plan.preload && emit_room
      && (!intake.row_first || jobs_room);
  assign intake_ready = emit_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_step <= '0;
      row_base <= '0;
    end else if (flushing) begin
      preload_step <= '0;
    end else begin
      if (job_push) begin
        preload_step <= plan.preload ? preload_step + 1'b1 : '0;
        if (plan.first_pass) row_base[intake.level] <= plan.base;
      end
    end
  end

  // job queues, one per consumer
  dof_grad_job_t i_job;
  dof_grad_job_t leave_job;
  dof_grad_job_t engine_job;
  logic i_job_valid;
  logic i_job_ready;
  logic leave_job_valid;
  logic leave_job_ready;
  logic engine_job_valid;
  logic engine_job_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (FETCH_JOB_DEPTH),
      .payload_t(dof_grad_job_t)
  ) u_i_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (i_job_room),
      .in_data  (job),
      .out_valid(i_job_valid),
      .out_ready(i_job_ready || flushing),
      .out_data (i_job),
      .count    ()
  );

  dof_fifo #(
      .DEPTH    (FETCH_JOB_DEPTH),
      .payload_t(dof_grad_job_t)
  ) u_leave_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (leave_job_room),
      .in_data  (job),
      .out_valid(leave_job_valid),
      .out_ready(leave_job_ready || flushing),
      .out_data (leave_job),
      .count    ()
  );

  dof_fifo #(
      .DEPTH    (JOB_DEPTH),
      .payload_t(dof_grad_job_t)
  ) u_engine_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (engine_job_room),
      .in_data  (job),
      .out_valid(engine_job_valid),
      .out_ready(engine_job_ready || flushing),
      .out_data (engine_job),
      .count    ()
  );

  // groups waiting for their window sums
  dof_grad_emit_t emit_in;
  dof_grad_emit_t emit_head;
  logic emit_valid;
  logic emit_ready;

  assign emit_in = '{
          count: intake.count,
          parity: intake.parity,
          row_first: intake.row_first,
          row_last: intake.row_last
      };

  dof_fifo #(
      .DEPTH    (EMIT_DEPTH),
      .payload_t(dof_grad_emit_t)
  ) u_emits (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_push),
      .in_ready (emit_room),
      .in_data  (emit_in),
      .out_valid(emit_valid),
      .out_ready(emit_ready || flushing),
      .out_data (emit_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // word fetch
  localparam int unsigned MID_DEPTH = 4;
  localparam int unsigned SIDE_DEPTH = 3;

  logic mid_pop;
  logic up_pop;
  logic down_pop;
  logic leave_pop;
  logic [I_WORD_W-1:0] mid_head;
  logic [I_WORD_W-1:0] mid_next;
  logic [I_WORD_W-1:0] up_head;
  logic [I_WORD_W-1:0] down_head;
  logic [IXY_WORD_W-1:0] leave_head;
  logic [$clog2(MID_DEPTH+1)-1:0] mid_count;
  logic [$clog2(SIDE_DEPTH+1)-1:0] up_count;
  logic [$clog2(SIDE_DEPTH+1)-1:0] down_count;
  logic [$clog2(SIDE_DEPTH+1)-1:0] leave_count;

  logic [1:0] store_word_valid;
  logic [1:0] store_word_ready;
  word_req_t [1:0] store_word_req;
  logic [1:0][IXY_WORD_W-1:0] store_word_wdata;
  // port 0 reads leaving rows, port 1 only writes and never responds
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] store_rsp_valid;
  logic [1:0][IXY_WORD_W-1:0] store_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  dof_grad_fetch #(
      .word_req_t(word_req_t),
      .MID_DEPTH (MID_DEPTH),
      .SIDE_DEPTH(SIDE_DEPTH)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (flushing),
      .holding             (holding),
      .i_job_valid         (i_job_valid),
      .i_job_ready         (i_job_ready),
      .i_job               (i_job),
      .leave_job_valid     (leave_job_valid),
      .leave_job_ready     (leave_job_ready),
      .leave_job           (leave_job),
      .write_ptr           (write_ptr),
      .i_word_valid        (i_word_valid),
      .i_word_ready        (i_word_ready),
      .i_word_req          (i_word_req),
      .i_word_rsp_valid    (i_word_rsp_valid),
      .i_word_rdata        (i_word_rdata),
      .leave_word_valid    (store_word_valid[0]),
      .leave_word_ready    (store_word_ready[0]),
      .leave_word_req      (store_word_req[0]),
      .leave_word_rsp_valid(store_rsp_valid[0]),
      .leave_word_rdata    (store_rdata[0]),
      .mid_pop             (mid_pop),
      .mid_head            (mid_head),
      .mid_next            (mid_next),
      .mid_count           (mid_count),
      .up_pop              (up_pop),
      .up_head             (up_head),
      .up_count            (up_count),
      .down_pop            (down_pop),
      .down_head           (down_head),
      .down_count          (down_count),
      .leave_pop           (leave_pop),
      .leave_head          (leave_head),
      .leave_count         (leave_count)
  );

  assign store_word_wdata[0] = '0;

  // column sums
  logic column_valid;
  logic column_ready;
  dof_grad_column_t column;

  dof_grad_column #(
      .word_req_t(word_req_t),
      .MID_DEPTH (MID_DEPTH),
      .SIDE_DEPTH(SIDE_DEPTH)
  ) u_column (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (flushing),
      .job_valid       (engine_job_valid),
      .job_ready       (engine_job_ready),
      .job             (engine_job),
      .release_ptr     (release_q),
      .write_ptr       (write_ptr),
      .mid_pop         (mid_pop),
      .mid_head        (mid_head),
      .mid_next        (mid_next),
      .mid_count       (mid_count),
      .up_pop          (up_pop),
      .up_head         (up_head),
      .up_count        (up_count),
      .down_pop        (down_pop),
      .down_head       (down_head),
      .down_count      (down_count),
      .leave_pop       (leave_pop),
      .leave_head      (leave_head),
      .leave_count     (leave_count),
      .write_word_valid(store_word_valid[1]),
      .write_word_ready(store_word_ready[1]),
      .write_word_req  (store_word_req[1]),
      .write_word_data (store_word_wdata[1]),
      .column_valid    (column_valid),
      .column_ready    (column_ready || flushing),
      .column          (column)
  );

  // Ix/Iy store, window port for the warp
  /* verilator lint_off PINCONNECTEMPTY */
  dof_line_store #(
      .KIND        (STORE_GRAD),
      .PIX_W       (IXY_W),
      .PORTS       (2),
      .window_req_t(window_req_t),
      .word_req_t  (word_req_t)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (window_valid_q),
      .window_req      (window_req_q),
      .window_rsp_valid(window_rsp_valid),
      .window_rsp      (window_rsp),
      .word_valid      (store_word_valid),
      .word_ready      (store_word_ready),
      .word_req        (store_word_req),
      .word_wdata      (store_word_wdata),
      .word_rsp_valid  (store_rsp_valid),
      .word_rdata      (store_rdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // running window sums, gated by output credit
  logic [CREDIT_W-1:0] credit;
  logic sum_take;
  logic sum_valid;
  dof_grad_sum_t sum;

  dof_grad_running u_running (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flushing),
      .half        (half),
      .column_valid(column_valid),
      .column_ready(column_ready),
      .column      (column),
      .group_valid (emit_valid),
      .group_ready (emit_ready),
      .group       (emit_head),
      .sum_credit  (credit != '0),
      .sum_take    (sum_take),
      .sum_valid   (sum_valid),
      .sum         (sum)
  );

  // determinant, trace and confidence
  logic conf_valid;
  dof_tensor_t conf_tensor;

  dof_grad_conf u_conf (
      .clk         (clk),
      .rst_n       (rst_n),
      .sum_valid   (sum_valid),
      .sum         (sum),
      .tensor_valid(conf_valid),
      .tensor      (conf_tensor)
  );

  dof_tensor_t output_head;
  logic output_valid;
  logic tensor_accept;

  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (TENSOR_DEPTH),
      .payload_t(dof_tensor_t)
  ) u_tensors (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (conf_valid && !flushing),
      .in_ready (),
      .in_data  (conf_tensor),
      .out_valid(output_valid),
      .out_ready(tensor_accept || flushing),
      .out_data (output_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tensor_valid = output_valid && !flushing;
  assign tensor = output_head;
  assign tensor_accept = tensor_valid && tensor_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(TENSOR_DEPTH);
    end else if (flushing) begin
      credit <= CREDIT_W'(TENSOR_DEPTH);
    end else begin
      credit <= credit - CREDIT_W'(sum_take) + CREDIT_W'(tensor_accept);
    end
  end

`ifndef SYNTHESIS
  // an abort may withdraw a waiting group or tensor
  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid && !group_ready && !abort |=> abort || group_valid && $stable(
      group
  ));

  a_tensor_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tensor_valid && !tensor_ready && !abort |=> abort || tensor_valid && $stable(
      tensor
  ));

  a_group_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid |-> group.count != '0 && 32'(group.count) <= GROUP_PIX &&
      group.height != '0 && (group.row_first == (group.x == '0)));

  a_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit) <= TENSOR_DEPTH);

  a_no_tensor_without_group :
  assert property (@(posedge clk) disable iff (!rst_n) sum_take |-> emit_valid);

  logic [CTX_W-1:0] last_ctx;
  logic first_tensor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_tensor <= 1'b1;
    end else if (flushing) begin
      first_tensor <= 1'b1;
    end else if (tensor_accept) begin
      first_tensor <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tensor_accept) last_ctx <= tensor.ctx;
  end

  a_tensor_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tensor_accept && !first_tensor |->
      tensor.ctx == last_ctx + 1'b1 && tensor.ctx[GROUP_IDX_W-1:0] != '0 ||
      tensor.ctx == {!last_ctx[CTX_W-1], GROUP_IDX_W'(0)});

  a_quiet_while_flushing :
  assert property (@(posedge clk) disable iff (!rst_n)
      flushing |-> !group_ready && !tensor_valid && !job_push && !emit_push);

  a_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      flushing
  ) |-> !intake_valid && !i_job_valid && !leave_job_valid && !engine_job_valid && !emit_valid &&
      !column_valid && !output_valid && credit == CREDIT_W'(TENSOR_DEPTH));

  a_flush_covers_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> flushing);

  a_no_group_at_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !group_take);

  // the window check starts once a whole read latency has been sampled out of reset
  sequence s_template_out_of_reset; rst_n [* TEMPLATE_READ_LATENCY] ##1 1'b1; endsequence

  a_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_template_out_of_reset |-> window_rsp_valid == $past(
      window_valid, TEMPLATE_READ_LATENCY
  ))
  else $error("Ix/Iy window response off its latency");

  // a frame's rows start at its announced base, past every row written before
  logic [MAX_LEVELS-1:0][RING_W-1:0] written_next;
  logic [RING_W-1:0] base_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_next <= '0;
    end else if (job_push && job.write) begin
      written_next[intake.level] <= job.counter + 1'b1;
    end
  end

  assign base_lead = plan.base - written_next[intake.level];

  a_frame_base_announced :
  assert property (@(posedge clk) disable iff (!rst_n) back_start_q |-> back_found)
  else $error("back frame taken without its announced base");

  a_frame_base_of_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push && plan.first_pass |-> back_number == intake.frame);

  a_frame_base_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push && plan.first_pass |-> !base_lead[RING_W-1]
      && plan.base[$clog2(
      STORE_ROW_BANKS
  )-1:0] == '0);

  a_row_inside_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid |-> {1'b0, intake.row} <= last_row);
`endif

endmodule
