module dof_band_prior
  import dof_pkg::*;
  import dof_band_pkg::*;
#(
    parameter type read_req_t   = dof_read_req_t,
    parameter type read_rsp_t   = dof_read_rsp_t,
    parameter type prior_beat_t = dof_prior_beat_t
) (
    input logic clk,
    input logic rst_n,

    // geometry, the pyramid bases and the map layout are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic flush,
    input logic frame_done,

    // map of the back-end frame
    input logic          prior_start,
    input logic          prior_buffer,
    input logic          prior_release,
    input logic          frame_present,
    input dof_band_row_t frame_rows,
    input logic          rows_changing,

    // row reads, granted by the band's arbiter
    output logic      request_valid,
    input  logic      request_grant,
    output read_req_t request,

    // response beats of prior rows, always taken
    input logic      rsp_valid,
    input read_rsp_t rsp,

    output logic        prior_beat_valid,
    output prior_beat_t prior_beat
);

  localparam int unsigned HELD_W = $clog2(PRIOR_STORE_ROWS + 1);
  localparam int unsigned FLIGHT_W = $clog2(2 * PRIOR_STORE_ROWS + 1);
  localparam int unsigned BEAT_W = $clog2(PRIOR_BEATS + ROW_ALIGN / BEAT_BYTES);
  localparam int unsigned WORD_SHIFT = $clog2(PRIOR_BEAT_WORDS);
  localparam int unsigned START_WAIT = 2;

  typedef dof_band_row_t row_t;

  // row length at the coarsest level
  logic [LEVEL_W-1:0] top_level;
  logic [WIDTH_W-1:0] map_width;
  logic [ BEAT_W-1:0] row_beats;

  assign top_level = (cfg.levels == '0) ? '0 : LEVEL_W'(cfg.levels - 1'b1);

  always_ff @(posedge clk) begin
    map_width <= WIDTH_W'((32'(cfg.width) + (32'(1) << top_level) - 1) >> top_level);
    row_beats <= BEAT_W'((32'(map_width) + PRIOR_BEAT_WORDS - 1) >> WORD_SHIFT);
  end

  // frame state
  logic                active;
  logic [         1:0] start_wait;
  row_t                next_row;
  logic [  HELD_W-1:0] held;
  logic [FLIGHT_W-1:0] flight;
  logic [FLIGHT_W-1:0] stale;
  logic                row_end;
  logic                rows_left;
  row_t                rows_q;
  logic                present_q;

  assign row_end = rsp_valid && rsp.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q    <= '0;
      present_q <= 1'b0;
    end else begin
      rows_q    <= frame_rows;
      present_q <= frame_present;
    end
  end

  assign rows_left = next_row < rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      start_wait <= '0;
      next_row   <= '0;
      held       <= '0;
    end else if (flush) begin
      active     <= 1'b0;
      start_wait <= '0;
      next_row   <= '0;
      held       <= '0;
    end else if (prior_start) begin
      active     <= 1'b1;
      start_wait <= 2'(START_WAIT);
      next_row   <= '0;
      held       <= '0;
    end else begin
      if (frame_done) begin
        active <= 1'b0;
      end
      if (start_wait != '0) begin
        start_wait <= start_wait - 1'b1;
      end
      if (request_grant) begin
        next_row <= next_row + 1'b1;
      end
      held <= held + HELD_W'(request_grant) - HELD_W'(prior_release);
    end
  end

  // Responses come back in request order, so the rows still in flight at a
  // prior_start belong to an earlier frame, which may have read past a cut
  // it did not yet know. Their beats are counted off and dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight <= '0;
      stale  <= '0;
    end else if (flush) begin
      flight <= '0;
      stale  <= '0;
    end else begin
      flight <= flight + FLIGHT_W'(request_grant) - FLIGHT_W'(row_end);
      if (prior_start) begin
        stale <= flight - FLIGHT_W'(row_end);
      end else if (row_end && stale != '0) begin
        stale <= stale - 1'b1;
      end
    end
  end

  // Row address, the carry into the upper bits a cycle after each add. The
  // start is registered first, because prior_start comes from a port and the
  // base and offset add would not fit behind it.
  logic start_q;
  logic buffer_q;
  logic [OFFSET_W-1:0] addr_low;
  logic [AXI_ADDR_W-OFFSET_W-1:0] addr_high;
  logic [OFFSET_W:0] low_sum;
  logic carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      buffer_q <= 1'b0;
    end else begin
      start_q <= prior_start && !flush;
      if (prior_start) begin
        buffer_q <= prior_buffer;
      end
    end
  end

  assign low_sum = start_q ? {1'b0, cfg.pyr_base[buffer_q][OFFSET_W-1:0]}
      + {1'b0, cfg.prior_offset} : {1'b0, addr_low} + (OFFSET_W + 1)'(cfg.prior_pitch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= 1'b0;
    end else begin
      carry <= (start_q || request_grant) && low_sum[OFFSET_W];
    end
  end

  always_ff @(posedge clk) begin
    if (start_q || request_grant) begin
      addr_low <= low_sum[OFFSET_W-1:0];
    end
    if (start_q) begin
      addr_high <= cfg.pyr_base[buffer_q][AXI_ADDR_W-1:OFFSET_W];
    end else if (carry) begin
      addr_high <= addr_high + 1'b1;
    end
  end

  // requests
  assign request_valid = active && present_q && start_wait == '0 && !carry && rows_left
      && 32'(held) < PRIOR_STORE_ROWS && !rows_changing && !prior_start && !flush;

  always_comb begin
    request       = '0;
    request.addr  = {addr_high, addr_low};
    request.bytes = ROW_BYTES_W'(32'(row_beats) * BEAT_BYTES);
    request.prior = 1'b1;
    request.row   = Y_W'(next_row);
  end

  // beats of the frame's own rows, without the padding of the last block
  logic [BEAT_W-1:0] beat_index;
  logic              beat_own;
  logic              beat_valid_q;

  assign beat_own = active && stale == '0 && !prior_start && !frame_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (flush) begin
      beat_index <= '0;
    end else if (rsp_valid) begin
      beat_index <= rsp.last ? '0 : beat_index + 1'b1;
    end
  end

  // A beat taken in the cycle before an abort still reaches the scheduler in
  // the abort's first cycle, where its flush drops it, so that no path runs
  // from the abort to the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rsp_valid && beat_own && beat_index < row_beats && !flush;
    end
  end

  assign prior_beat_valid = beat_valid_q;

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      prior_beat.words <= rsp.data;
      prior_beat.last  <= beat_index == row_beats - 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= PRIOR_STORE_ROWS)
  else $error("more prior rows read and not released than the scheduler holds");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_release && !flush |-> held != '0 || request_grant)
  else $error("prior row released with none read");

  a_release_not_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) prior_start |-> !prior_release)
  else $error("prior row released at the start of a frame");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(flight) <= 2 * PRIOR_STORE_ROWS && stale <= flight)
  else $error("prior rows in flight miscounted");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> flight != '0)
  else $error("prior beat with no prior row in flight");

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) request_grant |-> request_valid)
  else $error("prior read granted while none was wanted");

  a_row_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> row_beats != '0 && 32'(row_beats) <= PRIOR_BEATS)
  else $error("prior row of %0d beats", row_beats);

  // Beat count of every row forwarded, and the frame it belongs to. A beat
  // leaves a cycle after it came in, so it is checked against the state of
  // that cycle.
  logic            check_own;
  logic [BEAT_W:0] check_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_own   <= 1'b0;
      check_beats <= '0;
    end else begin
      check_own <= active && !flush && !prior_start && !frame_done;
      if (flush || prior_start) begin
        check_beats <= '0;
      end else if (prior_beat_valid) begin
        check_beats <= prior_beat.last ? '0 : check_beats + 1'b1;
      end
    end
  end

  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) prior_beat_valid |-> check_own)
  else $error("prior beat outside the frame that read it");

  a_beat_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> !prior_beat_valid)
  else $error("prior beat after the first cycle of an abort");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_beat_valid |-> 32'(check_beats) < PRIOR_BEATS
      && prior_beat.last == (32'(check_beats) + 1 == 32'(row_beats)))
  else $error("prior row last beat at beat %0d of %0d", check_beats, row_beats);
`endif

endmodule
