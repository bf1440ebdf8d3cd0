module dof_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type payload_t = logic [7:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  payload_t               in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output payload_t               out_data,
    output logic     [COUNT_W-1:0] count
);

  // a FIFO goes to RAM once each of its two banks would leave flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned BANK_BITS = (DEPTH + 1) / 2 * $bits(payload_t);

  if (BANK_BITS > FLOP_MAX_BITS) begin : g_ram
    dof_fifo_ram #(
        .DEPTH    (DEPTH),
        .payload_t(payload_t)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flops
    dof_fifo_flop #(
        .DEPTH    (DEPTH),
        .payload_t(payload_t)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

endmodule
