module dof_sched_release
  import dof_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         frame_start,
    input  logic                                         running,
    input  logic                                         frame_end,
    input  logic          [  LEVELS_W-1:0]               levels,
    input  logic          [           2:0]               half,
    input  logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights,
    input  logic          [MAX_LEVELS-1:0][HEIGHT_W-1:0] done_rows,
    input  dof_ring_ptr_t                                i_base,
    input  dof_ring_ptr_t                                j_base,
    input  dof_ring_ptr_t                                i_saved_ptr,
    input  logic                                         next_valid,
    input  dof_ring_ptr_t                                next_base,
    output dof_ring_ptr_t                                i_release_ptr,
    output dof_ring_ptr_t                                grad_release_ptr,
    output dof_ring_ptr_t                                j_release_ptr
);

  localparam int unsigned DISTANCE_W = HEIGHT_W + 1;

  typedef logic [DISTANCE_W-1:0] offset_t;
  typedef logic [RING_W-1:0] ring_t;

  // rows below the oldest row that a future pixel can reference
  function automatic offset_t behind(logic [HEIGHT_W-1:0] done, offset_t lag);
    return (DISTANCE_W'(done) > lag) ? DISTANCE_W'(done) - lag : '0;
  endfunction

  function automatic offset_t rounded(logic [HEIGHT_W-1:0] rows);
    return (DISTANCE_W'(rows) + DISTANCE_W'(7)) & ~DISTANCE_W'(7);
  endfunction

  // offsets from the frame base
  offset_t       [MAX_LEVELS-1:0] i_offset;
  offset_t       [MAX_LEVELS-1:0] grad_offset;
  offset_t       [MAX_LEVELS-1:0] j_offset;
  logic                           valid_offset;
  logic          [MAX_LEVELS-1:0] level_held;
  logic                           idle;
  logic                           next_held;
  dof_ring_ptr_t                  next_held_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_offset       <= '0;
      grad_offset    <= '0;
      j_offset       <= '0;
      valid_offset   <= 1'b0;
      level_held     <= '0;
      idle           <= 1'b1;
      next_held      <= 1'b0;
      next_held_base <= '0;
    end else begin
      valid_offset   <= running && !frame_start;
      idle           <= !running;
      next_held      <= next_valid;
      next_held_base <= next_base;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        level_held[level] <= 1'b0;
        if (level >= int'(levels) || frame_start) begin
          i_offset[level]    <= '0;
          grad_offset[level] <= '0;
          j_offset[level]    <= '0;
        end else if (done_rows[level] == level_heights[level] || frame_end) begin
          i_offset[level]    <= rounded(level_heights[level]);
          grad_offset[level] <= rounded(level_heights[level]);
          j_offset[level]    <= rounded(level_heights[level]);
        end else begin
          level_held[level] <= 1'b1;
          i_offset[level] <= behind(done_rows[level], DISTANCE_W'(half) + 1'b1);
          grad_offset[level] <= behind(done_rows[level], DISTANCE_W'(half));
          j_offset[level] <= behind(
              done_rows[level], DISTANCE_W'(half) + DISTANCE_W'(v_rows(level))
          );
        end
      end
    end
  end

  // ring counters
  // A level of I that the back frame has finished or does not use is released
  // up to the oldest frame still queued for the back end, or with none queued
  // up to the rows the pyramid has finished, so that the rows of a dropped
  // frame are freed at its drop. The gradient pointer stays on the back
  // frame, whose rows alone fill that ring. The J pointer stays there too,
  // because the band can still hold the entry of a dropped frame after the
  // drop.
  dof_ring_ptr_t i_reference;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_reference      <= '0;
      grad_release_ptr <= '0;
      j_release_ptr    <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        if (valid_offset) begin
          grad_release_ptr[level] <= i_base[level] + ring_t'(grad_offset[level]);
          j_release_ptr[level]    <= j_base[level] + ring_t'(j_offset[level]);
        end

        if (valid_offset && level_held[level]) begin
          i_reference[level] <= i_base[level] + ring_t'(i_offset[level]);
        end else if ((valid_offset || idle) && next_held) begin
          i_reference[level] <= next_held_base[level];
        end else if (valid_offset || idle) begin
          i_reference[level] <= i_saved_ptr[level];
        end
      end
    end
  end

  // an I row also waits for its pyramid write data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_release_ptr <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        ring_t difference;
        difference = i_reference[level] - i_saved_ptr[level];
        i_release_ptr[level] <= difference[RING_W-1] ? i_reference[level] : i_saved_ptr[level];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_checks
    ring_t i_previous;
    ring_t grad_previous;
    ring_t j_previous;
    ring_t i_step;
    ring_t grad_step;
    ring_t j_step;

    always_ff @(posedge clk) begin
      i_previous    <= i_release_ptr[level];
      grad_previous <= grad_release_ptr[level];
      j_previous    <= j_release_ptr[level];
    end

    assign i_step    = i_release_ptr[level] - i_previous;
    assign grad_step = grad_release_ptr[level] - grad_previous;
    assign j_step    = j_release_ptr[level] - j_previous;

    a_i_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !i_step[RING_W-1]);

    a_grad_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !grad_step[RING_W-1]);

    a_j_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) !j_step[RING_W-1]);

    a_done_in_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        running && !frame_start && level < int'(levels) |-> done_rows[level] <= level_heights[level]);
  end
`endif

endmodule
