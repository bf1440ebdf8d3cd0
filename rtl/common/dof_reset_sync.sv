module dof_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic port_enable,
    output logic reset_warning
);

  // both edges of rst_n_out follow the clock, so a reset of this domain alone
  // never lands in the middle of a cycle of the logic behind it. The pin must
  // stay asserted for at least STAGES clock cycles.
  logic [STAGES-1:0] stages;

  always_ff @(posedge clk) begin
    stages <= {stages[STAGES-2:0], rst_n_in};
  end

  assign rst_n_out = stages[STAGES-1];

  // Ports close from the first stage, one cycle after the pin is sampled low
  // and one cycle ahead of rst_n_out, so the pin is no data path into the
  // handshakes. They open with the release of rst_n_out.
  assign port_enable = &stages;

  // A low pin sample on its way to the output raises the warning, at the
  // latest in the cycle before rst_n_out falls. Logic that hands data to the
  // other reset domain stops there, so no transfer starts while a reset tree
  // is switching.
  assign reset_warning = rst_n_out && !(&stages[STAGES-2:0]);

`ifndef SYNTHESIS
  a_assert_follows_pin :
  assert property (@(posedge clk) !rst_n_in |-> ##STAGES !rst_n_out);

  a_release_follows_pin :
  assert property (@(posedge clk) rst_n_in |-> ##STAGES rst_n_out);

  a_ports_closed_in_reset :
  assert property (@(posedge clk) !rst_n_out |-> !port_enable);

  a_ports_close_ahead :
  assert property (@(posedge clk) !rst_n_in |=> !port_enable);

  a_warning_ahead :
  assert property (@(posedge clk) rst_n_out && !reset_warning |=> rst_n_out);

  a_warning_outside_reset :
  assert property (@(posedge clk) reset_warning |-> rst_n_out);

  initial begin
    a_two_stages : assert (STAGES >= 2);
  end
`endif

endmodule
