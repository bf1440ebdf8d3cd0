module dof_ingest_source
  import dof_pkg::*;
#(
    parameter type read_req_t = dof_read_req_t,
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type beat_t = logic [IN_W+1:0]
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic                  stop,
    input logic [AXI_ADDR_W-1:0] base,
    input logic [   PITCH_W-1:0] pitch,
    input logic [   WIDTH_W-1:0] width,
    input logic [  HEIGHT_W-1:0] height,

    output logic      req_valid,
    input  logic      req_ready,
    output read_req_t req,
    input  logic      rsp_valid,
    output logic      rsp_ready,
    input  read_rsp_t rsp,

    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_beat,

    output logic busy
);

  localparam int unsigned LANES = AXI_DATA_W / IN_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LOW_W = 32;

  // row requests
  logic                        requesting;
  logic                        carry_pending;
  logic [AXI_ADDR_W-LOW_W-1:0] addr_high;
  logic [           LOW_W-1:0] addr_low;
  logic [             LOW_W:0] low_sum;
  logic [        HEIGHT_W-1:0] request_row;
  logic [        HEIGHT_W-1:0] last_row;
  logic [         PITCH_W-1:0] row_pitch;
  logic [         WIDTH_W-1:0] row_width;
  logic                        req_fire;

  // unpacking
  logic                        unpacking;
  logic                        skipping;
  logic                        frame_first;
  logic [         WIDTH_W-1:0] column;
  logic [        HEIGHT_W-1:0] unpack_row;
  logic [          LANE_W-1:0] lane;
  logic                        last_column;
  logic                        out_fire;

  // The upper address bits take the carry of the lower 32 a cycle after a
  // request is taken, and no request is offered in that cycle.
  assign low_sum   = {1'b0, addr_low} + (LOW_W + 1)'(row_pitch);
  assign req_valid = requesting && !carry_pending;
  assign req_fire  = req_valid && req_ready;

  always_comb begin
    req       = '0;
    req.addr  = {addr_high, addr_low};
    req.bytes = ROW_BYTES_W'(row_width) << 1;
    req.row   = Y_W'(request_row);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requesting    <= 1'b0;
      carry_pending <= 1'b0;
      addr_high     <= '0;
      addr_low      <= '0;
      request_row   <= '0;
      last_row      <= '0;
      row_pitch     <= '0;
      row_width     <= '0;
    end else if (stop) begin
      requesting    <= 1'b0;
      carry_pending <= 1'b0;
    end else if (start) begin
      requesting    <= 1'b1;
      carry_pending <= 1'b0;
      addr_high     <= base[AXI_ADDR_W-1:LOW_W];
      addr_low      <= base[LOW_W-1:0];
      request_row   <= '0;
      last_row      <= height - HEIGHT_W'(1);
      row_pitch     <= pitch;
      row_width     <= width;
    end else if (req_fire) begin
      requesting    <= request_row != last_row;
      carry_pending <= low_sum[LOW_W];
      addr_low      <= low_sum[LOW_W-1:0];
      request_row   <= request_row + HEIGHT_W'(1);
    end else if (carry_pending) begin
      carry_pending <= 1'b0;
      addr_high     <= addr_high + 1'b1;
    end
  end

  // one pixel a cycle from the read beats
  assign lane = column[LANE_W-1:0];
  assign last_column = column == row_width - WIDTH_W'(1);
  assign out_valid = unpacking && !skipping && rsp_valid;
  assign out_fire = out_valid && out_ready;
  // the ready leaves out rsp_valid, so that it does not follow the beat
  assign rsp_ready = skipping || unpacking && out_ready && (lane == LANE_W'(LANES - 1) || last_column);

  always_comb begin
    out_beat      = '0;
    out_beat.data = $bits(out_beat.data)'(rsp.data[lane*IN_W+:IN_W]);
    out_beat.user = frame_first;
    out_beat.last = last_column;
  end

  // Reads cover whole 64-byte blocks, so up to three beats past the row end
  // are dropped before the next row starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpacking   <= 1'b0;
      skipping    <= 1'b0;
      frame_first <= 1'b0;
      column      <= '0;
      unpack_row  <= '0;
    end else if (stop) begin
      unpacking <= 1'b0;
      skipping  <= 1'b0;
    end else if (start) begin
      unpacking   <= 1'b1;
      skipping    <= 1'b0;
      frame_first <= 1'b1;
      column      <= '0;
      unpack_row  <= '0;
    end else begin
      if (skipping && rsp_valid && rsp.last) begin
        skipping <= 1'b0;
      end
      if (out_fire) begin
        frame_first <= 1'b0;
        if (last_column) begin
          column     <= '0;
          unpack_row <= unpack_row + HEIGHT_W'(1);
          skipping   <= !rsp.last;
          unpacking  <= unpack_row != last_row;
        end else begin
          column <= column + WIDTH_W'(1);
        end
      end
    end
  end

  assign busy = requesting || carry_pending || unpacking || skipping;

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !stop |=> stop || req_valid && $stable(
      req
  ));

  a_pixel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !stop |=> stop || out_valid && $stable(
      out_beat
  ));

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req.addr[5:0] == '0);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_geometry :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> width != '0 && height != '0);

  a_requests_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      unpacking && requesting |-> unpack_row <= request_row);

  a_row_end_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready && rsp.last && !skipping |-> last_column);
`endif

endmodule
