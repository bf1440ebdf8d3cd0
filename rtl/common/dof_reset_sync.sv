module dof_reset_sync #(
    parameter int unsigned STAGES = 3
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

  // stages[0] samples the pin and can go metastable, so no output reads it.
  // Ports close from stages[1], one cycle ahead of rst_n_out, and open with
  // the release of rst_n_out.
  assign port_enable = &stages[STAGES-1:1];

  // A low sample in stages[1] onward raises the warning, at the latest in the
  // cycle before rst_n_out falls. Logic that hands data to the other reset
  // domain stops there, so no transfer starts while a reset tree is switching.
  assign reset_warning = rst_n_out && !(&stages[STAGES-2:1]);

`ifndef SYNTHESIS
  logic [2:0] outputs;
  assign outputs = {rst_n_out, port_enable, reset_warning};

  a_assert_follows_pin :
  assert property (@(posedge clk) !rst_n_in |-> ##STAGES !rst_n_out);

  a_release_follows_pin :
  assert property (@(posedge clk) rst_n_in |-> ##STAGES rst_n_out);

  a_ports_closed_in_reset :
  assert property (@(posedge clk) !rst_n_out |-> !port_enable);

  a_ports_close_ahead :
  assert property (@(posedge clk) !rst_n_in |-> ##2 !port_enable);

  a_warning_ahead :
  assert property (@(posedge clk) rst_n_out && !reset_warning |=> rst_n_out);

  a_warning_outside_reset :
  assert property (@(posedge clk) reset_warning |-> rst_n_out);

  // A change of the first stage alone reaches no output. The check starts
  // from the second edge because the first has no past value to compare.
  a_first_stage_unread :
  assert property (@(posedge clk) 1'b1 |=> !$stable(stages[STAGES-1:1]) || $stable(outputs));

  initial begin
    a_three_stages : assert (STAGES >= 3);
  end
`endif

endmodule
