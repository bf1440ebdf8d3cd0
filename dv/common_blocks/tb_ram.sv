module tb_ram #(
    parameter int unsigned WORDS = 860,
    parameter int unsigned WIDTH = 192,
    parameter int EXPECT_MACROS = -1,
    parameter int unsigned EXPECT_ROWS = 0,
    parameter int unsigned EXPECT_BITS = 0,
    parameter bit ADDRESS_STAGE = 1'b0,
    parameter int unsigned OPERATIONS = 40000
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned WATCHDOG_CYCLES = 2 * OPERATIONS + 1000;
  localparam int unsigned LATENCY = ADDRESS_STAGE ? 2 : 1;

  typedef struct {
    bit check;
    int unsigned address;
    logic [WIDTH-1:0] expected;
  } pending_t;

  logic clk;
  logic rst_n;
  logic enable;
  logic write;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] reference[WORDS];
  bit written[WORDS];
  int unsigned errors;
  int unsigned cycle;
  int unsigned reads_checked;
  pending_t pending[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dof_ram #(
      .WORDS        (WORDS),
      .WIDTH        (WIDTH),
      .ADDRESS_STAGE(ADDRESS_STAGE)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
  );

  // mapping
  if (EXPECT_MACROS >= 0) begin : g_expect_macros
    initial begin
      $display("%0d macros in %0d rows (body %0d deep, tail %0d deep), %0d bits",
               dut.g_macros.MACRO_COUNT, dut.g_macros.ROWS, dut.g_macros.BODY_DEPTH,
               dut.g_macros.TAIL_DEPTH, dut.g_macros.CAPACITY_BITS);
      if (dut.g_macros.MACRO_COUNT != EXPECT_MACROS || dut.g_macros.ROWS != EXPECT_ROWS ||
          dut.g_macros.CAPACITY_BITS != EXPECT_BITS) begin
        $fatal(1, "expected %0d macros in %0d rows, %0d bits", EXPECT_MACROS, EXPECT_ROWS,
               EXPECT_BITS);
      end
    end
  end else begin : g_expect_flops
    initial $display("flops, %0d words", $size(dut.g_flops.memory));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // each cycle queues one check, and the oldest is taken once rdata is due
  task automatic next_cycle(input bit check, input int unsigned address,
                            input logic [WIDTH-1:0] expected);
    pending_t entry;
    pending.push_back('{check: check, address: address, expected: expected});
    @(posedge clk);
    #1;
    if (pending.size() == LATENCY) begin
      entry = pending.pop_front();
      if (entry.check) begin
        reads_checked++;
        if (rdata !== entry.expected) begin
          errors++;
          $error("read of word %0d gave %h, expected %h", entry.address, rdata, entry.expected);
        end
      end
    end
  endtask

  task automatic access (input bit is_write, input int unsigned address);
    logic [WIDTH-1:0] expected;
    bit check;
    enable = 1'b1;
    write = is_write;
    addr = ADDR_W'(address);
    wdata = random_word();
    check = !is_write && written[address];
    expected = reference[address];
    if (is_write) begin
      reference[address] = wdata;
      written[address]   = 1'b1;
    end
    next_cycle(check, address, expected);
    enable = 1'b0;
    write  = $urandom_range(1);
    addr   = ADDR_W'($urandom_range(WORDS - 1));
    wdata  = random_word();
  endtask

  initial begin
    int unsigned address;
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    for (int unsigned index = 0; index < WORDS; index++) begin
      written[index] = 1'b0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // sweep up, then down
    for (int unsigned index = 0; index < WORDS; index++) begin
      access (1'b1, index);
    end
    for (int unsigned index = WORDS; index > 0; index--) begin
      access (1'b0, index - 1);
    end

    // random mix with idle cycles, back-to-back write and read of one word
    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      address = $urandom_range(WORDS - 1);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: access (1'b1, address);
        4, 5, 6, 7: access (1'b0, address);
        8: begin
          access (1'b1, address);
          access (1'b0, address);
        end
        default: next_cycle(1'b0, 0, '0);
      endcase
    end
    repeat (LATENCY) next_cycle(1'b0, 0, '0);

    $display("%0d reads checked, %0d errors", reads_checked, errors);
    if (errors == 0 && reads_checked > OPERATIONS / 4) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
