module dof_reset_sync #(
    parameter int unsigned STAGES = 3
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic port_enable,
    output logic port_enable_next
);

  // The pin clears every stage at once, so the domain resets without a clock.
  // Release walks a one through the stages, and only the last one leaves the
  // wrapper, because the first can go metastable on the pin's rising edge.
  logic [STAGES-1:0] stages;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stages <= '0;
    end else begin
      stages <= {stages[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = stages[STAGES-1];

  // ports close on the same flop, so they fall with the pin and open with the release
  assign port_enable = stages[STAGES-1];

  // the value that the port enable takes at the next edge, for a copy of the
  // last stage in a unit whose output it gates
  assign port_enable_next = stages[STAGES-2];

`ifndef SYNTHESIS
  a_assert_with_pin :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out && !port_enable);

  // a pulse while the clock is stopped falls between samples, so the release
  // is checked backwards from its edge
  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n_in) $rose(
      rst_n_out
  ) |-> $past(
      rst_n_in, STAGES
  ) && $past(
      rst_n_in
  ));

  a_ports_with_reset :
  assert property (@(posedge clk) port_enable == rst_n_out);

  initial begin
    a_three_stages : assert (STAGES >= 3);
  end
`endif

endmodule
