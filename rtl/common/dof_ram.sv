module dof_ram #(
    parameter  int unsigned WORDS         = 256,
    parameter  int unsigned WIDTH         = 64,
    parameter  bit          ADDRESS_STAGE = 1'b0,
    localparam int unsigned ADDR_W        = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // arrays up to this size stay in flops, and a larger one is tiled onto the
  // macro with the least capacity plus a fixed charge per macro, which stands
  // for its halo and pins. A write also drives rdata, so rdata must be taken
  // only in the cycle after a read. ADDRESS_STAGE registers the request, with
  // one copy of the address per macro row, and rdata then follows a read by
  // two cycles.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_CHARGE_BITS = 4096;
  localparam int unsigned MACROS = 7;

  // macro list
  localparam int unsigned MACRO_512X8 = 0;
  localparam int unsigned MACRO_256X32 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_256X64 = 3;
  localparam int unsigned MACRO_256X128 = 4;
  localparam int unsigned MACRO_256X256 = 5;
  localparam int unsigned MACRO_2048X39 = 6;

  /* verilator coverage_off */  // constant functions, evaluated at elaboration
  function automatic int unsigned macro_words(int unsigned macro);
    case (macro)
      MACRO_512X8: return 512;
      MACRO_128X64: return 128;
      MACRO_2048X39: return 2048;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      MACRO_512X8: return 8;
      MACRO_256X32: return 32;
      MACRO_128X64: return 64;
      MACRO_256X64: return 64;
      MACRO_256X128: return 128;
      MACRO_256X256: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_rows(int unsigned macro);
    return (WORDS + macro_words(macro) - 1) / macro_words(macro);
  endfunction

  function automatic int unsigned macro_columns(int unsigned macro);
    return (WIDTH + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  function automatic int unsigned macro_cost(int unsigned macro);
    return macro_rows(macro) * macro_columns(macro) *
        (macro_words(macro) * macro_width(macro) + MACRO_CHARGE_BITS);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned macro = 1; macro < MACROS; macro++) begin
      if (macro_cost(macro) < macro_cost(best)) begin
        best = macro;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  if (WORDS * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[WORDS];
    logic flop_enable;
    logic flop_write;
    logic [ADDR_W-1:0] flop_addr;
    logic [WIDTH-1:0] flop_wdata;

    // The request stage has no reset, so that a write accepted just before
    // rst_n falls still completes. Requests stay low in reset, which clears
    // the stage in its first cycle.
    if (ADDRESS_STAGE) begin : g_stage
      always_ff @(posedge clk) begin
        flop_enable <= enable;
        if (enable) begin
          flop_write <= write;
          flop_addr  <= addr;
          flop_wdata <= wdata;
        end
      end
    end else begin : g_no_stage
      assign flop_enable = enable;
      assign flop_write  = write;
      assign flop_addr   = addr;
      assign flop_wdata  = wdata;
    end

    always_ff @(posedge clk) begin
      if (flop_enable && flop_write) begin
        memory[flop_addr] <= flop_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (flop_enable) begin
        rdata <= flop_write ? flop_wdata : memory[flop_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_WORDS = macro_words(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned ROWS = macro_rows(MACRO);
    localparam int unsigned COLUMNS = macro_columns(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILED_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_select;
    logic [ROW_W-1:0] read_row;
    logic [TILED_WIDTH-1:0] tiled_wdata;
    logic [ROW_SLOTS-1:0][TILED_WIDTH-1:0] tiled_rdata;
    logic [ROWS-1:0] row_enable;
    logic [ROWS-1:0] row_write;
    logic [ROWS-1:0][MACRO_ADDR_W-1:0] row_addr;
    logic [TILED_WIDTH-1:0] row_wdata;
    logic access;
    logic [ROW_W-1:0] access_row;

    // address split
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row_select = '0;
    end

    assign tiled_wdata = TILED_WIDTH'(wdata);

    // request stage, one address register per macro row and no reset, as in
    // g_flops
    if (ADDRESS_STAGE) begin : g_stage
      always_ff @(posedge clk) begin
        for (int row = 0; row < ROWS; row++) begin
          row_enable[row] <= enable && (row_select == ROW_W'(row));
        end
        if (enable) begin
          access_row <= row_select;
        end
      end

      // Each copy loads only for its own row, so synthesis cannot merge the
      // copies back into one net that drives every macro.
      always_ff @(posedge clk) begin
        for (int row = 0; row < ROWS; row++) begin
          if (enable && (row_select == ROW_W'(row))) begin
            row_write[row] <= write;
            row_addr[row]  <= macro_addr;
          end
        end
        if (enable && write) begin
          row_wdata <= tiled_wdata;
        end
      end

      assign access = |row_enable;
    end else begin : g_no_stage
      for (genvar row = 0; row < ROWS; row++) begin : g_row_request
        assign row_enable[row] = enable && (row_select == ROW_W'(row));
        assign row_write[row]  = write;
        assign row_addr[row]   = macro_addr;
      end
      assign row_wdata  = tiled_wdata;
      assign access     = enable;
      assign access_row = row_select;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row <= '0;
      end else if (access) begin
        read_row <= access_row;
      end
    end

    assign rdata = tiled_rdata[read_row][WIDTH-1:0];

    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_no_row
      assign tiled_rdata[row] = '0;
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] column_wdata;
        logic [MACRO_WIDTH-1:0] column_rdata;

        assign column_wdata = row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tiled_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;

        case (MACRO)
          MACRO_512X8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          MACRO_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          MACRO_256X128: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (row_write[row]),
                .addr_in(row_addr[row]),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
        endcase
      end
    end

  end

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> 32'(addr) < WORDS);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({enable, write}));
`endif

endmodule
