module dof_line_store
  import dof_pkg::*;
#(
    parameter int unsigned KIND = STORE_I,
    // the pixel width deliberately shadows the package default it overrides
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned PIX_W = dof_pkg::PIX_W,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PORTS = 1,
    parameter type window_req_t = dof_window_req_t,
    parameter type word_req_t = dof_word_req_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                                                       window_valid,
    input  window_req_t                                                window_req,
    output logic                                                       window_rsp_valid,
    output logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] window_rsp,

    input  logic      [PORTS-1:0]                     word_valid,
    output logic      [PORTS-1:0]                     word_ready,
    input  word_req_t [PORTS-1:0]                     word_req,
    input  logic      [PORTS-1:0][WORD_PIX*PIX_W-1:0] word_wdata,
    output logic      [PORTS-1:0]                     word_rsp_valid,
    output logic      [PORTS-1:0][WORD_PIX*PIX_W-1:0] word_rdata
);

  localparam int unsigned WORD_W = WORD_PIX * PIX_W;
  localparam int unsigned PIX_IDX_W = $clog2(WORD_PIX);
  localparam int unsigned ROW_BANK_W = $clog2(STORE_ROW_BANKS);
  localparam int unsigned PARITIES = STORE_BANKS / STORE_ROW_BANKS;
  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned GROUP_W = SLOT_W - ROW_BANK_W;
  localparam int unsigned COLUMN_W = X_W;
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // level regions inside every bank
  /* verilator coverage_off */  // constant functions, evaluated at elaboration
  function automatic int unsigned level_stride(int unsigned level);
    return (level_words(level) + PARITIES - 1) / PARITIES;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned index = 0; index < level; index++) begin
      base += store_rows(KIND, index) / STORE_ROW_BANKS * level_stride(index);
    end
    return base;
  endfunction

  localparam int unsigned BANK_WORDS = level_base(MAX_LEVELS);
  localparam int unsigned ADDR_W = $clog2(BANK_WORDS);

  typedef logic [ADDR_W-1:0] address_t;
  typedef logic [MAX_LEVELS-1:0][SLOT_W:0] depth_table_t;
  typedef logic [MAX_LEVELS-1:0][WORD_IDX_W:0] words_table_t;

  function automatic depth_table_t depth_table();
    depth_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] = (SLOT_W + 1)'(store_rows(KIND, level));
    end
    return table_value;
  endfunction

  function automatic words_table_t words_table();
    words_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] = (WORD_IDX_W + 1)'(level_words(level));
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam depth_table_t LEVEL_DEPTH = depth_table();
  localparam words_table_t LEVEL_WORDS = words_table();

  // A read latency of three registers every bank request, with one address
  // copy per macro row, ahead of the macros.
  localparam bit ADDRESS_STAGE = STORE_READ_LATENCY == 3;
  localparam int unsigned BANK_LATENCY = STORE_READ_LATENCY - 1;

  if (STORE_READ_LATENCY != 2 && STORE_READ_LATENCY != 3) begin : g_latency_check
    $error("dof_line_store is built for a read latency of two or three cycles");
  end

  // start of every ring slot, as a constant table per level
  localparam int unsigned LEVEL_CODES = 1 << LEVEL_W;
  localparam int unsigned GROUPS = 1 << GROUP_W;

  typedef address_t [LEVEL_CODES-1:0][GROUPS-1:0] slot_table_t;

  /* verilator coverage_off */  // constant functions, evaluated at elaboration
  function automatic slot_table_t slot_table();
    slot_table_t table_value;
    table_value = '0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        table_value[level][group] = ADDR_W'(level_base(level) + group * level_stride(level));
      end
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam slot_table_t SLOT_START = slot_table();

  function automatic address_t row_address(logic [LEVEL_W-1:0] level,
                                           logic [GROUP_W-1:0] row_group);
    return SLOT_START[level][row_group];
  endfunction

  // window columns, clamped per lane
  logic signed [SX_W:0] last_column;
  logic [READ_LANES-1:0][COLUMN_W-1:0] column;
  logic [WORD_IDX_W-1:0] word_low;
  logic [WORD_IDX_W-1:0] word_high;
  logic two_words;

  assign last_column = (SX_W + 1)'(signed'({1'b0, window_req.width})) - (SX_W + 1)'(1);

  always_comb begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      logic signed [SX_W:0] position;
      position = (SX_W + 1)'(window_req.x) + (SX_W + 1)'(lane);
      if (position < 0) begin
        column[lane] = '0;
      end else if (position > last_column) begin
        column[lane] = last_column[COLUMN_W-1:0];
      end else begin
        column[lane] = position[COLUMN_W-1:0];
      end
    end
  end

  assign word_low  = WORD_IDX_W'(column[0] >> PIX_IDX_W);
  assign word_high = WORD_IDX_W'(column[READ_LANES-1] >> PIX_IDX_W);
  assign two_words = word_high != word_low;

  // window bank use
  logic [STORE_ROW_BANKS-1:0] window_row_use;
  logic [STORE_BANKS-1:0] window_bank_use;

  always_comb begin
    window_row_use = '0;
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      window_row_use[window_req.slot[row][ROW_BANK_W-1:0]] = window_valid;
    end
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      window_bank_use[bank] = window_row_use[bank>>1] && (bank[0] == word_low[0] || two_words);
    end
  end

  // The window spans at most two words, the low one and the next, so the odd
  // bank always holds word_low/2 and the even bank that or the one after. The
  // row start is looked up while the column is clamped, and the clamp feeds
  // only a short add.
  logic [WORD_IDX_W-2:0] half_word;
  address_t [WIN_READ_ROWS-1:0][PARITIES-1:0] row_word_address;
  address_t [STORE_BANKS-1:0] window_address;

  assign half_word = word_low[WORD_IDX_W-1:1];

  always_comb begin
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      address_t base;
      base = row_address(window_req.level, window_req.slot[row][SLOT_W-1:ROW_BANK_W]);
      row_word_address[row][0] = base + address_t'(half_word) + address_t'(word_low[0]);
      row_word_address[row][1] = base + address_t'(half_word);
    end
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      window_address[bank] = '0;
      for (int row = 0; row < WIN_READ_ROWS; row++) begin
        if (window_req.slot[row][ROW_BANK_W-1:0] == ROW_BANK_W'(bank >> 1)) begin
          window_address[bank] |= row_word_address[row][bank%PARITIES];
        end
      end
    end
  end

  // Word ports take the banks left free, lower port first. The owner of a
  // bank among the ports and its address are settled apart from the window,
  // which only gates the result, to keep the column clamp off the port path.
  logic [PORTS-1:0][BANK_W-1:0] port_bank;
  logic [PORTS-1:0] port_blocked;
  logic [PORTS-1:0] port_accept;
  logic [STORE_BANKS-1:0] port_request;
  logic [STORE_BANKS-1:0] port_bank_use;
  logic [STORE_BANKS-1:0][PORT_W-1:0] port_owner;
  address_t [PORTS-1:0] port_address;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_bank[port] = {word_req[port].slot[ROW_BANK_W-1:0], word_req[port].word[0]};
      port_address[port] =
          row_address(word_req[port].level, word_req[port].slot[SLOT_W-1:ROW_BANK_W]) +
          address_t'(word_req[port].word[WORD_IDX_W-1:1]);
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_blocked[port] = 1'b0;
      for (int other = 0; other < port; other++) begin
        if (word_valid[other] && port_bank[other] == port_bank[port]) begin
          port_blocked[port] = 1'b1;
        end
      end
      word_ready[port]  = !port_blocked[port] && !window_bank_use[port_bank[port]];
      port_accept[port] = word_valid[port] && word_ready[port];
    end
  end

  always_comb begin
    port_request = '0;
    port_owner   = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (word_valid[port]) begin
        port_request[port_bank[port]] = 1'b1;
        port_owner[port_bank[port]]   = PORT_W'(port);
      end
    end
    port_bank_use = port_request & ~window_bank_use;
  end

  // banks
  logic [STORE_BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    logic enable;
    logic write;
    address_t address;
    logic [WORD_W-1:0] wdata;
    logic owner_write;
    address_t owner_address;

    always_comb begin
      owner_write = word_req[0].write;
      owner_address = port_address[0];
      wdata = word_wdata[0];
      for (int port = 1; port < PORTS; port++) begin
        if (port_owner[bank] == PORT_W'(port)) begin
          owner_write = word_req[port].write;
          owner_address = port_address[port];
          wdata = word_wdata[port];
        end
      end
    end

    assign enable  = window_bank_use[bank] || port_bank_use[bank];
    assign write   = !window_bank_use[bank] && port_bank_use[bank] && owner_write;
    assign address = window_bank_use[bank] ? window_address[bank] : owner_address;

    dof_ram #(
        .WORDS        (BANK_WORDS),
        .WIDTH        (WORD_W),
        .ADDRESS_STAGE(ADDRESS_STAGE)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(enable),
        .write (write),
        .addr  (address),
        .wdata (wdata),
        .rdata (bank_rdata[bank])
    );
  end

  // selections held across the bank read
  logic [BANK_LATENCY-1:0] window_valid_q;
  logic [BANK_LATENCY-1:0][WIN_READ_ROWS-1:0][ROW_BANK_W-1:0] row_bank_q;
  logic [BANK_LATENCY-1:0] low_parity_q;
  logic [BANK_LATENCY-1:0][READ_LANES-1:0] lane_high_q;
  logic [BANK_LATENCY-1:0][READ_LANES-1:0][PIX_IDX_W-1:0] lane_pixel_q;
  logic [BANK_LATENCY-1:0][PORTS-1:0] port_read_q;
  logic [BANK_LATENCY-1:0][PORTS-1:0][BANK_W-1:0] port_bank_q;
  logic [PORTS-1:0] port_read;
  logic [WIN_READ_ROWS-1:0][ROW_BANK_W-1:0] row_bank;
  logic [READ_LANES-1:0] lane_high;
  logic [READ_LANES-1:0][PIX_IDX_W-1:0] lane_pixel;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_read[port] = port_accept[port] && !word_req[port].write;
    end
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      row_bank[row] = window_req.slot[row][ROW_BANK_W-1:0];
    end
    for (int lane = 0; lane < READ_LANES; lane++) begin
      lane_high[lane]  = WORD_IDX_W'(column[lane] >> PIX_IDX_W) != word_low;
      lane_pixel[lane] = column[lane][PIX_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= '0;
      window_rsp_valid <= 1'b0;
      port_read_q <= '0;
      word_rsp_valid <= '0;
    end else begin
      window_valid_q[0] <= window_valid;
      port_read_q[0] <= port_read;
      for (int stage = 1; stage < BANK_LATENCY; stage++) begin
        window_valid_q[stage] <= window_valid_q[stage-1];
        port_read_q[stage] <= port_read_q[stage-1];
      end
      window_rsp_valid <= window_valid_q[BANK_LATENCY-1];
      word_rsp_valid   <= port_read_q[BANK_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    row_bank_q[0]   <= row_bank;
    low_parity_q[0] <= word_low[0];
    lane_high_q[0]  <= lane_high;
    lane_pixel_q[0] <= lane_pixel;
    port_bank_q[0]  <= port_bank;
    for (int stage = 1; stage < BANK_LATENCY; stage++) begin
      row_bank_q[stage]   <= row_bank_q[stage-1];
      low_parity_q[stage] <= low_parity_q[stage-1];
      lane_high_q[stage]  <= lane_high_q[stage-1];
      lane_pixel_q[stage] <= lane_pixel_q[stage-1];
      port_bank_q[stage]  <= port_bank_q[stage-1];
    end
  end

  // lane select
  always_ff @(posedge clk) begin
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      logic [ROW_BANK_W-1:0] bank_row;
      logic low_parity;
      logic [WORD_W-1:0] low_word;
      logic [WORD_W-1:0] high_word;
      bank_row   = row_bank_q[BANK_LATENCY-1][row];
      low_parity = low_parity_q[BANK_LATENCY-1];
      low_word   = bank_rdata[{bank_row, low_parity}];
      high_word  = bank_rdata[{bank_row, !low_parity}];
      for (int lane = 0; lane < READ_LANES; lane++) begin
        logic [PIX_IDX_W-1:0] pixel;
        pixel = lane_pixel_q[BANK_LATENCY-1][lane];
        window_rsp[row][lane] <= lane_high_q[BANK_LATENCY-1][lane] ?
            high_word[pixel*PIX_W+:PIX_W] : low_word[pixel*PIX_W+:PIX_W];
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      word_rdata[port] <= bank_rdata[port_bank_q[BANK_LATENCY-1][port]];
    end
  end

`ifndef SYNTHESIS
  // window rows in one bank must be the same slot
  for (genvar first = 0; first < WIN_READ_ROWS; first++) begin : g_row_check
    for (genvar second = first + 1; second < WIN_READ_ROWS; second++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          window_valid && window_req.slot[first][ROW_BANK_W-1:0] ==
          window_req.slot[second][ROW_BANK_W-1:0]
          |-> window_req.slot[first] == window_req.slot[second])
      else $error("window rows %0d and %0d share a bank with different slots", first, second);
    end
  end

  for (genvar row = 0; row < WIN_READ_ROWS; row++) begin : g_slot_range
    assert property (@(posedge clk) disable iff (!rst_n)
        window_valid |-> {1'b0, window_req.slot[row]} < LEVEL_DEPTH[window_req.level])
    else $error("window slot beyond the ring of its level");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      window_valid |-> 32'(window_req.level) < MAX_LEVELS && window_req.width != '0
      && 32'(window_req.width) <= 32'(LEVEL_WORDS[window_req.level]) * WORD_PIX)
  else $error("window level or width out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      window_valid && two_words |-> word_high == word_low + WORD_IDX_W'(1))
  else $error("window spans more than two words");

  // The latency checks start once rst_n has been sampled high for a whole
  // read latency. The disable condition reads rst_n after the release edge,
  // where the reset response registers still face requests from before it.
  sequence s_latency_out_of_reset; rst_n [* STORE_READ_LATENCY] ##1 1'b1; endsequence

  assert property (@(posedge clk) disable iff (!rst_n)
      s_latency_out_of_reset |-> window_rsp_valid == $past(
      window_valid, STORE_READ_LATENCY
  ))
  else $error("window response off its fixed latency");

  assert property (@(posedge clk) disable iff (!rst_n) (window_bank_use & port_bank_use) == '0)
  else $error("bank granted to the window and a word port");

  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid[port] && word_ready[port] |-> !window_bank_use[port_bank[port]])
    else $error("word port %0d accepted on a bank read by the window", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid[port] |-> 32'(word_req[port].level) < MAX_LEVELS
        && {1'b0, word_req[port].slot} < LEVEL_DEPTH[word_req[port].level]
        && {1'b0, word_req[port].word} < LEVEL_WORDS[word_req[port].level])
    else $error("word port %0d request out of range", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        s_latency_out_of_reset |-> word_rsp_valid[port] == $past(
        word_valid[port] && word_ready[port] && !word_req[port].write, STORE_READ_LATENCY
    ))
    else $error("word port %0d response off its fixed latency", port);

    for (genvar other = 0; other < port; other++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          port_accept[port] && port_accept[other] |-> port_bank[port] != port_bank[other])
      else $error("word ports %0d and %0d accepted on one bank", other, port);
    end
  end
`endif

endmodule
