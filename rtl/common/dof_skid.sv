module dof_skid #(
    parameter type payload_t = logic [7:0]
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_data,
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_data
);

  logic     main_valid;
  logic     spare_valid;
  payload_t main_data;
  payload_t spare_data;
  logic     in_fire;
  logic     main_load;

  assign in_ready  = !spare_valid;
  assign in_fire   = in_valid && in_ready;
  assign main_load = out_ready || !main_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (main_load) begin
      main_valid  <= spare_valid || in_fire;
      spare_valid <= 1'b0;
    end else if (in_fire) begin
      spare_valid <= 1'b1;
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data <= spare_valid ? spare_data : in_data;
    end
    if (!main_load && in_fire) begin
      spare_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_in_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_spare_only_when_main :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> main_valid);
`endif

endmodule
