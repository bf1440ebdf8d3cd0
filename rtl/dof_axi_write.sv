module dof_axi_write
  import dof_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = WRITE_BURST_BYTES / BEAT_BYTES,
    parameter int unsigned OUTSTANDING = WRITE_OUTSTANDING,
    parameter type row_write_t = dof_row_write_t,
    parameter type beat_t = dof_beat_t,
    parameter type row_done_t = dof_row_done_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        halt,
    input  logic                        halted_response,
    input  logic                        req_valid,
    output logic                        req_ready,
    input  row_write_t                  req,
    input  logic                        beat_valid,
    output logic                        beat_ready,
    input  beat_t                       beat,
    output logic                        accepted_valid,
    output row_done_t                   accepted,
    output logic                        done_valid,
    output row_done_t                   done,
    output logic                        burst_valid,
    output logic       [AXI_ADDR_W-1:0] burst_addr,
    output logic       [ AXI_LEN_W-1:0] burst_len,
    output logic       [AXI_STRB_W-1:0] burst_strb,
    input  logic                        burst_grant,
    input  logic                        data_pop,
    output logic                        data_valid,
    output logic       [AXI_DATA_W-1:0] data,
    input  logic                        response_valid,
    input  logic                        response_error,
    output logic       [AXI_ADDR_W-1:0] response_addr,
    output logic                        idle
);

  localparam int unsigned BUFFER_W = $clog2(BUFFER_BEATS + 1);

  typedef struct packed {
    row_done_t              tag;
    logic [ROW_BYTES_W-1:0] bytes;
  } row_entry_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  last;
    row_done_t             tag;
  } burst_entry_t;

  typedef logic [AXI_DATA_W-1:0] data_t;

  row_done_t                     request_tag;
  row_done_t                     queue_tag;
  row_entry_t                    row_in;
  row_entry_t                    row_head;
  logic                          row_in_ready;
  logic                          row_valid;
  logic                          row_pop;
  logic                          queue_ready;
  logic                          queue_valid;
  row_write_t                    queue_head;
  logic                          split_ready;
  logic                          split_valid;
  logic         [AXI_STRB_W-1:0] split_strb;
  logic                          split_last;
  row_done_t                     split_tag;
  logic                          req_fire;
  logic                          beat_fire;
  logic                          buffer_ready;
  logic                          buffer_push;
  logic                          buffer_pop;
  logic                          discard;
  logic         [  BUFFER_W-1:0] unclaimed;
  logic         [  BUFFER_W-1:0] claimed;
  logic         [  BUFFER_W-1:0] grant_beats;
  burst_entry_t                  burst_in;
  burst_entry_t                  burst_head;
  logic                          tracker_ready;
  logic                          tracker_valid;

  // occupancy outputs of the queues are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // row requests
  assign request_tag.prior = req.prior;
  assign request_tag.level = req.level;
  assign request_tag.row = req.row;
  assign row_in.tag = request_tag;
  assign row_in.bytes = req.bytes;

  assign req_ready = halt || (queue_ready && row_in_ready);
  assign req_fire = req_valid && req_ready && !halt;

  dof_fifo #(
      .DEPTH    (2),
      .payload_t(row_write_t)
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

  // rows whose data is still arriving
  dof_fifo #(
      .DEPTH    (2),
      .payload_t(row_entry_t)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_fire),
      .in_ready (row_in_ready),
      .in_data  (row_in),
      .out_valid(row_valid),
      .out_ready(row_pop || halt),
      .out_data (row_head),
      .count    ()
  );

  // burst cutting
  assign queue_tag.prior = queue_head.prior;
  assign queue_tag.level = queue_head.level;
  assign queue_tag.row   = queue_head.row;

  dof_axi_split #(
      .MAX_BEATS(BUFFER_BEATS),
      .tag_t    (row_done_t)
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
      .out_strb (split_strb),
      .out_last (split_last),
      .out_tag  (split_tag)
  );

  // data beats, taken only for a row already requested
  assign beat_ready = halt || (row_valid && buffer_ready);
  assign beat_fire = beat_valid && beat_ready && !halt;
  assign row_pop = beat_fire && beat.last;
  assign buffer_push = beat_fire;
  assign discard = halt && claimed == '0 && data_valid;
  assign buffer_pop = data_pop || discard;

  dof_fifo #(
      .DEPTH    (BUFFER_BEATS),
      .payload_t(data_t)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_push),
      .in_ready (buffer_ready),
      .in_data  (beat.data),
      .out_valid(data_valid),
      .out_ready(buffer_pop),
      .out_data (data),
      .count    ()
  );

  // claimed beats belong to granted bursts and wait for the W channel
  assign grant_beats = BUFFER_W'(burst_len) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed <= '0;
      claimed   <= '0;
    end else begin
      unclaimed <= unclaimed + BUFFER_W'(buffer_push) - BUFFER_W'(discard)
          - (burst_grant ? grant_beats : '0);
      claimed <= claimed + (burst_grant ? grant_beats : '0) - BUFFER_W'(data_pop);
    end
  end

  // a burst is offered once its data is buffered
  assign burst_valid = split_valid && !halt && tracker_ready && unclaimed > BUFFER_W'(burst_len);
  assign burst_strb = split_strb;

  // outstanding bursts, retired in order by their responses
  assign burst_in.addr = burst_addr;
  assign burst_in.last = split_last;
  assign burst_in.tag = split_tag;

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
      .out_ready(response_valid),
      .out_data (burst_head),
      .count    ()
  );

  assign response_addr = burst_head.addr;
  // as for reads, a drain waits for the request and row queues to empty
  assign idle = !tracker_valid && !data_valid && !queue_valid && !row_valid;

  // row events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_valid <= 1'b0;
      accepted       <= '0;
      done_valid     <= 1'b0;
      done           <= '0;
    end else begin
      accepted_valid <= row_pop;
      if (row_pop) begin
        accepted <= row_head.tag;
      end
      done_valid <= response_valid && burst_head.last && !response_error && !halted_response;
      if (response_valid) begin
        done <= burst_head.tag;
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  logic [ROW_BYTES_W:0] row_beat_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_beat_bytes <= '0;
    end else if (halt) begin
      row_beat_bytes <= '0;
    end else if (beat_fire) begin
      row_beat_bytes <= beat.last ? '0 : row_beat_bytes + (ROW_BYTES_W + 1)'(BEAT_BYTES);
    end
  end

  a_request_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_beat_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));

  a_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> req.addr[$clog2(
      ROW_ALIGN
  )-1:0] == '0);

  a_last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> beat.last == (row_beat_bytes + (ROW_BYTES_W + 1)'(BEAT_BYTES)
      >= (ROW_BYTES_W + 1)'(row_head.bytes)));

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) burst_grant |-> burst_valid);

  a_pop_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_valid && claimed != '0);

  a_buffer_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(unclaimed) + 32'(claimed) <= BUFFER_BEATS);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> tracker_valid);

  a_drain_leaves_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt && idle |=> !queue_valid && !row_valid && !split_valid)
  else $error("write request taken before the halt left after the drain");
`endif

endmodule
