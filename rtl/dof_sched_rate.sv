module dof_sched_rate
  import dof_pkg::*;
#(
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_MAX + 1),
    localparam int unsigned LOOP_SLOTS_W = 6
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic [    LEVELS_W-1:0]              levels,
    input  logic [      ITER_W-1:0]              iterations,
    input  logic [SLOT_COUNT_W-1:0]              slot_length,
    input  logic [LOOP_SLOTS_W-1:0]              pass_slots,
    input  logic [  MAX_LEVELS-1:0][WIDTH_W-1:0] level_widths,
    output logic [            23:0]              line_cycles
);

  localparam int unsigned TOTAL_W = 32;

  typedef enum logic [2:0] {
    RATE_IDLE,
    RATE_GROUPS,
    RATE_LAST_GROUP,
    RATE_MULTIPLY,
    RATE_ROUND,
    RATE_MAINTENANCE,
    RATE_SCALE,
    RATE_DONE
  } rate_state_e;

  rate_state_e                    state;
  logic        [     LEVEL_W-1:0] level;
  logic        [     WIDTH_W-1:0] remaining;
  logic        [      ITER_W-1:0] pass;
  logic        [SLOT_COUNT_W-1:0] step;
  logic        [     TOTAL_W-1:0] slots;
  logic        [     TOTAL_W-1:0] cycles;
  logic        [     TOTAL_W-1:0] term;
  logic        [     TOTAL_W-1:0] rounding;
  logic        [       LEVEL_W:0] shift;
  logic        [     WIDTH_W-1:0] group_count;
  logic        [     WIDTH_W-1:0] group_slots;

  // slots of one pass of the next group, scaled to the finest row spacing
  assign group_count = (remaining > WIDTH_W'(GROUP_PIX)) ? WIDTH_W'(GROUP_PIX) : remaining;
  assign group_slots = (pass != iterations && WIDTH_W'(pass_slots) > group_count) ?
      WIDTH_W'(pass_slots) : group_count;
  assign shift = (LEVEL_W + 1)'(levels) - 1'b1 - (LEVEL_W + 1)'(level);

  // Slots of every level are summed in units of one coarsest row, each level
  // weighted by its rows per coarsest row, and the sum is scaled back to one
  // input line at the end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RATE_IDLE;
      level       <= '0;
      remaining   <= '0;
      pass        <= '0;
      step        <= '0;
      slots       <= '0;
      cycles      <= '0;
      term        <= '0;
      rounding    <= '0;
      line_cycles <= '0;
    end else begin
      case (state)
        RATE_IDLE: begin
          if (start) begin
            state     <= RATE_GROUPS;
            level     <= '0;
            remaining <= level_widths[0];
            pass      <= ITER_W'(1);
            slots     <= '0;
            term      <= '0;
            rounding  <= (TOTAL_W'(1) << (levels - 1'b1)) - 1'b1;
          end
        end
        RATE_GROUPS: begin
          term  <= TOTAL_W'(group_slots) << shift;
          slots <= slots + term;
          if (pass != iterations) begin
            pass <= pass + 1'b1;
          end else begin
            pass <= ITER_W'(1);
            if (remaining > WIDTH_W'(GROUP_PIX)) begin
              remaining <= remaining - WIDTH_W'(GROUP_PIX);
            end else if (LEVELS_W'(level) + 1'b1 < levels) begin
              level     <= level + 1'b1;
              remaining <= level_widths[level+1'b1];
            end else begin
              state <= RATE_LAST_GROUP;
            end
          end
        end
        RATE_LAST_GROUP: begin
          slots  <= slots + term;
          state  <= RATE_MULTIPLY;
          step   <= '0;
          cycles <= '0;
        end
        RATE_MULTIPLY: begin
          cycles <= cycles + slots;
          step   <= step + 1'b1;
          if (step + 1'b1 == slot_length) begin
            state <= RATE_ROUND;
          end
        end
        RATE_ROUND: begin
          slots <= slots + TOTAL_W'(GROUP_PIX - 1);
          state <= RATE_MAINTENANCE;
        end
        RATE_MAINTENANCE: begin
          cycles <= cycles + (slots >> GROUP_IDX_W);
          state  <= RATE_SCALE;
        end
        RATE_SCALE: begin
          cycles <= cycles + rounding;
          state  <= RATE_DONE;
        end
        RATE_DONE: begin
          line_cycles <= 24'(cycles >> (levels - 1'b1));
          state       <= RATE_IDLE;
        end
        default: state <= RATE_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_levels_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> levels != '0 && levels <= LEVELS_W'(MAX_LEVELS));

  a_slot_cycles_valid :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_length >= SLOT_COUNT_W'(2));
`endif

endmodule
