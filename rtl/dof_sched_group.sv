module dof_sched_group
  import dof_pkg::*;
#(
    localparam int unsigned TABLE_ROWS  = SLOT_MAX * WARP_ROWS + 1,
    localparam int unsigned GRAD_SLOT_W = $clog2(GRAD_ROWS)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            frame_start,
    input  logic                                            flush,
    input  logic          [           2:0]                  half,
    input  logic          [MAX_LEVELS-1:0][    WIDTH_W-1:0] level_widths,
    input  logic          [MAX_LEVELS-1:0][   HEIGHT_W-1:0] level_heights,
    input  dof_ring_ptr_t                                   i_base,
    input  logic          [MAX_LEVELS-1:0][     SLOT_W-1:0] i_base_slot,
    input  dof_frame_t                                      frame,
    input  logic                                            row_valid,
    output logic                                            row_ready,
    input  logic          [   LEVEL_W-1:0]                  row_level,
    input  logic          [       Y_W-1:0]                  row_index,
    output logic                                            group_valid,
    input  logic                                            group_ready,
    output dof_group_t                                      group,
    output logic          [TABLE_ROWS-1:0][     SLOT_W-1:0] group_i_slot,
    output logic          [TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] group_grad_slot
);

  localparam int unsigned DELTA_W = $clog2(TABLE_ROWS + 1) + 2;
  localparam int unsigned SUM_W = SLOT_W + 2;
  localparam int unsigned SETTLE = 4;

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic [SLOT_W-1:0] ring_depth(logic [LEVEL_W-1:0] level);
    logic [SLOT_W-1:0] depth;
    depth = '0;
    for (int unsigned index = 0; index < MAX_LEVELS; index++) begin
      if (level == LEVEL_W'(index)) depth = SLOT_W'(i_rows(index));
    end
    return depth;
  endfunction

  logic                                 row_active;
  logic   [            2:0]             settle;
  logic   [    LEVEL_W-1:0]             level;
  logic   [        Y_W-1:0]             row;
  logic   [        X_W-1:0]             x;
  logic   [    WIDTH_W-1:0]             width;
  logic   [   HEIGHT_W-1:0]             height;
  logic   [ MAX_LEVELS-1:0][SLOT_W-1:0] row_slot;
  logic   [     SLOT_W-1:0]             slot_of_row;
  logic   [     SLOT_W-1:0]             depth;
  logic   [GRAD_SLOT_W-1:0]             grad_of_row;
  delta_t [ TABLE_ROWS-1:0]             delta;
  logic                                 take_row;
  logic                                 last_group;
  logic   [    WIDTH_W-1:0]             remaining;

  assign row_ready = !row_active;
  assign take_row  = row_valid && row_ready && !flush;

  // granted row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_active <= 1'b0;
      settle     <= '0;
      level      <= '0;
      row        <= '0;
      x          <= '0;
      width      <= '0;
      height     <= '0;
    end else if (flush || frame_start) begin
      row_active <= 1'b0;
      settle     <= '0;
    end else if (take_row) begin
      row_active <= 1'b1;
      settle     <= 3'(SETTLE);
      level      <= row_level;
      row        <= row_index;
      x          <= '0;
      width      <= level_widths[row_level];
      height     <= level_heights[row_level];
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end else if (group_valid && group_ready) begin
      if (last_group) begin
        row_active <= 1'b0;
      end
      x <= x + X_W'(GROUP_PIX);
    end
  end

  // ring slot of each level's next row, stepped once per granted row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_slot    <= '0;
      slot_of_row <= '0;
      grad_of_row <= '0;
      depth       <= '0;
    end else if (frame_start) begin
      row_slot <= i_base_slot;
    end else if (take_row) begin
      logic [SLOT_W-1:0] level_depth;
      level_depth = ring_depth(row_level);
      slot_of_row <= row_slot[row_level];
      grad_of_row <= GRAD_SLOT_W'(i_base[row_level] + RING_W'(row_index));
      depth <= level_depth;
      if (row_slot[row_level] == level_depth - 1'b1) begin
        row_slot[row_level] <= '0;
      end else begin
        row_slot[row_level] <= row_slot[row_level] + 1'b1;
      end
    end
  end

  // Window rows are clamped to the level, as offsets from the pixel row. The
  // entries past the window of a narrow W repeat its last row, because a row
  // below it may not have arrived yet and the warp reads every entry.
  typedef logic signed [HEIGHT_W+1:0] position_t;

  position_t top_row;
  position_t room;
  position_t last_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_row     <= '0;
      room        <= '0;
      last_offset <= '0;
    end else begin
      top_row     <= $signed({2'b00, row}) - position_t'(half);
      room        <= $signed({2'b00, height}) - $signed({2'b00, row}) - position_t'(1);
      last_offset <= (room < position_t'(half)) ? room : position_t'(half);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta <= '0;
    end else begin
      for (int unsigned entry = 0; entry < TABLE_ROWS; entry++) begin
        delta_t offset;
        offset = DELTA_W'(entry) - DELTA_W'(half);
        if (top_row + position_t'(entry) < 0) begin
          delta[entry] <= -DELTA_W'(row);
        end else if (position_t'(offset) > last_offset) begin
          delta[entry] <= DELTA_W'(last_offset);
        end else begin
          delta[entry] <= offset;
        end
      end
    end
  end

  // ring slots of the window rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_i_slot    <= '0;
      group_grad_slot <= '0;
    end else begin
      for (int unsigned entry = 0; entry < TABLE_ROWS; entry++) begin
        sum_t sum;
        sum = sum_t'(slot_of_row) + sum_t'(delta[entry]);
        if (sum < 0) begin
          group_i_slot[entry] <= SLOT_W'(sum + sum_t'(depth));
        end else if (sum >= sum_t'(depth)) begin
          group_i_slot[entry] <= SLOT_W'(sum - sum_t'(depth));
        end else begin
          group_i_slot[entry] <= SLOT_W'(sum);
        end
        group_grad_slot[entry] <= grad_of_row + GRAD_SLOT_W'(delta[entry]);
      end
    end
  end

  // groups of the row
  assign remaining   = width - WIDTH_W'(x);
  assign last_group  = remaining <= WIDTH_W'(GROUP_PIX);
  // the group stays on offer in the first cycle of a flush, where the owner
  // of the port drops it, so that no path runs from the abort to the port
  assign group_valid = row_active && settle == '0;

  always_comb begin
    group            = '0;
    group.level      = level;
    group.row        = row;
    group.x          = x;
    group.count      = last_group ? (GROUP_IDX_W + 1)'(remaining) : (GROUP_IDX_W + 1)'(GROUP_PIX);
    group.row_first  = x == '0;
    group.row_last   = last_group;
    group.level_last = last_group && (row == Y_W'(height - 1'b1));
    group.frame      = frame;
  end

`ifndef SYNTHESIS
  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid && !group_ready && !flush |=> flush || group_valid && $stable(
      group
  ));

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid |-> group.count != '0 && group.count <= (GROUP_IDX_W + 1)'(GROUP_PIX));

  a_row_in_level :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid |-> group.row < Y_W'(height));

  a_slots_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid |-> group_i_slot[0] < depth && group_i_slot[TABLE_ROWS-1] < depth);

  // taken row, groups accepted and cycles since the take
  localparam int unsigned CHECK_COUNT_W = 8;
  localparam int unsigned CHECK_SETTLE = 4;

  logic                     check_take;
  logic                     check_accept;
  logic                     check_active;
  logic [      LEVEL_W-1:0] check_level;
  logic [          Y_W-1:0] check_row;
  logic [CHECK_COUNT_W-1:0] check_groups;
  logic [CHECK_COUNT_W-1:0] check_age;
  logic [      WIDTH_W-1:0] check_width;
  logic [CHECK_COUNT_W-1:0] check_row_groups;
  logic [      WIDTH_W-1:0] check_x;
  logic [    GROUP_IDX_W:0] check_count;

  assign check_take   = row_valid && row_ready && !flush && !frame_start;
  assign check_accept = group_valid && group_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_active <= 1'b0;
      check_level  <= '0;
      check_row    <= '0;
      check_groups <= '0;
      check_age    <= '0;
    end else if (flush || frame_start) begin
      check_active <= 1'b0;
    end else if (check_take) begin
      check_active <= 1'b1;
      check_level  <= row_level;
      check_row    <= row_index;
      check_groups <= '0;
      check_age    <= '0;
    end else if (check_active) begin
      if (check_age != '1) begin
        check_age <= check_age + 1'b1;
      end
      if (check_accept) begin
        check_groups <= check_groups + 1'b1;
        if (group.row_last) begin
          check_active <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    check_width = level_widths[check_level];
    check_row_groups = CHECK_COUNT_W'((check_width + WIDTH_W'(GROUP_PIX - 1)) >> GROUP_IDX_W);
    check_x = WIDTH_W'(check_groups) << GROUP_IDX_W;
    check_count = (check_x + WIDTH_W'(GROUP_PIX) >= check_width) ?
        (GROUP_IDX_W + 1)'(check_width - check_x) : (GROUP_IDX_W + 1)'(GROUP_PIX);
  end

  a_group_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid |-> check_active && group.level == check_level && group.row == check_row
      && WIDTH_W'(group.x) == check_x && group.count == check_count
      && group.row_first == (check_groups == '0)
      && group.row_last == (check_groups + 1'b1 == check_row_groups))
  else $error("group %0d of row %0d out of shape", check_groups, check_row);

  a_group_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active && !flush |-> group_valid == (check_age >= CHECK_COUNT_W'(CHECK_SETTLE)))
  else $error("group offered %0d cycles after its row was taken", check_age + 1'b1);

  a_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_ready == !check_active)
  else $error("row ready does not follow the last group of the row");
`endif

endmodule
