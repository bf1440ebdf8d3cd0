module dof_post_median
  import dof_pkg::*;
#(
    parameter type word_t = dof_word_t
) (
    input logic               clk,
    input logic               rst_n,
    input logic [WIDTH_W-1:0] width,
    input logic               abort,
    input logic               discard,
    input logic               row_free,

    input logic  in_valid,
    input word_t in_word,
    input logic  in_line_end,
    input logic  in_frame_end,

    output logic  out_valid,
    output word_t out_word,
    output logic  out_line_end,
    output logic  out_frame_end,
    output logic  out_credit,
    output logic  first_row_done,
    output logic  busy
);

  localparam int unsigned WINDOW = 9;

  // one entry per column holds the two rows above the incoming one
  typedef struct packed {
    word_t older;
    word_t newer;
  } entry_t;

  typedef struct packed {
    word_t top;
    word_t middle;
    word_t bottom;
  } column_t;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_WAIT,
    FLUSH_READ,
    FLUSH_GAP
  } flush_e;

  flush_e           flush_state;
  logic   [X_W-1:0] column;
  logic   [    1:0] rows_seen;
  logic             last_column;
  logic             flush_read;
  logic             read_valid;
  logic             read_line_end;

  assign last_column   = WIDTH_W'(column) == width - 1'b1;
  assign flush_read    = flush_state == FLUSH_READ && !abort;
  assign read_valid    = in_valid || flush_read;
  assign read_line_end = in_valid ? in_line_end : last_column;

  // The last row is emitted by a sweep over the stored rows once a flow row
  // buffer is free, two cycles a column like the results.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state    <= FLUSH_IDLE;
      column         <= '0;
      rows_seen      <= '0;
      first_row_done <= 1'b0;
    end else if (discard) begin
      flush_state    <= FLUSH_IDLE;
      column         <= '0;
      rows_seen      <= '0;
      first_row_done <= 1'b0;
    end else begin
      first_row_done <= in_valid && in_line_end && rows_seen == '0;
      if (read_valid) begin
        column <= read_line_end ? '0 : column + 1'b1;
      end
      if (in_valid && in_line_end && rows_seen != 2'd2) begin
        rows_seen <= rows_seen + 1'b1;
      end
      case (flush_state)
        FLUSH_IDLE: begin
          if (in_valid && in_frame_end) begin
            flush_state <= FLUSH_WAIT;
          end
        end
        FLUSH_WAIT: begin
          if (!abort && !busy && row_free) begin
            flush_state <= FLUSH_READ;
          end
        end
        FLUSH_READ: begin
          if (flush_read) begin
            flush_state <= last_column ? FLUSH_IDLE : FLUSH_GAP;
            if (last_column) begin
              rows_seen <= '0;
            end
          end
        end
        FLUSH_GAP: begin
          flush_state <= FLUSH_READ;
        end
        default: flush_state <= FLUSH_IDLE;
      endcase
    end
  end

  // fetch of the stored column
  logic             fetch_valid;
  logic             fetch_write;
  logic             fetch_first;
  logic             fetch_line_end;
  logic             fetch_frame_end;
  logic             fetch_emit;
  logic             fetch_top;
  logic   [X_W-1:0] fetch_column;
  word_t            fetch_word;
  entry_t           stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid     <= 1'b0;
      fetch_write     <= 1'b0;
      fetch_first     <= 1'b0;
      fetch_line_end  <= 1'b0;
      fetch_frame_end <= 1'b0;
      fetch_emit      <= 1'b0;
      fetch_top       <= 1'b0;
      fetch_column    <= '0;
    end else begin
      fetch_valid     <= read_valid;
      fetch_write     <= in_valid;
      fetch_first     <= column == '0;
      fetch_line_end  <= read_line_end;
      fetch_frame_end <= flush_read && last_column;
      fetch_emit      <= rows_seen != '0;
      fetch_top       <= rows_seen == 2'd2;
      fetch_column    <= column;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fetch_word <= in_word;
    end
  end

  // The incoming word replaces the older row in the cycle after the read,
  // which is free because results come at most every other cycle.
  logic store_write;

  assign store_write = fetch_valid && fetch_write;

  dof_ram #(
      .WORDS(MAX_WIDTH),
      .WIDTH($bits(entry_t))
  ) u_rows (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(read_valid || store_write),
      .write (store_write),
      .addr  (store_write ? fetch_column : column),
      .wdata ({stored.newer, fetch_word}),
      .rdata (stored)
  );

  // 3x3 window, newest column first; the column after a row end is empty
  column_t [2:0] window;
  column_t       fetched;
  logic          tail_pending;
  logic          tail_frame_end;
  logic          tail_flush;
  logic          window_valid;
  logic          window_tail;
  logic          window_frame_end;
  logic          window_flush;

  always_comb begin
    fetched.top    = fetch_top ? stored.older : '0;
    fetched.middle = stored.newer;
    fetched.bottom = fetch_write ? fetch_word : '0;
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      window[0] <= fetched;
      window[1] <= fetch_first ? '0 : window[0];
      window[2] <= fetch_first ? '0 : window[1];
    end else if (tail_pending) begin
      window[0] <= '0;
      window[1] <= window[0];
      window[2] <= window[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_pending     <= 1'b0;
      tail_frame_end   <= 1'b0;
      tail_flush       <= 1'b0;
      window_valid     <= 1'b0;
      window_tail      <= 1'b0;
      window_frame_end <= 1'b0;
      window_flush     <= 1'b0;
    end else begin
      tail_pending     <= fetch_valid && fetch_line_end && fetch_emit;
      tail_frame_end   <= fetch_frame_end;
      tail_flush       <= !fetch_write;
      window_valid     <= (fetch_valid && fetch_emit && !fetch_first) || tail_pending;
      window_tail      <= tail_pending;
      window_frame_end <= tail_pending && tail_frame_end;
      window_flush     <= tail_pending ? tail_flush : !fetch_write;
    end
  end

  // lower median of each component
  logic        [ WINDOW-1:0]              present;
  logic signed [ WINDOW-1:0][OUT_X_W-1:0] values_x;
  logic signed [ WINDOW-1:0][OUT_Y_W-1:0] values_y;
  logic signed [OUT_X_W-1:0]              median_x;
  logic signed [OUT_Y_W-1:0]              median_y;

  always_comb begin
    for (int unsigned position = 0; position < 3; position++) begin
      word_t words[3];
      words[0] = window[position].top;
      words[1] = window[position].middle;
      words[2] = window[position].bottom;
      for (int unsigned row = 0; row < 3; row++) begin
        present[3*position+row]  = words[row].conf != '0;
        values_x[3*position+row] = words[row].x;
        values_y[3*position+row] = words[row].y;
      end
    end
  end

  dof_post_rank #(
      .VALUE_W(OUT_X_W),
      .INPUTS (WINDOW)
  ) u_rank_x (
      .clk    (clk),
      .rst_n  (rst_n),
      .present(present),
      .values (values_x),
      .median (median_x)
  );

  dof_post_rank #(
      .VALUE_W(OUT_Y_W),
      .INPUTS (WINDOW)
  ) u_rank_y (
      .clk    (clk),
      .rst_n  (rst_n),
      .present(present),
      .values (values_y),
      .median (median_y)
  );

  // flags and centre word alongside the three rank stages
  localparam int unsigned RANK_STAGES = 3;

  logic  [RANK_STAGES-1:0] stage_valid;
  logic  [RANK_STAGES-1:0] stage_tail;
  logic  [RANK_STAGES-1:0] stage_frame_end;
  logic  [RANK_STAGES-1:0] stage_flush;
  word_t [RANK_STAGES-1:0] stage_centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid     <= '0;
      stage_tail      <= '0;
      stage_frame_end <= '0;
      stage_flush     <= '0;
    end else begin
      stage_valid     <= {stage_valid[RANK_STAGES-2:0], window_valid};
      stage_tail      <= {stage_tail[RANK_STAGES-2:0], window_tail};
      stage_frame_end <= {stage_frame_end[RANK_STAGES-2:0], window_frame_end};
      stage_flush     <= {stage_flush[RANK_STAGES-2:0], window_flush};
    end
  end

  always_ff @(posedge clk) begin
    stage_centre <= {stage_centre[RANK_STAGES-2:0], window[1].middle};
  end

  // An invalid word passes unchanged.
  word_t filtered;

  always_comb begin
    filtered = stage_centre[RANK_STAGES-1];
    if (filtered.conf != '0) begin
      filtered.x = median_x;
      filtered.y = median_y;
    end
  end

  // The last column of a row follows the one before it by a cycle, so it
  // waits one more to keep the words two cycles apart.
  logic  hold_valid;
  logic  hold_frame_end;
  logic  hold_flush;
  word_t hold_word;
  logic  last_valid;

  assign last_valid = stage_valid[RANK_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid     <= 1'b0;
      hold_frame_end <= 1'b0;
      hold_flush     <= 1'b0;
      out_valid      <= 1'b0;
      out_line_end   <= 1'b0;
      out_frame_end  <= 1'b0;
      out_credit     <= 1'b0;
    end else begin
      hold_valid     <= last_valid && stage_tail[RANK_STAGES-1];
      hold_frame_end <= stage_frame_end[RANK_STAGES-1];
      hold_flush     <= stage_flush[RANK_STAGES-1];
      out_valid      <= (last_valid && !stage_tail[RANK_STAGES-1]) || hold_valid;
      out_line_end   <= hold_valid;
      out_frame_end  <= hold_valid && hold_frame_end;
      out_credit     <= hold_valid ? !hold_flush : !stage_flush[RANK_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    hold_word <= filtered;
    out_word  <= hold_valid ? hold_word : filtered;
  end

  assign busy = fetch_valid || tail_pending || window_valid || stage_valid != '0 || hold_valid ||
      out_valid;

`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid);

  a_store_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid && store_write));

  a_tail_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_valid && tail_pending));

  a_hold_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(last_valid && !stage_tail[RANK_STAGES-1] && hold_valid));

  a_no_input_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_state inside {FLUSH_READ, FLUSH_GAP} |-> !in_valid);

  a_column_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> WIDTH_W'(column) < width);
`endif

endmodule
