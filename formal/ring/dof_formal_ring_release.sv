module dof_formal_ring_release
  import dof_pkg::*;
#(
    parameter  int unsigned FRAMES      = 1,
    parameter  int unsigned GRANT_WAIT  = 4,
    parameter  int unsigned FRONT_WAIT  = 10,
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
    input logic                                       credit_restore,
    input dof_ring_ptr_t                              i_saved_ptr
);

  `include "dof_formal_front_env.svh"

  // Each frame starts every level at the multiple of eight after the rows of
  // the frame before, and a level that a frame leaves unused keeps its base.
  // The rows counted are those the scheduler takes as the frame height.
  typedef logic [RING_W-1:0] ring_t;

  function automatic ring_t round_eight(ring_t count);
    return (count + ring_t'(7)) & ~ring_t'(7);
  endfunction

  dof_ring_ptr_t            end_base;
  logic                     base_known;
  logic                     ended;
  logic [1:0]               since_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_known <= 1'b0;
    end else if (frame_start || FRAMES == 0 && !base_known) begin
      base_known <= 1'b1;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        end_base[level] <= (level < int'(levels)) ?
            round_eight(i_base[level] + ring_t'(level_heights[level])) : i_base[level];
      end
    end
  end

  // The first frame after reset starts at zero, as the pyramid places it.
  // The scheduler loads the next configuration two or more cycles after a
  // frame ends, once the release unit has taken the end of the frame.
  always_comb begin
    if (frame_start) begin
      assume (i_base == (base_known ? end_base : '0));
    end
    if (ended && since_end < 2'd2) begin
      assume (config_held);
    end
  end

  // The pyramid has sent the rows below the saved pointer to the memory. The
  // pointer only advances, can still be on rows of an earlier frame, and
  // never passes the rows written into the I store for the frame running or
  // next to run.
  dof_ring_ptr_t held_saved;
  dof_ring_ptr_t frame_base;

  // base of the frame running or next to run
  assign frame_base = !base_known ? '0 : running ? i_base : end_base;

  always_ff @(posedge clk) begin
    held_saved <= i_saved_ptr;
  end

  always_comb begin
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      ring_t behind_base;
      ring_t ahead_write;
      ring_t saved_step;
      saved_step = i_saved_ptr[level] - held_saved[level];
      if (!rst_n) begin
        assume (i_saved_ptr[level] == '0);
      end else begin
        assume (!saved_step[RING_W-1]);
      end
      behind_base = frame_base[level] - i_saved_ptr[level];
      ahead_write = i_saved_ptr[level] - (frame_base[level] + RING_W'(i_have[level]));
      assume (ahead_write == '0 || ahead_write[RING_W-1]);
      assume (!behind_base[RING_W-1] || behind_base == '0 || -behind_base <= ring_t'(64));
      assume (behind_base[RING_W-1] || behind_base <= (base_known ? ring_t'(64) : '0));
    end
  end

  // The release unit runs as the scheduler drives it. A frame runs until
  // hold starts, and the first cycle of hold ends or aborts it. The next
  // frame counts as queued from that cycle until it starts.
  dof_ring_ptr_t i_release_ptr;
  dof_ring_ptr_t grad_release_ptr;
  dof_ring_ptr_t j_release_ptr;
  logic          release_end;

  assign release_end = running && hold;

  dof_sched_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .running         (running),
      .frame_end       (release_end),
      .levels          (levels),
      .half            (half),
      .level_heights   (level_heights),
      .done_rows       (done_rows),
      .i_base          (i_base),
      .j_base          (i_base),
      .i_saved_ptr     (i_saved_ptr),
      .next_valid      (!running || hold),
      .next_base       (base_known ? end_base : '0),
      .i_release_ptr   (i_release_ptr),
      .grad_release_ptr(grad_release_ptr),
      .j_release_ptr   (j_release_ptr)
  );

  // Every row from the oldest row not done on is granted or still to come, and
  // reads I and gradient rows from h above it and J rows from V_l + h above.
  // Rows below those can be released, and no others.
  function automatic logic not_past(ring_t pointer, ring_t limit);
    ring_t distance;
    distance = limit - pointer;
    return !distance[RING_W-1];
  endfunction

  // a level with every row done holds no row of the frame
  function automatic ring_t lowest(logic [HEIGHT_W-1:0] done, logic [HEIGHT_W-1:0] rows,
                                   int unsigned reach);
    if (done == rows) begin
      return round_eight(ring_t'(rows));
    end
    return (32'(done) > reach) ? ring_t'(32'(done) - reach) : '0;
  endfunction

  dof_ring_ptr_t         held_i_release;
  dof_ring_ptr_t         held_grad_release;
  dof_ring_ptr_t         held_j_release;

  always_ff @(posedge clk) begin
    held_i_release    <= i_release_ptr;
    held_grad_release <= grad_release_ptr;
    held_j_release    <= j_release_ptr;
    if (!rst_n) begin
      ended     <= 1'b0;
      since_end <= '0;
    end else begin
      if (frame_start) begin
        ended <= 1'b0;
      end else if (release_end) begin
        ended <= 1'b1;
      end
      since_end <= release_end ? '0 : (since_end == 2'd3) ? since_end : since_end + 1'b1;
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_held
    logic  in_use;
    ring_t i_limit;
    ring_t grad_limit;
    ring_t j_limit;

    assign in_use = level < int'(levels) && running && !hold;
    assign i_limit = i_base[level] + lowest(done_rows[level], level_heights[level], int'(half));
    assign grad_limit = i_base[level] + lowest(done_rows[level], level_heights[level], int'(half));
    assign j_limit = i_base[level] + lowest(done_rows[level], level_heights[level], int'(half) + v_rows(level));

    p_i_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_use || not_past(i_release_ptr[level], i_limit));
    p_grad_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_use || not_past(grad_release_ptr[level], grad_limit));
    p_j_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_use || not_past(j_release_ptr[level], j_limit));

    // an I row also waits until the pyramid has sent it to the memory
    p_i_saved :
    assert property (@(posedge clk) disable iff (!rst_n) not_past(i_release_ptr[level], i_saved_ptr[level]));

    // pointers only advance, across frames too
    p_release_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        !base_known || not_past(held_i_release[level], i_release_ptr[level])
        && not_past(held_grad_release[level], grad_release_ptr[level])
        && not_past(held_j_release[level], j_release_ptr[level]));

    // Two cycles after a frame ends every row of it is released, which leaves
    // the pointers on the base of the next frame. The I pointer also waits
    // for the pyramid.
    p_release_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ended || running || since_end < 2'd2
        || grad_release_ptr[level] == end_base[level] && j_release_ptr[level] == end_base[level]
        && not_past(i_release_ptr[level], end_base[level]));
    // invariants that carry the induction: the offsets of the release unit
    // against the rows done, and the pointers against the offsets
    ring_t i_reach;
    ring_t grad_reach;
    ring_t j_reach;
    ring_t i_behind;
    ring_t grad_behind;
    ring_t j_behind;

    assign i_reach = lowest(done_rows[level], level_heights[level], int'(half) + 1);
    assign grad_reach = lowest(done_rows[level], level_heights[level], int'(half));
    assign j_reach = lowest(done_rows[level], level_heights[level], int'(half) + v_rows(level));
    assign i_behind = u_release.i_reference[level] - i_base[level];
    assign grad_behind = grad_release_ptr[level] - i_base[level];
    assign j_behind = j_release_ptr[level] - i_base[level];

    ring_t rounded;

    assign rounded = round_eight(ring_t'(level_heights[level]));

    p_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!base_known || running != ended && end_base[level][2:0] == '0)
        && (!running || i_base[level][2:0] == '0) && (!running || end_base[level] ==
        ((level < int'(levels)) ? i_base[level] + rounded : i_base[level])));
    p_offsets :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || frame_start || ((level < int'(levels)) ?
        ring_t'(u_release.i_offset[level]) <= i_reach
        && ring_t'(u_release.grad_offset[level]) <= grad_reach
        && ring_t'(u_release.j_offset[level]) <= j_reach
        : u_release.i_offset[level] == '0 && u_release.grad_offset[level] == '0
        && u_release.j_offset[level] == '0));
    // A finished or unused level follows the saved pointer.
    p_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        !running || (i_behind <= ring_t'(u_release.i_offset[level])
        || !u_release.level_held[level] && not_past(u_release.i_reference[level], i_saved_ptr[level]))
        && grad_behind <= ring_t'(u_release.grad_offset[level])
        && j_behind <= ring_t'(u_release.j_offset[level]));
    p_reference_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        not_past(i_release_ptr[level], u_release.i_reference[level]));
    p_end_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        !base_known || !ended || since_end != '0 || u_release.valid_offset
        && ((level < int'(levels)) ? i_base[level] + rounded == end_base[level]
        && ring_t'(u_release.i_offset[level]) == rounded
        && ring_t'(u_release.grad_offset[level]) == rounded
        && ring_t'(u_release.j_offset[level]) == rounded
        : i_base[level] == end_base[level] && u_release.i_offset[level] == '0
        && u_release.grad_offset[level] == '0 && u_release.j_offset[level] == '0));
    p_end_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !base_known || !ended || since_end == '0
        || u_release.i_reference[level] == end_base[level] && !u_release.valid_offset);
    p_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        base_known || u_release.i_reference[level] == '0 && j_release_ptr[level] == '0
        && grad_release_ptr[level] == '0 && !u_release.valid_offset);
  end

  // reach: rows released inside a frame, and a frame started on the
  // pointers that the frame before it left
  c_rows_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && grad_release_ptr[0] != i_base[0]);
  c_next_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && base_known && j_release_ptr[0] == end_base[0] && end_base[0] != '0);

endmodule
