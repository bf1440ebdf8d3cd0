module dof_arbiter #(
    parameter int unsigned N = 4,
    parameter type payload_t = logic [7:0],
    parameter bit LOCK = 1'b0,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic     [      N-1:0] in_valid,
    output logic     [      N-1:0] in_ready,
    input  payload_t [      N-1:0] in_data,
    input  logic     [      N-1:0] in_last,
    output logic                   out_valid,
    input  logic                   out_ready,
    output payload_t               out_data,
    output logic     [INDEX_W-1:0] out_index
);

  // the grant is held while the output stalls, so out_data stays stable, and
  // with LOCK also until a transfer with in_last ends the burst
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked;
  logic [N-1:0] candidates;
  logic [N-1:0] first;
  logic [N-1:0] grant;
  logic held;
  logic locked;
  logic stalled;
  logic [INDEX_W-1:0] held_index;
  logic out_fire;

  // round robin pick
  assign masked = in_valid & priority_mask;
  assign candidates = (masked != '0) ? masked : in_valid;
  assign first = candidates & (~candidates + 1'b1);
  assign held = locked || stalled;
  assign grant = held ? (N'(1) << held_index) & in_valid : first;

  always_comb begin
    out_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (grant[index]) begin
        out_index = out_index | INDEX_W'(index);
      end
    end
  end

  assign out_valid = grant != '0;
  assign out_data  = in_data[out_index];
  assign in_ready  = out_ready ? grant : '0;
  assign out_fire  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
      locked        <= 1'b0;
      stalled       <= 1'b0;
      held_index    <= '0;
    end else begin
      stalled <= out_valid && !out_ready;
      if (LOCK && out_fire) begin
        locked <= !in_last[out_index];
      end
      if (out_valid) begin
        held_index <= out_index;
      end
      if (out_fire) begin
        priority_mask <= ~((grant << 1) - 1'b1);
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~in_valid) == '0);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_index
  ) && $stable(
      out_data
  ));

  logic held_valid;
  payload_t held_data;

  assign held_valid = in_valid[held_index];
  assign held_data  = in_data[held_index];

  a_stalled_request_held :
  assume property (@(posedge clk) disable iff (!rst_n) stalled |-> held_valid && held_data == $past(
      out_data
  ));

  a_no_idle_with_requests :
  assert property (@(posedge clk) disable iff (!rst_n) !held && in_valid != '0 |-> out_valid);
`endif

endmodule
