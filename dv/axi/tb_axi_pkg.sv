`timescale 1ns / 1ps

package tb_axi_pkg;
  import dof_pkg::*;

  // one row write or one read request, as the client issued it
  typedef struct {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [ROW_BYTES_W-1:0] bytes;
    logic [LEVEL_W-1:0]     level;
    logic [Y_W-1:0]         row;
    int unsigned            phase;
  } tb_request_t;

  // contents of memory never written by the design
  function automatic logic [7:0] background(logic [39:0] addr);
    logic [7:0] value;
    value = addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ addr[39:32];
    return value * 8'd157 + 8'd91;
  endfunction

  // xorshift, so that every simulator draws the same sequence
  class tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return next() % 100 < chance;
    endfunction
  endclass

endpackage
