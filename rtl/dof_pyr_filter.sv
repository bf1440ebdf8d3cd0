module dof_pyr_filter
  import dof_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                           job_valid,
    output logic                           job_ready,
    input  logic [LEVEL_W-1:0]             job_level,
    input  logic [        4:0][SLOT_W-1:0] job_source_slot,
    input  logic [ SLOT_W-1:0]             job_slot,
    input  logic [WIDTH_W-1:0]             job_source_width,
    output logic                           job_done,

    output logic                               read_valid,
    input  logic                               read_ready,
    output dof_word_req_t                      read_req,
    input  logic                               read_rsp_valid,
    input  logic          [WORD_PIX*PIX_W-1:0] read_rdata,

    output logic                               write_valid,
    input  logic                               write_ready,
    output dof_word_req_t                      write_req,
    output logic          [WORD_PIX*PIX_W-1:0] write_data
);

  localparam int unsigned TAPS = 5;
  localparam int unsigned HALF = WORD_PIX / 2;
  localparam int unsigned TAP_W = $clog2(TAPS);
  localparam int unsigned VSUM_W = PIX_W + 4;
  localparam int unsigned HSUM_W = VSUM_W + 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WORDS_W = WORD_IDX_W + 1;
  localparam int unsigned LANE_W = $clog2(WORD_PIX);

  typedef struct packed {
    logic [WORD_IDX_W-1:0]     word;
    logic [WORD_PIX*PIX_W-1:0] data;
  } out_word_t;

  // job registers
  logic                              busy;
  logic [   LEVEL_W-1:0]             level;
  logic [      TAPS-1:0][SLOT_W-1:0] source_slot;
  logic [    SLOT_W-1:0]             slot;
  logic [   WIDTH_W-1:0]             source_width;
  logic [    LANE_W-1:0]             last_lane;
  logic [   WORDS_W-1:0]             source_words;
  logic [   WORDS_W-1:0]             writes_left;

  logic                              issue_active;
  logic [WORD_IDX_W-1:0]             issue_word;
  logic [     TAP_W-1:0]             issue_tap;
  logic                              issue_fire;
  logic                              issue_needs_credit;
  logic                              issue_last_word;
  logic [  CREDIT_W-1:0]             credit;
  logic [    SLOT_W-1:0]             issue_slot;

  assign job_ready = !busy;
  assign last_lane = LANE_W'(source_width - WIDTH_W'(1));
  assign issue_needs_credit = issue_tap == '0 && (issue_word[0] || issue_last_word);

  assign read_valid = issue_active && (!issue_needs_credit || credit != '0);
  assign read_req.write = 1'b0;
  assign read_req.level = level - LEVEL_W'(1);

  // The slot of the next tap and the last word flag are kept in registers
  // to keep the tap select and the word compare off the store request.
  logic [SLOT_W-1:0] next_tap_slot;

  always_comb begin
    next_tap_slot = source_slot[0];
    for (int tap = 0; tap < TAPS - 1; tap++) begin
      if (issue_tap == TAP_W'(tap)) next_tap_slot = source_slot[tap+1];
    end
  end

  assign read_req.slot = issue_slot;
  assign read_req.word = issue_word;
  assign issue_fire = read_valid && read_ready;

  logic                     out_push;
  logic                     out_pop;
  out_word_t                out_in;
  out_word_t                out_head;
  logic                     out_valid;
  logic                     out_in_ready;
  logic      [CREDIT_W-1:0] out_count;

  // job and read issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy            <= 1'b0;
      issue_active    <= 1'b0;
      issue_word      <= '0;
      issue_tap       <= '0;
      issue_slot      <= '0;
      issue_last_word <= 1'b0;
      level           <= '0;
      source_slot     <= '0;
      slot            <= '0;
      source_width    <= WIDTH_W'(1);
      source_words    <= WORDS_W'(1);
      writes_left     <= '0;
    end else begin
      if (job_valid && job_ready) begin
        busy <= 1'b1;
        issue_active <= 1'b1;
        issue_word <= '0;
        issue_tap <= '0;
        issue_slot <= job_source_slot[0];
        issue_last_word <= (job_source_width <= WIDTH_W'(WORD_PIX));
        level <= job_level;
        source_slot <= job_source_slot;
        slot <= job_slot;
        source_width <= job_source_width;
        source_words <= WORDS_W'((job_source_width + WIDTH_W'(WORD_PIX - 1)) >> $clog2(WORD_PIX));
        writes_left <= WORDS_W'((job_source_width + WIDTH_W'(2 * WORD_PIX - 1)) >> (LANE_W + 1));
      end
      if (issue_fire) begin
        issue_slot <= next_tap_slot;
        if (issue_tap == TAP_W'(TAPS - 1)) begin
          issue_tap <= '0;
          issue_word <= issue_word + WORD_IDX_W'(1);
          issue_last_word <= (WORDS_W'(issue_word) + WORDS_W'(2) == source_words);
          if (issue_last_word) begin
            issue_active <= 1'b0;
          end
        end else begin
          issue_tap <= issue_tap + TAP_W'(1);
        end
      end
      if (out_pop) begin
        writes_left <= writes_left - WORDS_W'(1);
        if (writes_left == WORDS_W'(1)) begin
          busy <= 1'b0;
        end
      end
    end
  end

  // output words reserved at issue, returned at write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit <= credit - CREDIT_W'(issue_fire && issue_needs_credit) + CREDIT_W'(out_pop);
    end
  end

  // vertical pass
  logic [     TAP_W-1:0]             rsp_tap;
  logic [WORD_IDX_W-1:0]             rsp_word;
  logic [  WORD_PIX-1:0][VSUM_W-1:0] vertical_acc;
  logic                              column_valid;
  logic [WORD_IDX_W-1:0]             column_word;
  logic                              column_last;
  logic [  WORD_PIX-1:0][VSUM_W-1:0] column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_tap      <= '0;
      rsp_word     <= '0;
      column_valid <= 1'b0;
      column_word  <= '0;
      column_last  <= 1'b0;
    end else begin
      column_valid <= 1'b0;
      if (job_valid && job_ready) begin
        rsp_tap  <= '0;
        rsp_word <= '0;
      end else if (read_rsp_valid) begin
        if (rsp_tap == TAP_W'(TAPS - 1)) begin
          rsp_tap      <= '0;
          rsp_word     <= rsp_word + WORD_IDX_W'(1);
          column_valid <= 1'b1;
          column_word  <= rsp_word;
          column_last  <= WORDS_W'(rsp_word) == source_words - WORDS_W'(1);
        end else begin
          rsp_tap <= rsp_tap + TAP_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_rsp_valid) begin
      for (int lane = 0; lane < WORD_PIX; lane++) begin
        logic [VSUM_W-1:0] sample;
        logic [VSUM_W-1:0] term;
        logic [VSUM_W-1:0] base;
        sample = VSUM_W'(read_rdata[lane*PIX_W+:PIX_W]);
        base   = (rsp_tap == '0) ? '0 : vertical_acc[lane];
        case (rsp_tap)
          TAP_W'(1), TAP_W'(3): term = sample << 2;
          TAP_W'(2): term = (sample << 2) + (sample << 1);
          default: term = sample;
        endcase
        if (rsp_tap == TAP_W'(TAPS - 1)) begin
          column[lane] <= base + term;
        end else begin
          vertical_acc[lane] <= base + term;
        end
      end
    end
  end

  // horizontal window over the column sums
  logic                              current_valid;
  logic [WORD_IDX_W-1:0]             current_word;
  logic                              current_last;
  logic [  WORD_PIX-1:0][VSUM_W-1:0] current;
  logic [           1:0][VSUM_W-1:0] tail;
  logic                              flush;
  logic                              sum_go;
  logic [    VSUM_W-1:0]             next_column;

  assign sum_go = (column_valid && current_valid) || flush;
  assign next_column = column_valid ? column[0] : current[WORD_PIX-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current_word  <= '0;
      current_last  <= 1'b0;
      flush         <= 1'b0;
    end else begin
      flush <= 1'b0;
      if (column_valid) begin
        current_valid <= 1'b1;
        current_word  <= column_word;
        current_last  <= column_last;
        flush         <= column_last;
      end else if (flush) begin
        current_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (column_valid) begin
      current <= column;
      tail    <= current_valid ? current[WORD_PIX-1-:2] : '0;
    end
  end

  // first stage: symmetric pairs
  logic                              pair_valid;
  logic [WORD_IDX_W-1:0]             pair_word;
  logic                              pair_last;
  logic [      HALF-1:0][  VSUM_W:0] pair_outer;
  logic [      HALF-1:0][  VSUM_W:0] pair_inner;
  logic [      HALF-1:0][VSUM_W-1:0] pair_centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pair_word  <= '0;
      pair_last  <= 1'b0;
    end else begin
      pair_valid <= sum_go;
      if (sum_go) begin
        pair_word <= current_word;
        pair_last <= current_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_go) begin
      for (int out = 0; out < HALF; out++) begin
        logic [VSUM_W-1:0] far_left;
        logic [VSUM_W-1:0] near_left;
        logic [VSUM_W-1:0] centre;
        logic [VSUM_W-1:0] near_right;
        logic [VSUM_W-1:0] far_right;
        centre = current[2*out];
        if (out == 0) begin
          far_left  = (current_word == '0) ? centre : tail[0];
          near_left = (current_word == '0) ? centre : tail[1];
        end else begin
          far_left  = current[2*out-2];
          near_left = current[2*out-1];
        end
        // right edge, only inside the last word
        near_right = (current_last && (LANE_W + 1)'(2 * out + 1) > {1'b0, last_lane}) ?
            centre : current[2*out+1];
        if (current_last && (LANE_W + 1)'(2 * out + 2) > {1'b0, last_lane}) begin
          far_right = near_right;
        end else begin
          far_right = (out == HALF - 1) ? next_column : current[2*out+2];
        end
        pair_outer[out]  <= (VSUM_W + 1)'(far_left) + (VSUM_W + 1)'(far_right);
        pair_inner[out]  <= (VSUM_W + 1)'(near_left) + (VSUM_W + 1)'(near_right);
        pair_centre[out] <= centre;
      end
    end
  end

  // second stage: weights and rounding constant
  logic                              weight_valid;
  logic [WORD_IDX_W-1:0]             weight_word;
  logic                              weight_last;
  logic [      HALF-1:0][HSUM_W-1:0] weight_sides;
  logic [      HALF-1:0][HSUM_W-1:0] weight_centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_valid <= 1'b0;
      weight_word  <= '0;
      weight_last  <= 1'b0;
    end else begin
      weight_valid <= pair_valid;
      if (pair_valid) begin
        weight_word <= pair_word;
        weight_last <= pair_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      for (int out = 0; out < HALF; out++) begin
        weight_sides[out] <= HSUM_W'(pair_outer[out]) + (HSUM_W'(pair_inner[out]) << 2);
        weight_centre[out] <= (HSUM_W'(pair_centre[out]) << 2) + (HSUM_W'(pair_centre[out]) << 1)
            + HSUM_W'(128);
      end
    end
  end

  // third stage: sum, scale and pack
  logic [HALF-1:0][PIX_W-1:0] pack;
  logic [HALF-1:0][PIX_W-1:0] result;

  always_comb begin
    for (int out = 0; out < HALF; out++) begin
      // the low bits fall away in the rounding shift
      /* verilator lint_off UNUSEDSIGNAL */
      logic [HSUM_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      total = weight_sides[out] + weight_centre[out];
      result[out] = (weight_last && LANE_W'(out) > (last_lane >> 1)) ? '0 : total[8+:PIX_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack <= '0;
    end else if (weight_valid) begin
      pack <= result;
    end
  end

  assign out_push = weight_valid && (weight_word[0] || weight_last);
  assign out_in.word = weight_word >> 1;
  assign out_in.data = weight_word[0] ? {result, pack} : {{HALF{PIX_W'(0)}}, result};

  dof_fifo #(
      .DEPTH    (OUT_DEPTH),
      .payload_t(out_word_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(write_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign write_valid = out_valid;
  assign write_req.write = 1'b1;
  assign write_req.level = level;
  assign write_req.slot = slot;
  assign write_req.word = out_head.word;
  assign write_data = out_head.data;
  assign out_pop = out_valid && write_ready;

  assign job_done = out_pop && writes_left == WORDS_W'(1);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("filter output pushed without a reserved entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_req
  ))
  else $error("filter read dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_ready |=> write_valid && $stable(
      write_req
  ) && $stable(
      write_data
  ))
  else $error("filter write dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> job_level != '0)
  else $error("filter job for level 0");

  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_valid |-> busy)
  else $error("filter read response outside a job");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit) + 32'(out_count) <= OUT_DEPTH)
  else $error("filter output credit overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(column_valid && flush))
  else $error("column sums arrived during a flush");
`endif

endmodule
