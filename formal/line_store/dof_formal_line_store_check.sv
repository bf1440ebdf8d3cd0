module dof_formal_line_store_check
  import dof_pkg::*;
#(
    // the pixel width deliberately shadows the package default it overrides
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned PIX_W = dof_pkg::PIX_W,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PORTS = 1,
    localparam int unsigned WORD_W = WORD_PIX * PIX_W,
    localparam int unsigned ROW_INDEX_W = $clog2(WIN_READ_ROWS),
    localparam int unsigned LANE_W = $clog2(READ_LANES)
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           window_valid,
    input dof_window_req_t                                                window_req,
    input logic                                                           window_rsp_valid,
    input logic            [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] window_rsp,
    input logic            [        PORTS-1:0]                            word_valid,
    input logic            [        PORTS-1:0]                            word_ready,
    input dof_word_req_t   [        PORTS-1:0]                            word_req,
    input logic            [        PORTS-1:0][    WORD_W-1:0]            word_wdata,
    input logic            [        PORTS-1:0]                            word_rsp_valid,
    input logic            [        PORTS-1:0][    WORD_W-1:0]            word_rdata,
    // one tracked pixel and the window row and lane that it is checked in
    input logic            [      LEVEL_W-1:0]                            target_level,
    input logic            [       SLOT_W-1:0]                            target_slot,
    input logic            [          X_W-1:0]                            target_column,
    input logic            [  ROW_INDEX_W-1:0]                            target_row,
    input logic            [       LANE_W-1:0]                            target_lane
);

  localparam int unsigned ROW_BANK_W = $clog2(STORE_ROW_BANKS);
  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned PIX_IDX_W = $clog2(WORD_PIX);
  localparam int unsigned POSITION_W = SX_W + 2;
  localparam int unsigned LATENCY = STORE_READ_LATENCY;

  typedef logic signed [POSITION_W-1:0] position_t;

  // columns of the first and last lane, clamped to the row
  function automatic logic [X_W-1:0] clamp_column(position_t position, position_t last);
    if (position < 0) begin
      return '0;
    end else if (position > last) begin
      return last[X_W-1:0];
    end
    return position[X_W-1:0];
  endfunction

  position_t last_column;
  position_t first_position;
  logic [X_W-1:0] first_column;
  logic [X_W-1:0] end_column;
  logic [WORD_IDX_W-1:0] first_word;
  logic [WORD_IDX_W-1:0] end_word;

  assign last_column = position_t'({1'b0, window_req.width}) - 1;
  assign first_position = position_t'(window_req.x);
  assign first_column = clamp_column(first_position, last_column);
  assign end_column = clamp_column(first_position + position_t'(READ_LANES - 1), last_column);
  assign first_word = WORD_IDX_W'(first_column >> PIX_IDX_W);
  assign end_word = WORD_IDX_W'(end_column >> PIX_IDX_W);

  // banks that the window reads: row mod 8, then word parity
  logic [STORE_BANKS-1:0] window_bank;

  always_comb begin
    window_bank = '0;
    if (window_valid) begin
      for (int row = 0; row < WIN_READ_ROWS; row++) begin
        window_bank[{window_req.slot[row][ROW_BANK_W-1:0], first_word[0]}] = 1'b1;
        window_bank[{window_req.slot[row][ROW_BANK_W-1:0], end_word[0]}]   = 1'b1;
      end
    end
  end

  // word port banks and grants
  logic [PORTS-1:0][BANK_W-1:0] port_bank;
  logic [PORTS-1:0] port_accept;
  logic [PORTS-1:0] port_free;
  logic [PORTS-1:0] port_clash;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_bank[port]   = {word_req[port].slot[ROW_BANK_W-1:0], word_req[port].word[0]};
      port_accept[port] = word_valid[port] && word_ready[port];
    end
    for (int port = 0; port < PORTS; port++) begin
      port_free[port]  = !window_bank[port_bank[port]];
      port_clash[port] = 1'b0;
      for (int other = 0; other < PORTS; other++) begin
        if (other < port && word_valid[other] && port_bank[other] == port_bank[port]) begin
          port_free[port] = 1'b0;
        end
        if (other != port && port_accept[other] && port_bank[other] == port_bank[port]) begin
          port_clash[port] = 1'b1;
        end
      end
    end
  end

  // requests of the last LATENCY cycles, newest in bit 0
  logic [LATENCY-1:0] window_history;
  logic [PORTS-1:0][LATENCY-1:0] read_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_history <= '0;
      read_history   <= '0;
    end else begin
      window_history <= {window_history[LATENCY-2:0], window_valid};
      for (int port = 0; port < PORTS; port++) begin
        read_history[port] <= {
          read_history[port][LATENCY-2:0], port_accept[port] && !word_req[port].write
        };
      end
    end
  end

  // Last value written to the tracked pixel, and the value every read of it
  // must return LATENCY cycles later. Only the lowest and highest bit of a pixel
  // are compared, which keeps the proof small, because every bit of a pixel
  // takes the same bank, address and lane select.
  function automatic logic [1:0] edge_bits(logic [PIX_W-1:0] pixel);
    return {pixel[PIX_W-1], pixel[0]};
  endfunction

  logic [WORD_IDX_W-1:0] target_word;
  logic [PIX_IDX_W-1:0] target_pixel;
  logic known;
  logic [1:0] value;
  logic [PORTS-1:0] port_hits;
  position_t lane_position;
  logic window_hit;
  logic [LATENCY-1:0] window_check;
  logic [LATENCY-1:0][1:0] window_expected;
  logic [PORTS-1:0][LATENCY-1:0] word_check;
  logic [PORTS-1:0][LATENCY-1:0][1:0] word_expected;

  assign target_word   = WORD_IDX_W'(target_column >> PIX_IDX_W);
  assign target_pixel  = target_column[PIX_IDX_W-1:0];
  assign lane_position = first_position + position_t'(target_lane);
  logic [SLOT_W-1:0] window_slot;

  always_comb begin
    window_slot = '0;
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      if (32'(target_row) == row) begin
        window_slot = window_req.slot[row];
      end
    end
  end

  assign window_hit = window_valid && window_req.level == target_level
      && 32'(target_row) < WIN_READ_ROWS && window_slot == target_slot
      && clamp_column(
      lane_position, last_column
  ) == target_column;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_hits[port] = port_accept[port] && word_req[port].level == target_level
          && word_req[port].slot == target_slot && word_req[port].word == target_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= 1'b0;
      value <= '0;
      window_check <= '0;
      window_expected <= '0;
      word_check <= '0;
      word_expected <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (port_hits[port] && word_req[port].write) begin
          known <= 1'b1;
          value <= edge_bits(word_wdata[port][target_pixel*PIX_W+:PIX_W]);
        end
        word_check[port] <= {
          word_check[port][LATENCY-2:0], port_hits[port] && !word_req[port].write && known
        };
        word_expected[port] <= {word_expected[port][LATENCY-2:0], value};
      end
      window_check <= {window_check[LATENCY-2:0], window_hit && known};
      window_expected <= {window_expected[LATENCY-2:0], value};
    end
  end

  logic window_data_good;
  logic [PORTS-1:0] word_data_good;

  // the tracked lane is picked by compare, so no select runs out of range
  logic [PIX_W-1:0] window_pixel;

  always_comb begin
    window_pixel = '0;
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (32'(target_row) == row && 32'(target_lane) == lane) begin
          window_pixel = window_rsp[row][lane];
        end
      end
    end
  end

  assign window_data_good = edge_bits(window_pixel) == window_expected[LATENCY-1];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      word_data_good[port] = edge_bits(word_rdata[port][target_pixel*PIX_W+:PIX_W]) ==
          word_expected[port][LATENCY-1];
    end
  end

  // one expression each, for the proof
  p_window_two_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      !window_valid || end_word == first_word || end_word == first_word + 1'b1);
  p_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n) window_rsp_valid == window_history[LATENCY-1]);
  p_window_data :
  assert property (@(posedge clk) disable iff (!rst_n) !window_check[LATENCY-1] || window_data_good);

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    p_port_off_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_accept[port] || !window_bank[port_bank[port]]);
    p_port_alone :
    assert property (@(posedge clk) disable iff (!rst_n) !port_accept[port] || !port_clash[port]);
    p_port_granted_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !word_valid[port] || !port_free[port] || word_ready[port]);
    p_word_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_rsp_valid[port] == read_history[port][LATENCY-1]);
    p_word_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !word_check[port][LATENCY-1] || word_data_good[port]);

