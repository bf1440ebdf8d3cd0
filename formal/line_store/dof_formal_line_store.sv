module dof_formal_line_store
  import dof_pkg::*;
#(
    parameter int unsigned KIND = STORE_I,
    // the pixel width deliberately shadows the package default it overrides
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned PIX_W = dof_pkg::PIX_W,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PORTS = 4,
    localparam int unsigned ROW_INDEX_W = $clog2(WIN_READ_ROWS),
    localparam int unsigned LANE_W = $clog2(READ_LANES)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  window_valid,
    input dof_window_req_t                                       window_req,
    input logic            [      PORTS-1:0]                     word_valid,
    input dof_word_req_t   [      PORTS-1:0]                     word_req,
    input logic            [      PORTS-1:0][WORD_PIX*PIX_W-1:0] word_wdata,
    input logic            [    LEVEL_W-1:0]                     target_level,
    input logic            [     SLOT_W-1:0]                     target_slot,
    input logic            [        X_W-1:0]                     target_column,
    input logic            [ROW_INDEX_W-1:0]                     target_row,
    input logic            [     LANE_W-1:0]                     target_lane
);

  localparam int unsigned ROW_BANK_W = $clog2(STORE_ROW_BANKS);

  typedef logic [MAX_LEVELS-1:0][SLOT_W:0] depth_table_t;
  typedef logic [MAX_LEVELS-1:0][WORD_IDX_W:0] words_table_t;
  typedef logic [MAX_LEVELS-1:0][WIDTH_W:0] width_table_t;

  function automatic depth_table_t depth_table();
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      depth_table[level] = (SLOT_W + 1)'(store_rows(KIND, level));
    end
  endfunction

  function automatic words_table_t words_table();
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      words_table[level] = (WORD_IDX_W + 1)'(level_words(level));
    end
  endfunction

  function automatic width_table_t width_table();
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      width_table[level] = (WIDTH_W + 1)'(level_width(level));
    end
  endfunction

  localparam depth_table_t LEVEL_DEPTH = depth_table();
  localparam words_table_t LEVEL_WORDS = words_table();
  localparam width_table_t LEVEL_WIDTH = width_table();

  logic                                                    window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][    READ_LANES-1:0][PIX_W-1:0] window_rsp;
  logic [        PORTS-1:0]                                word_ready;
  logic [        PORTS-1:0]                                word_rsp_valid;
  logic [        PORTS-1:0][WORD_PIX*PIX_W-1:0]            word_rdata;

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic                                                    started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // requests inside the rings, and window rows that share a bank share a slot
  logic window_legal;
  logic [PORTS-1:0] word_legal;

  always_comb begin
    window_legal = 32'(window_req.level) < MAX_LEVELS && window_req.width != '0
        && (WIDTH_W + 1)'(window_req.width) <= LEVEL_WIDTH[window_req.level];
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      if ((SLOT_W + 1)'(window_req.slot[row]) >= LEVEL_DEPTH[window_req.level]) begin
        window_legal = 1'b0;
      end
      for (int other = 0; other < row; other++) begin
        if (window_req.slot[row][ROW_BANK_W-1:0] == window_req.slot[other][ROW_BANK_W-1:0]
            && window_req.slot[row] != window_req.slot[other]) begin
          window_legal = 1'b0;
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      word_legal[port] = 32'(word_req[port].level) < MAX_LEVELS
          && (SLOT_W + 1)'(word_req[port].slot) < LEVEL_DEPTH[word_req[port].level]
          && (WORD_IDX_W + 1)'(word_req[port].word) < LEVEL_WORDS[word_req[port].level];
    end
  end

  // the tracked pixel is any pixel of any ring, fixed for the whole trace
  logic [LEVEL_W-1:0] held_level;
  logic [SLOT_W-1:0] held_slot;
  logic [X_W-1:0] held_column;
  logic [ROW_INDEX_W-1:0] held_row;
  logic [LANE_W-1:0] held_lane;

  always_ff @(posedge clk) begin
    held_level  <= target_level;
    held_slot   <= target_slot;
    held_column <= target_column;
    held_row    <= target_row;
    held_lane   <= target_lane;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (target_level == held_level && target_slot == held_slot
              && target_column == held_column && target_row == held_row
              && target_lane == held_lane);
    end
    assume (32'(target_level) < MAX_LEVELS
            && (SLOT_W + 1)'(target_slot) < LEVEL_DEPTH[target_level]
            && (WIDTH_W + 1)'(target_column) < LEVEL_WIDTH[target_level]
            && 32'(target_row) < WIN_READ_ROWS && 32'(target_lane) < READ_LANES);
    assume (!window_valid || window_legal);
    for (int port = 0; port < PORTS; port++) begin
      assume (!word_valid[port] || word_legal[port]);
    end
  end

  dof_line_store #(
      .KIND (KIND),
      .PIX_W(PIX_W),
      .PORTS(PORTS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (window_valid),
      .window_req      (window_req),
      .window_rsp_valid(window_rsp_valid),
      .window_rsp      (window_rsp),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word_req        (word_req),
      .word_wdata      (word_wdata),
      .word_rsp_valid  (word_rsp_valid),
      .word_rdata      (word_rdata)
  );

  dof_formal_line_store_check #(
      .PIX_W(PIX_W),
      .PORTS(PORTS)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (window_valid),
      .window_req      (window_req),
      .window_rsp_valid(window_rsp_valid),
      .window_rsp      (window_rsp),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word_req        (word_req),
      .word_wdata      (word_wdata),
      .word_rsp_valid  (word_rsp_valid),
      .word_rdata      (word_rdata),
      .target_level    (target_level),
      .target_slot     (target_slot),
      .target_column   (target_column),
      .target_row      (target_row),
      .target_lane     (target_lane)
  );

endmodule
