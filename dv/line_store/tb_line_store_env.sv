module tb_line_store_env
  import dof_pkg::*;
#(
    parameter int unsigned KIND = STORE_I,
    parameter int unsigned STORE_PIX_W = 12,
    parameter int unsigned PORTS = 2,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED_OFFSET = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned WORD_W = WORD_PIX * STORE_PIX_W;
  localparam int unsigned MAX_DEPTH = 128;

  typedef logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][STORE_PIX_W-1:0] window_data_t;
  typedef logic [WORD_W-1:0] word_data_t;

  typedef struct {
    int unsigned  due;
    window_data_t data;
  } window_expect_t;

  typedef struct {
    int unsigned due;
    word_data_t  data;
  } word_expect_t;

  logic                                    window_valid;
  dof_window_req_t                         window_req;
  logic                                    window_rsp_valid;
  window_data_t                            window_rsp;
  logic            [PORTS-1:0]             word_valid;
  logic            [PORTS-1:0]             word_ready;
  dof_word_req_t   [PORTS-1:0]             word_req;
  logic            [PORTS-1:0][WORD_W-1:0] word_wdata;
  logic            [PORTS-1:0]             word_rsp_valid;
  logic            [PORTS-1:0][WORD_W-1:0] word_rdata;

  dof_line_store #(
      .KIND (KIND),
      .PIX_W(STORE_PIX_W),
      .PORTS(PORTS)
  ) dut (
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

  // reference contents
  logic [STORE_PIX_W-1:0] reference[MAX_LEVELS][MAX_DEPTH][MAX_WIDTH+WORD_PIX];

  window_expect_t window_queue[$];
  word_expect_t word_queue[PORTS][$];

  int unsigned cycle;
  int unsigned random_cycles;
  int unsigned window_count;
  int unsigned word_write_count;
  int unsigned word_read_count;
  int unsigned shared_row_count;
  int unsigned two_word_count;
  int unsigned clamp_count;
  int unsigned stall_count;
  bit preload;
  int preload_level[PORTS];
  int preload_slot[PORTS];
  int preload_word[PORTS];
  bit preload_done[PORTS];

  function automatic int clamp_column(int column, int width);
    if (column < 0) return 0;
    if (column > width - 1) return width - 1;
    return column;
  endfunction

  function automatic window_data_t expect_window(dof_window_req_t request);
    window_data_t data;
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      for (int lane = 0; lane < READ_LANES; lane++) begin
        data[row][lane] = reference[request.level][request.slot[row]][
            clamp_column(int'(request.x)+lane, int'(request.width))];
      end
    end
    return data;
  endfunction

  function automatic word_data_t expect_word(dof_word_req_t request);
    word_data_t data;
    for (int pixel = 0; pixel < WORD_PIX; pixel++) begin
      data[pixel*STORE_PIX_W+:STORE_PIX_W] =
          reference[request.level][request.slot][request.word*WORD_PIX+pixel];
    end
    return data;
  endfunction

  // banks read by a window, computed from the clamped columns
  function automatic logic [STORE_BANKS-1:0] window_banks(dof_window_req_t request);
    logic [STORE_BANKS-1:0] banks;
    banks = '0;
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      for (int lane = 0; lane < READ_LANES; lane++) begin
        int column;
        column = clamp_column(int'(request.x) + lane, int'(request.width));
        banks[(request.slot[row]%8)*2+(column/WORD_PIX)%2] = 1'b1;
      end
    end
    return banks;
  endfunction

  function automatic word_data_t random_word();
    word_data_t data;
    for (int part = 0; part < WORD_W; part += 32) begin
      data[part+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic dof_window_req_t random_window();
    dof_window_req_t request;
    int level;
    int depth;
    int base;
    int distinct;
    int mode;
    int width;
    level = $urandom_range(MAX_LEVELS - 1);
    depth = store_rows(KIND, level);
    base = $urandom_range(depth - 1);
    distinct = $urandom_range(WIN_READ_ROWS, 1);
    mode = $urandom_range(2);
    request.level = LEVEL_W'(level);
    for (int row = 0; row < WIN_READ_ROWS; row++) begin
      int offset;
      case (mode)
        0: offset = row;
        1: offset = (row < distinct) ? row : distinct - 1;
        default: offset = (row < WIN_READ_ROWS - distinct) ? WIN_READ_ROWS - distinct : row;
      endcase
      request.slot[row] = SLOT_W'((base + offset) % depth);
    end
    width = ($urandom_range(3) == 0) ? $urandom_range(level_width(level), 1) : level_width(level);
    request.width = WIDTH_W'(width);
    case ($urandom_range(
        5
    ))
      0: request.x = SX_W'($urandom_range(24) - 20);
      1: request.x = SX_W'(width - 12 + $urandom_range(20));
      default: request.x = SX_W'($urandom_range(width - 1));
    endcase
    return request;
  endfunction

  function automatic dof_word_req_t random_word_req();
    dof_word_req_t request;
    int level;
    level = $urandom_range(MAX_LEVELS - 1);
    request.write = 1'($urandom_range(1));
    request.level = LEVEL_W'(level);
    request.slot = SLOT_W'($urandom_range(store_rows(KIND, level) - 1));
    request.word = WORD_IDX_W'($urandom_range(level_words(level) - 1));
    return request;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 20) $error("store kind %0d: %s", KIND, message);
  endtask

  initial begin
    void'($urandom(SEED_OFFSET));
    errors = 0;
    done   = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      word_valid <= '0;
      word_req <= '0;
      window_queue.delete();
      for (int port = 0; port < PORTS; port++) word_queue[port].delete();
      cycle <= 0;
      if (random_cycles == 0) begin
        preload <= 1'b1;
        for (int port = 0; port < PORTS; port++) begin
          preload_level[port] = 0;
          preload_slot[port]  = port;
          preload_word[port]  = 0;
          preload_done[port]  = 1'b0;
        end
      end
    end else begin
      logic [STORE_BANKS-1:0] used;
      cycle <= cycle + 1;

      // responses due in the cycle just ended
      if (window_queue.size() != 0 && window_queue[0].due == cycle) begin
        if (!window_rsp_valid) fail($sformatf("window response missing in cycle %0d", cycle));
        else if (window_rsp !== window_queue[0].data)
          fail($sformatf("window data mismatch in cycle %0d", cycle));
        void'(window_queue.pop_front());
      end else if (window_rsp_valid) begin
        fail($sformatf("unexpected window response in cycle %0d", cycle));
      end
      for (int port = 0; port < PORTS; port++) begin
        if (word_queue[port].size() != 0 && word_queue[port][0].due == cycle) begin
          if (!word_rsp_valid[port]) fail($sformatf("port %0d response missing", port));
          else if (word_rdata[port] !== word_queue[port][0].data)
            fail($sformatf("port %0d read mismatch in cycle %0d", port, cycle));
          void'(word_queue[port].pop_front());
        end else if (word_rsp_valid[port]) begin
          fail($sformatf("unexpected port %0d response in cycle %0d", port, cycle));
        end
      end

      // requests of the cycle just ended
      used = '0;
      if (window_valid) begin
        used = window_banks(window_req);
        window_queue.push_back('{due: cycle + STORE_READ_LATENCY, data: expect_window(window_req)
                               });
        window_count++;
        if (window_req.slot[0] == window_req.slot[WIN_READ_ROWS-1]) shared_row_count++;
        if (window_req.x < 0 || int'(window_req.x) + READ_LANES > int'(window_req.width))
          clamp_count++;
        if ($countones(used) > STORE_ROW_BANKS) two_word_count++;
      end
      for (int port = 0; port < PORTS; port++) begin
        int bank;
        bank = (word_req[port].slot % 8) * 2 + word_req[port].word % 2;
        if (word_ready[port] !== !used[bank]) begin
          fail($sformatf(
               "port %0d ready %0b with bank %0d %s",
               port,
               word_ready[port],
               bank,
               used[bank] ? "busy" : "free"
               ));
        end
        if (word_valid[port] && !used[bank]) begin
          used[bank] = 1'b1;
          if (word_req[port].write) begin
            word_write_count++;
          end else begin
            word_queue[port].push_back('{due: cycle + STORE_READ_LATENCY,
                                       data: expect_word(word_req[port])});
            word_read_count++;
          end
        end else if (word_valid[port]) begin
          stall_count++;
        end
      end

      // writes land after every read of the cycle was taken
      for (int port = 0; port < PORTS; port++) begin
        if (word_valid[port] && word_ready[port] && word_req[port].write) begin
          for (int pixel = 0; pixel < WORD_PIX; pixel++) begin
            reference[word_req[port].level][word_req[port].slot]
                [word_req[port].word*WORD_PIX+pixel] = word_wdata[port][pixel*STORE_PIX_W+:STORE_PIX_W];
          end
        end
      end

      // next requests
      if (preload) begin
        logic all_done;
        all_done = 1'b1;
        window_valid <= 1'b0;
        for (int port = 0; port < PORTS; port++) begin
          if (word_valid[port] && word_ready[port]) begin
            preload_word[port]++;
            if (preload_word[port] == level_words(preload_level[port])) begin
              preload_word[port] = 0;
              preload_slot[port] += PORTS;
              if (preload_slot[port] >= store_rows(KIND, preload_level[port])) begin
                preload_slot[port] = port;
                preload_level[port]++;
                if (preload_level[port] == MAX_LEVELS) preload_done[port] = 1'b1;
              end
            end
          end
          if (!preload_done[port]) begin
            dof_word_req_t request;
            request.write = 1'b1;
            request.level = LEVEL_W'(preload_level[port]);
            request.slot  = SLOT_W'(preload_slot[port]);
            request.word  = WORD_IDX_W'(preload_word[port]);
            word_req[port] <= request;
            if (!(word_valid[port] && !word_ready[port])) word_wdata[port] <= random_word();
            all_done = 1'b0;
          end
          word_valid[port] <= !preload_done[port];
        end
        if (all_done) preload <= 1'b0;
      end else if (random_cycles < CYCLES) begin
        random_cycles++;
        window_valid <= $urandom_range(9) < 7;
        window_req   <= random_window();
        for (int port = 0; port < PORTS; port++) begin
          if (!(word_valid[port] && !word_ready[port])) begin
            word_valid[port] <= $urandom_range(9) < 6;
            word_req[port]   <= random_word_req();
            word_wdata[port] <= random_word();
          end
        end
      end else begin
        logic idle;
        idle = window_queue.size() == 0;
        window_valid <= 1'b0;
        for (int port = 0; port < PORTS; port++) begin
          if (word_ready[port]) word_valid[port] <= 1'b0;
          if (word_valid[port] || word_queue[port].size() != 0) idle = 1'b0;
        end
        if (idle) done <= 1'b1;
      end
    end
  end

  final begin
    $display("store kind %0d ports %0d: %0d windows (%0d shared rows, %0d clamped, %0d two-word),",
             KIND, PORTS, window_count, shared_row_count, clamp_count, two_word_count);
    $display("  %0d word writes, %0d word reads, %0d stalled port cycles, %0d errors",
             word_write_count, word_read_count, stall_count, errors);
    if (word_read_count == 0 || shared_row_count == 0 || clamp_count == 0 || stall_count == 0)
      $error("store kind %0d: random traffic missed a case", KIND);
  end

  // requests held while not accepted
  for (genvar port = 0; port < PORTS; port++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
        word_valid[port] && !word_ready[port] |=> word_valid[port] && $stable(
        word_req[port]
    ))
    else $error("port %0d request dropped before acceptance", port);
  end

endmodule