`ifndef SYNTHESIS
    a_port_off_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_accept[port] |-> !window_bank[port_bank[port]]);
    a_port_alone :
    assert property (@(posedge clk) disable iff (!rst_n) port_accept[port] |-> !port_clash[port]);
    a_port_granted_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid[port] && port_free[port] |-> word_ready[port]);
    a_word_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_accept[port] && !word_req[port].write |-> ##LATENCY word_rsp_valid[port]);
    a_word_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_hits[port] && !word_req[port].write && known |-> ##LATENCY
        edge_bits(
        word_rdata[port][target_pixel*PIX_W+:PIX_W]
    ) == $past(
        value, LATENCY
    ));
    a_no_stray_word :
    assert property (@(posedge clk) disable iff (!rst_n) word_rsp_valid[port] |-> $past(
        port_accept[port] && !word_req[port].write, LATENCY
    ));
`endif
  end

`ifndef SYNTHESIS
  a_window_data :
  assert property (@(posedge clk) disable iff (!rst_n) window_hit && known |-> ##LATENCY edge_bits(
      window_pixel
  ) == $past(
      value, 2
  ));
  a_window_two_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_valid |-> end_word == first_word || end_word == first_word + 1'b1);
  a_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> ##LATENCY window_rsp_valid);
  a_no_stray_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_rsp_valid |-> $past(
      window_valid, LATENCY
  ));
`endif

endmodule
