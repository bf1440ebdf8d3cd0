module dof_axi_split
  import dof_pkg::*;
#(
    parameter int unsigned MAX_BEATS = WRITE_BURST_BYTES / BEAT_BYTES,
    parameter int unsigned BLOCK_BYTES = BEAT_BYTES,
    parameter type tag_t = dof_row_done_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [ AXI_ADDR_W-1:0] in_addr,
    input  logic [ROW_BYTES_W-1:0] in_bytes,
    input  tag_t                   in_tag,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [ AXI_ADDR_W-1:0] out_addr,
    output logic [  AXI_LEN_W-1:0] out_len,
    output logic [ AXI_STRB_W-1:0] out_strb,
    output logic                   out_last,
    output tag_t                   out_tag
);

  // Bursts end on MAX_BEATS boundaries, which divide 4 KB, so no burst
  // crosses a 4 KB page.
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned LOW_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned BOUNDARY_W = $clog2(MAX_BEATS);
  localparam int unsigned ROW_BEATS_W = ROW_BYTES_W - BEAT_SHIFT + 1;
  localparam int unsigned TAKE_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);

  // rest of the row not yet cut
  logic                   rest_valid;
  logic [     PAGE_W-1:0] rest_page;
  logic [      LOW_W-1:0] rest_low;
  logic [ROW_BEATS_W-1:0] rest_beats;
  logic [ AXI_STRB_W-1:0] rest_strb;
  tag_t                   rest_tag;

  // bursts on offer
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    tag_t                  tag;
  } burst_t;

  burst_t                   offer_in;
  burst_t                   offer_head;
  logic                     offer_ready;

  logic   [     TAKE_W-1:0] room;
  logic   [     TAKE_W-1:0] take;
  logic                     take_last;
  logic   [        LOW_W:0] low_sum;
  logic                     move;
  logic                     in_fire;
  logic   [ROW_BEATS_W-1:0] request_beats;
  logic   [ AXI_STRB_W-1:0] request_strb;

  // next cut
  assign room = TAKE_W'(MAX_BEATS) - TAKE_W'(rest_low[BOUNDARY_W-1:0]);
  assign take_last = rest_beats <= ROW_BEATS_W'(room);
  assign take = take_last ? rest_beats[TAKE_W-1:0] : room;
  assign low_sum = {1'b0, rest_low} + (LOW_W + 1)'(take);

  assign move = rest_valid && offer_ready;
  assign in_ready = !rest_valid || (move && take_last);
  assign in_fire = in_valid && in_ready && !flush;

  // row shape, in whole blocks
  assign request_beats = ROW_BEATS_W'((((ROW_BYTES_W + 1)'(in_bytes)
      + (ROW_BYTES_W + 1)'(BLOCK_BYTES - 1)) >> BLOCK_SHIFT) << (BLOCK_SHIFT - BEAT_SHIFT));

  always_comb begin
    request_strb = '1;
    if (BLOCK_BYTES == BEAT_BYTES && in_bytes[BEAT_SHIFT-1:0] != '0) begin
      for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
        request_strb[lane] = lane < 32'(in_bytes[BEAT_SHIFT-1:0]);
      end
    end
  end

  // rest stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_valid <= 1'b0;
      rest_page  <= '0;
      rest_low   <= '0;
      rest_beats <= '0;
      rest_strb  <= '0;
      rest_tag   <= '0;
    end else if (flush) begin
      rest_valid <= 1'b0;
    end else if (in_fire) begin
      rest_valid <= 1'b1;
      rest_page  <= in_addr[AXI_ADDR_W-1:PAGE_SHIFT];
      rest_low   <= in_addr[PAGE_SHIFT-1:BEAT_SHIFT];
      rest_beats <= request_beats;
      rest_strb  <= request_strb;
      rest_tag   <= in_tag;
    end else if (move) begin
      rest_valid <= !take_last;
      rest_page  <= low_sum[LOW_W] ? rest_page + 1'b1 : rest_page;
      rest_low   <= low_sum[LOW_W-1:0];
      rest_beats <= rest_beats - ROW_BEATS_W'(take);
    end
  end

  // Offer queue of two bursts. The cut moves on whenever the queue has room,
  // so the grant of the burst on offer reaches only the queue pointers and
  // not the registers of the rest.
  assign offer_in.addr = {rest_page, rest_low, BEAT_SHIFT'(0)};
  assign offer_in.len  = AXI_LEN_W'(take - 1'b1);
  assign offer_in.strb = take_last ? rest_strb : '1;
  assign offer_in.last = take_last;
  assign offer_in.tag  = rest_tag;

  // the occupancy output of the queue is left open
  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo_flop #(
      .DEPTH    (2),
      .payload_t(burst_t)
  ) u_offer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (move),
      .in_ready (offer_ready),
      .in_data  (offer_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (offer_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_addr = offer_head.addr;
  assign out_len  = offer_head.len;
  assign out_strb = offer_head.strb;
  assign out_last = offer_head.last;
  assign out_tag  = offer_head.tag;

`ifndef SYNTHESIS
  logic [PAGE_SHIFT:0] burst_end;
  assign burst_end = {1'b0, out_addr[PAGE_SHIFT-1:0]}
      + ((PAGE_SHIFT + 1)'(out_len) + 1'b1) * (PAGE_SHIFT + 1)'(BEAT_BYTES);

  initial begin
    a_power_of_two : assert ((MAX_BEATS & (MAX_BEATS - 1)) == 0);
    a_block_fits : assert (BLOCK_BYTES >= BEAT_BYTES && BLOCK_BYTES <= MAX_BEATS * BEAT_BYTES);
  end

  a_request_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_bytes != '0);

  a_request_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_addr[BEAT_SHIFT-1:0] == '0);

  a_burst_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> burst_end <= (PAGE_SHIFT + 1)'(1 << PAGE_SHIFT));

  a_burst_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_len) < MAX_BEATS);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> flush || out_valid && $stable(
      out_addr
  ) && $stable(
      out_len
  ) && $stable(
      out_strb
  ) && $stable(
      out_last
  ) && $stable(
      out_tag
  ));
`endif

endmodule
