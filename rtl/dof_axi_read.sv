module dof_axi_read
  import dof_pkg::*;
#(
    parameter int unsigned MAX_BEATS = BAND_BURST_BYTES / BEAT_BYTES,
    parameter int unsigned OUTSTANDING = BAND_OUTSTANDING,
    parameter type read_req_t = dof_read_req_t,
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type tag_t = dof_row_done_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       halt,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  read_req_t                  req,
    output logic                       rsp_valid,
    input  logic                       rsp_ready,
    output read_rsp_t                  rsp,
    output tag_t                       rsp_tag,
    output logic                       burst_valid,
    output logic      [AXI_ADDR_W-1:0] burst_addr,
    output logic      [ AXI_LEN_W-1:0] burst_len,
    input  logic                       burst_grant,
    input  logic                       beat_valid,
    input  logic      [AXI_DATA_W-1:0] beat_data,
    input  logic                       beat_error,
    input  logic                       beat_last,
    output logic      [AXI_ADDR_W-1:0] beat_addr,
    output logic                       error_first,
    output logic                       idle
);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic                  last;
    tag_t                  tag;
  } burst_entry_t;

  // room for every beat of every outstanding burst
  localparam int unsigned RESPONSE_DEPTH = OUTSTANDING * MAX_BEATS;
  localparam int unsigned CREDIT_W = $clog2(RESPONSE_DEPTH + 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    tag_t                  tag;
  } response_t;

  logic                        req_fire;
  logic                        queue_ready;
  logic                        queue_valid;
  read_req_t                   queue_head;
  tag_t                        queue_tag;
  logic                        split_ready;
  logic                        split_valid;
  logic                        split_last;
  tag_t                        split_tag;
  burst_entry_t                burst_in;
  burst_entry_t                burst_head;
  logic                        tracker_ready;
  logic                        tracker_valid;
  logic                        beat_fire;
  logic                        response_ready;
  response_t                   response_in;
  response_t                   response_head;
  logic                        response_valid;
  logic         [CREDIT_W-1:0] response_count;
  logic                        response_pop;
  logic                        discard;
  logic         [CREDIT_W-1:0] room;
  logic         [CREDIT_W-1:0] grant_beats;
  logic                        burst_errored;

  // occupancy outputs of the queues are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // requests
  assign req_ready = halt || queue_ready;
  assign req_fire  = req_valid && req_ready && !halt;

  dof_fifo #(
      .DEPTH    (2),
      .payload_t(read_req_t)
  ) u_request_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire),
      .in_ready (queue_ready),
      .in_data  (req),
      .out_valid(queue_valid),
      .out_ready(split_ready || halt),
      .out_data (queue_head),
      .count    ()
  );

  // burst cutting
  assign queue_tag.prior = queue_head.prior;
  assign queue_tag.level = queue_head.level;
  assign queue_tag.row   = queue_head.row;

  dof_axi_split #(
      .MAX_BEATS  (MAX_BEATS),
      .BLOCK_BYTES(ROW_ALIGN),
      .tag_t      (tag_t)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (halt),
      .in_valid (queue_valid && !halt),
      .in_ready (split_ready),
      .in_addr  (queue_head.addr),
      .in_bytes (queue_head.bytes),
      .in_tag   (queue_tag),
      .out_valid(split_valid),
      .out_ready(burst_grant),
      .out_addr (burst_addr),
      .out_len  (burst_len),
      .out_strb (),
      .out_last (split_last),
      .out_tag  (split_tag)
  );

  // The free response room is kept rather than the beats reserved, so a burst
  // is checked against it by one compare on its length without an add.
  assign grant_beats   = CREDIT_W'(burst_len) + 1'b1;
  assign burst_valid   = split_valid && !halt && tracker_ready && room > CREDIT_W'(burst_len);

  // outstanding bursts
  assign burst_in.addr = burst_addr;
  assign burst_in.len  = burst_len;
  assign burst_in.last = split_last;
  assign burst_in.tag  = split_tag;

  dof_fifo #(
      .DEPTH    (OUTSTANDING),
      .payload_t(burst_entry_t)
  ) u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_grant),
      .in_ready (tracker_ready),
      .in_data  (burst_in),
      .out_valid(tracker_valid),
      .out_ready(beat_fire && beat_last),
      .out_data (burst_head),
      .count    ()
  );

  assign beat_addr = burst_head.addr;

  // read data; once halted, beats and buffered responses are dropped
  assign beat_fire = beat_valid;
  assign discard = beat_fire && (halt || beat_error);
  assign response_in.data = beat_data;
  assign response_in.last = beat_last && burst_head.last;
  assign response_in.tag = burst_head.tag;

  dof_fifo #(
      .DEPTH    (RESPONSE_DEPTH),
      .payload_t(response_t)
  ) u_response (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_fire && !discard),
      .in_ready (response_ready),
      .in_data  (response_in),
      .out_valid(response_valid),
      .out_ready(rsp_ready || halt),
      .out_data (response_head),
      .count    (response_count)
  );

  assign rsp_valid = response_valid && !halt;
  assign rsp.data = response_head.data;
  assign rsp.last = response_head.last;
  assign rsp_tag = response_head.tag;
  assign response_pop = response_valid && (rsp_ready || halt);

  // Response room not taken by beats granted and not yet delivered or dropped.
  // The room after a grant is formed beside the room without one and the
  // grant, which arrives late from the arbiter, only selects between them.
  logic [CREDIT_W-1:0] room_returned;
  logic [CREDIT_W-1:0] room_granted;

  assign room_returned = room + CREDIT_W'(response_pop) + CREDIT_W'(discard);
  assign room_granted  = room_returned - grant_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= CREDIT_W'(RESPONSE_DEPTH);
    end else begin
      room <= burst_grant ? room_granted : room_returned;
    end
  end

  // a burst counts once however many of its beats fail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_errored <= 1'b0;
    end else if (beat_fire) begin
      burst_errored <= !beat_last && (burst_errored || beat_error);
    end
  end

  assign error_first = beat_fire && beat_error && !burst_errored;
  // Requests that the halt pops one a cycle keep the client busy, so a drain
  // never ends with a request taken before it still queued.
  assign idle = !tracker_valid && response_count == '0 && !queue_valid;

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  logic [AXI_LEN_W:0] beat_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (beat_fire) begin
      beat_index <= beat_last ? '0 : beat_index + 1'b1;
    end
  end

  a_request_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> req.addr[$clog2(
      ROW_ALIGN
  )-1:0] == '0);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> tracker_valid);

  a_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> beat_last == (beat_index == (AXI_LEN_W + 1)'(burst_head.len)));

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) burst_grant |-> burst_valid);

  a_room_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire && !discard |-> response_ready);

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(room) <= RESPONSE_DEPTH && 32'(response_count) + 32'(room) <= RESPONSE_DEPTH);

  a_drain_leaves_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt && idle |=> !queue_valid && !split_valid)
  else $error("read request taken before the halt left after the drain");
`endif

endmodule
