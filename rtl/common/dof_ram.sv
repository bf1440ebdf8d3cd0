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

  // Arrays up to FLOP_MAX_BITS stay in flops. A larger one is built from rows
  // of macros: BODY_ROWS rows of the body depth and, where it costs less, one
  // shallower tail row for the words left over. Each row is covered by at most
  // two macro widths beyond the widest, and the plan of least capacity plus a
  // fixed charge per macro, which stands for its halo and pins, is taken. A
  // write also drives rdata, so rdata must be taken only in the cycle after a
  // read. ADDRESS_STAGE registers the request, with one copy of the address
  // per macro row, and rdata then follows a read by two cycles.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_CHARGE_BITS = 4096;
  localparam int unsigned MACROS = 7;
  localparam int unsigned COUNT_W = 8;

  // macro list
  localparam int unsigned MACRO_512X8 = 0;
  localparam int unsigned MACRO_256X32 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_256X64 = 3;
  localparam int unsigned MACRO_256X128 = 4;
  localparam int unsigned MACRO_256X256 = 5;
  localparam int unsigned MACRO_2048X39 = 6;

  // macros of each kind in one row
  typedef logic [MACROS-1:0][COUNT_W-1:0] row_counts_t;

  typedef struct packed {
    logic [31:0] body_depth;
    logic [31:0] tail_depth;
  } plan_t;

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

  function automatic int unsigned macro_cost(int unsigned macro);
    return macro_words(macro) * macro_width(macro) + MACRO_CHARGE_BITS;
  endfunction

  function automatic int unsigned row_cost(row_counts_t counts);
    int unsigned cost;
    cost = 0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      cost += int'(counts[macro]) * macro_cost(macro);
    end
    return cost;
  endfunction

  function automatic int unsigned row_macros(row_counts_t counts);
    int unsigned count;
    count = 0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      count += int'(counts[macro]);
    end
    return count;
  endfunction

  function automatic int unsigned row_width(row_counts_t counts);
    int unsigned width;
    width = 0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      width += int'(counts[macro]) * macro_width(macro);
    end
    return width;
  endfunction

  function automatic int unsigned width_below(row_counts_t counts, int unsigned kind);
    int unsigned width;
    width = 0;
    for (int unsigned macro = 0; macro < kind; macro++) begin
      width += int'(counts[macro]) * macro_width(macro);
    end
    return width;
  endfunction

  function automatic bit cheaper(row_counts_t candidate, row_counts_t best);
    return row_cost(candidate) < row_cost(best) ||
        (row_cost(candidate) == row_cost(best) && row_macros(candidate) < row_macros(best));
  endfunction

  // the widest macro of this depth as often as it fits, the rest in one or two
  // macros of this depth
  function automatic row_counts_t row_cover(int unsigned depth);
    row_counts_t best;
    row_counts_t candidate;
    int unsigned widest;
    int unsigned full;
    int unsigned rest;
    widest = MACROS;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      if (macro_words(
              macro
          ) == depth && (widest == MACROS || macro_width(
              macro
          ) > macro_width(
              widest
          ))) begin
        widest = macro;
      end
    end
    best = '0;
    if (widest == MACROS) return best;
    full = WIDTH / macro_width(widest);
    rest = WIDTH - full * macro_width(widest);
    best[widest] = COUNT_W'((WIDTH + macro_width(widest) - 1) / macro_width(widest));
    if (rest == 0) return best;
    for (int unsigned first = 0; first < MACROS; first++) begin
      for (int unsigned second = first; second <= MACROS; second++) begin
        if (macro_words(first) == depth && (second == MACROS || macro_words(second) == depth)) begin
          candidate = '0;
          candidate[widest] = COUNT_W'(full);
          candidate[first] += COUNT_W'(1);
          if (second < MACROS) candidate[second] += COUNT_W'(1);
          if (row_width(candidate) >= WIDTH && cheaper(candidate, best)) begin
            best = candidate;
          end
        end
      end
    end
    return best;
  endfunction

  function automatic int unsigned plan_cost(int unsigned body_depth, int unsigned tail_depth);
    if (tail_depth == 0) begin
      return (WORDS + body_depth - 1) / body_depth * row_cost(row_cover(body_depth));
    end
    return WORDS / body_depth * row_cost(row_cover(body_depth)) + row_cost(row_cover(tail_depth));
  endfunction

  function automatic int unsigned plan_macros(int unsigned body_depth, int unsigned tail_depth);
    if (tail_depth == 0) begin
      return (WORDS + body_depth - 1) / body_depth * row_macros(row_cover(body_depth));
    end
    return WORDS / body_depth * row_macros(
        row_cover(body_depth)
    ) + row_macros(
        row_cover(tail_depth)
    );
  endfunction

  function automatic bit better_plan(int unsigned body_depth, int unsigned tail_depth, plan_t best);
    int unsigned cost;
    int unsigned best_cost;
    cost = plan_cost(body_depth, tail_depth);
    best_cost = plan_cost(int'(best.body_depth), int'(best.tail_depth));
    return cost < best_cost || (cost == best_cost && plan_macros(
        body_depth, tail_depth
    ) < plan_macros(
        int'(best.body_depth), int'(best.tail_depth)
    ));
  endfunction

  function automatic plan_t best_plan();
    plan_t best;
    best = '{body_depth: 32'(macro_words(0)), tail_depth: 32'd0};
    for (int unsigned body = 0; body < MACROS; body++) begin
      int unsigned depth;
      depth = macro_words(body);
      if (better_plan(depth, 0, best)) begin
        best = '{body_depth: 32'(depth), tail_depth: 32'd0};
      end
      if (WORDS > depth && WORDS % depth != 0) begin
        for (int unsigned tail = 0; tail < MACROS; tail++) begin
          if (macro_words(
                  tail
              ) < depth && macro_words(
                  tail
              ) >= WORDS % depth && better_plan(
                  depth, macro_words(tail), best
              )) begin
            best = '{body_depth: 32'(depth), tail_depth: 32'(macro_words(tail))};
          end
        end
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

    localparam plan_t PLAN = best_plan();
    localparam int unsigned BODY_DEPTH = int'(PLAN.body_depth);
    localparam int unsigned TAIL_DEPTH = int'(PLAN.tail_depth);
    localparam int unsigned BODY_ROWS = (TAIL_DEPTH != 0) ? WORDS / BODY_DEPTH :
        (WORDS + BODY_DEPTH - 1) / BODY_DEPTH;
    localparam int unsigned ROWS = BODY_ROWS + ((TAIL_DEPTH != 0) ? 1 : 0);
    localparam row_counts_t BODY_COUNTS = row_cover(BODY_DEPTH);
    localparam row_counts_t TAIL_COUNTS = (TAIL_DEPTH != 0) ? row_cover(TAIL_DEPTH) : '0;
    localparam int unsigned BODY_WIDTH = row_width(BODY_COUNTS);
    localparam int unsigned TAIL_WIDTH = row_width(TAIL_COUNTS);
    localparam int unsigned MACRO_ADDR_W = $clog2(BODY_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILED_WIDTH = (BODY_WIDTH > TAIL_WIDTH) ? BODY_WIDTH : TAIL_WIDTH;

    // mapping figures for the log and the testbench
    /* verilator lint_off UNUSEDPARAM */
    localparam int unsigned BODY_MACROS = row_macros(BODY_COUNTS);
    localparam int unsigned TAIL_MACROS = row_macros(TAIL_COUNTS);
    localparam int unsigned MACRO_COUNT = BODY_ROWS * BODY_MACROS + TAIL_MACROS;
    localparam int unsigned CAPACITY_BITS = BODY_ROWS * BODY_DEPTH * BODY_WIDTH +
        TAIL_DEPTH * TAIL_WIDTH;
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;

`ifdef DOF_RAM_REPORT
    $info(
        "dof_ram %m: %0d x %0d bits in %0d macros, %0d bits",
        WORDS,
        WIDTH,
        MACRO_COUNT,
        CAPACITY_BITS
    );
`endif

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
      assign row_select = ROW_W'(addr >> MACRO_ADDR_W);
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
      localparam row_counts_t COUNTS = (row < BODY_ROWS) ? BODY_COUNTS : TAIL_COUNTS;
      localparam int unsigned WIDTH_OF_ROW = row_width(COUNTS);

      logic [WIDTH_OF_ROW-1:0] row_rdata;

      assign tiled_rdata[row] = TILED_WIDTH'(row_rdata);

      for (genvar macro = 0; macro < MACROS; macro++) begin : g_kind
        localparam int unsigned BASE = width_below(COUNTS, macro);
        localparam int unsigned KIND_WIDTH = macro_width(macro);
        localparam int unsigned KIND_ADDR_W = $clog2(macro_words(macro));

        for (genvar column = 0; column < int'(COUNTS[macro]); column++) begin : g_column
          localparam int unsigned LOW = BASE + column * KIND_WIDTH;

          logic [ KIND_WIDTH-1:0] column_wdata;
          logic [ KIND_WIDTH-1:0] column_rdata;
          logic [KIND_ADDR_W-1:0] column_addr;

          assign column_wdata = row_wdata[LOW+:KIND_WIDTH];
          assign column_addr = row_addr[row][KIND_ADDR_W-1:0];
          assign row_rdata[LOW+:KIND_WIDTH] = column_rdata;

          case (macro)
            MACRO_512X8: begin : g_512x8
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            MACRO_256X32: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            MACRO_128X64: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            MACRO_256X64: begin : g_256x64
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            MACRO_256X128: begin : g_256x128
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            MACRO_256X256: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable[row]),
                  .we_in  (row_write[row]),
                  .addr_in(column_addr),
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
                  .addr_in(column_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
          endcase
        end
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
