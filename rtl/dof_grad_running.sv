module dof_grad_running
  import dof_pkg::*;
  import dof_grad_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic [2:0] half,

    input  logic             column_valid,
    output logic             column_ready,
    input  dof_grad_column_t column,

    input  logic           group_valid,
    output logic           group_ready,
    input  dof_grad_emit_t group,

    input  logic          sum_credit,
    output logic          sum_take,
    output logic          sum_valid,
    output dof_grad_sum_t sum
);

  localparam int unsigned HISTORY = 2 * HALF_MAX + 1;
  localparam int unsigned COUNT_W = X_W + 2;
  localparam int unsigned DELTA_W = 32;

  typedef enum logic [1:0] {
    ROW_IDLE = 2'd0,
    ROW_LEAD = 2'd1,
    ROW_BODY = 2'd2,
    ROW_TAIL = 2'd3
  } row_state_e;

  typedef struct packed {
    logic [COLUMN_SQ_W-1:0]        xx;
    logic signed [COLUMN_XY_W-1:0] xy;
    logic [COLUMN_SQ_W-1:0]        yy;
  } sums_t;

  // The row is summed as a stream of column sums with the edge columns
  // repeated: h+1 copies of the first, then the rest, then h copies of the
  // last. Every element is one step; windows complete from element 2h on.
  row_state_e state;
  logic [2:0] repeat_left;
  logic [COUNT_W-1:0] element;
  logic hold_last;
  sums_t hold;
  sums_t history[HISTORY];
  logic [GROUP_IDX_W-1:0] emit_index;

  sums_t element_value;
  sums_t leaving;
  logic source_ok;
  logic emitting;
  logic step;
  logic [COUNT_W-1:0] window_full;
  logic [3:0] history_tap;

  assign history_tap = {half, 1'b0};
  assign window_full = COUNT_W'(history_tap);

  always_comb begin
    case (state)
      ROW_IDLE, ROW_BODY: begin
        source_ok = column_valid;
        element_value = '{xx: column.xx, xy: column.xy, yy: column.yy};
      end
      default: begin
        source_ok = 1'b1;
        element_value = hold;
      end
    endcase
  end

  assign emitting = element >= window_full;
  assign step = !clear && source_ok && (!emitting || (group_valid && sum_credit));
  assign column_ready = step && (state == ROW_IDLE || state == ROW_BODY);
  assign sum_take = step && emitting;
  assign group_ready = sum_take && 32'(emit_index) == 32'(group.count) - 1;
  // half stays within HALF_MAX, and the guard gives the spare codes a defined read
  always_comb begin
    leaving = '0;
    if (element > window_full) begin
      if (32'(history_tap) < HISTORY) leaving = history[history_tap];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ROW_IDLE;
      repeat_left <= '0;
      element <= '0;
      hold_last <= 1'b0;
      emit_index <= '0;
    end else if (clear) begin
      state <= ROW_IDLE;
      repeat_left <= '0;
      element <= '0;
      hold_last <= 1'b0;
      emit_index <= '0;
    end else begin
      if (step) begin
        element <= element + 1'b1;
        case (state)
          ROW_IDLE: begin
            element <= COUNT_W'(1);
            hold_last <= column.last;
            repeat_left <= half;
            state <= ROW_LEAD;
          end
          ROW_LEAD: begin
            repeat_left <= repeat_left - 1'b1;
            if (repeat_left == 3'd1) begin
              if (hold_last) begin
                repeat_left <= half;
                state <= ROW_TAIL;
              end else begin
                state <= ROW_BODY;
              end
            end
          end
          ROW_BODY: begin
            if (column.last) begin
              repeat_left <= half;
              state <= ROW_TAIL;
            end
          end
          default: begin
            repeat_left <= repeat_left - 1'b1;
            if (repeat_left == 3'd1) begin
              element <= '0;
              state   <= ROW_IDLE;
            end
          end
        endcase
      end
      if (sum_take) begin
        emit_index <= group_ready ? '0 : emit_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (column_ready) hold <= element_value;
    if (step) begin
      history[0] <= element_value;
      for (int index = 1; index < HISTORY; index++) begin
        history[index] <= history[index-1];
      end
    end
  end

  // window changes
  logic h1_valid;
  logic h1_emit;
  logic h1_clear;
  logic [CTX_W-1:0] h1_ctx;
  logic signed [DELTA_W-1:0] h1_xx;
  logic signed [DELTA_W-1:0] h1_xy;
  logic signed [DELTA_W-1:0] h1_yy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
      h1_emit  <= 1'b0;
    end else begin
      h1_valid <= step;
      h1_emit  <= sum_take;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      h1_clear <= state == ROW_IDLE;
      h1_ctx <= {group.parity, emit_index};
      h1_xx <= DELTA_W'(element_value.xx) - DELTA_W'(leaving.xx);
      h1_xy <= DELTA_W'(element_value.xy) - DELTA_W'(leaving.xy);
      h1_yy <= DELTA_W'(element_value.yy) - DELTA_W'(leaving.yy);
    end
  end

  // running window sums
  logic [G_W-1:0] total_xx;
  logic signed [G_W-1:0] total_xy;
  logic [G_W-1:0] total_yy;
  logic [CTX_W-1:0] total_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= h1_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (h1_valid) begin
      total_xx  <= (h1_clear ? '0 : total_xx) + G_W'(h1_xx);
      total_xy  <= (h1_clear ? '0 : total_xy) + G_W'(h1_xy);
      total_yy  <= (h1_clear ? '0 : total_yy) + G_W'(h1_yy);
      total_ctx <= h1_ctx;
    end
  end

  assign sum = '{gxx: total_xx, gxy: total_xy, gyy: total_yy, ctx: total_ctx};

`ifndef SYNTHESIS
  a_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !column_ready && !group_ready && !sum_take);

  a_half_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) half <= 3'(HALF_MAX));

  a_row_starts_at_first_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      column_ready && state == ROW_IDLE |-> column.first);

  a_first_column_only_at_row_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      column_ready && state == ROW_BODY |-> !column.first);

  a_no_sum_without_group :
  assert property (@(posedge clk) disable iff (!rst_n) sum_take |-> group_valid);

  a_group_starts_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_take && emit_index == '0 && element == window_full |-> group.row_first);

  a_row_ends_with_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_ready && group.row_last |-> state == ROW_TAIL && repeat_left == 3'd1);
`endif

endmodule
