// model state is kept in blocking assignments inside clocked processes, and counters
// start from their declared value because the model has no reset of its own
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module dof_tb_apb (
    input  logic        clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  // idle cycles inserted before an access, in percent of accesses
  int unsigned gap_percent = 25;
  int unsigned gap_max = 3;

  // cycles of the last access, for the reset tests
  longint unsigned cycle = 0;
  longint unsigned setup_cycle = 0;
  longint unsigned done_cycle = 0;
  int unsigned wait_states = 0;
  int unsigned accesses = 0;
  semaphore bus;

  initial begin
    bus = new(1);
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Outputs change at falling edges and inputs are sampled at rising edges. With now set, the
  // caller is at a falling edge and the setup phase starts in the current cycle.
  task automatic access(input logic [11:0] addr, input logic write, input logic [31:0] data,
                        input logic [3:0] strb, input bit now, output logic [31:0] read_data,
                        output logic error);
    int unsigned gap;
    bus.get(1);
    if (!now) begin
      gap = (($urandom % 100) < gap_percent) ? 1 + $urandom % gap_max : 0;
      repeat (gap + 1) @(negedge clk);
    end
    paddr = addr;
    pwrite = write;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'b000;
    psel = 1'b1;
    penable = 1'b0;
    setup_cycle = cycle;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      wait_states++;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    done_cycle = cycle;
    accesses++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    bus.put(1);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    logic error;
    access(addr, 1'b1, data, strb, 1'b0, unused, error);
    if (error) $error("apb: write of 0x%08h to 0x%03h returned pslverr", data, addr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    access(addr, 1'b0, '0, 4'h0, 1'b0, data, error);
    if (error) $error("apb: read of 0x%03h returned pslverr", addr);
  endtask

  // the returned value is checked exactly, with the bits of mask
  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hffff_ffff, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: %s read 0x%03h returned 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
             data, expected, mask);
    end
  endtask

`ifndef SYNTHESIS
  assert property (@(posedge clk) psel && !penable |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("apb: master broke the setup phase");
  assert property (@(posedge clk) psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else $error("apb: master changed an access in a wait state");
  assert property (@(posedge clk) psel && penable && pready && !pwrite |-> !$isunknown(prdata))
  else $error("apb: unknown read data at 0x%03h", paddr);
  assert property (@(posedge clk) psel && penable |-> !$isunknown({pready, pslverr}))
  else $error("apb: unknown pready or pslverr");
`endif

endmodule
