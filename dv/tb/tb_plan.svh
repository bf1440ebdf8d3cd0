// register copies, interrupts, clears and commands that meet an event, and status bounds

// memory rates per AXI ID
function automatic void parse_rates(string text, ref int unsigned rates[$]);
  int start;
  rates.delete();
  start = 0;
  for (int index = 0; index <= text.len(); index++) begin
    if (index == text.len() || text[index] == ",") begin
      rates.push_back(text.substr(start, index - 1).atoi());
      start = index + 1;
    end
  end
endfunction

// The rates come from the case cfg (class_ready_pct0 to 3, class_gap_pct0 to 3) or from
// +class_ready=R0,R1,R2,R3 and +class_gap=G0,G1,G2,G3, which win over the cfg.
initial begin
  string name;
  string root;
  string text;
  string key;
  int unsigned rates[$];
  bit found;
  name  = "translate8_64x16";
  root  = "dv/tests/cases";
  found = 1'b0;
  void'($value$plusargs("case=%s", name));
  void'($value$plusargs("cases=%s", root));
  if (read_random_settings({root, "/", name, "/cfg"})) begin
    // the keys are formed first, because Verilator stops on a formatted key inside the index
    for (int id = 0; id < 4; id++) begin
      key = $sformatf("class_ready_pct%0d", id);
      if (random_settings.exists(key)) begin
        u_dram.class_ready_percent[id] = random_settings[key];
        found = 1'b1;
      end
      key = $sformatf("class_gap_pct%0d", id);
      if (random_settings.exists(key)) begin
        u_dram.class_gap_percent[id] = random_settings[key];
        found = 1'b1;
      end
    end
  end
  if ($value$plusargs("class_ready=%s", text)) begin
    parse_rates(text, rates);
    if (rates.size() != 4) $fatal(1, "+class_ready needs four rates, got %s", text);
    foreach (rates[id]) u_dram.class_ready_percent[id] = rates[id];
    found = 1'b1;
  end
  if ($value$plusargs("class_gap=%s", text)) begin
    parse_rates(text, rates);
    if (rates.size() != 4) $fatal(1, "+class_gap needs four rates, got %s", text);
    foreach (rates[id]) u_dram.class_gap_percent[id] = rates[id];
    found = 1'b1;
  end
  if (found) begin
    u_dram.class_rates = 1'b1;
    $display("dram rates by ID (pyramid, flow, band, source): ready %0d %0d %0d %0d%%, gaps %0d %0d %0d %0d%%",
             u_dram.class_ready_percent[0], u_dram.class_ready_percent[1],
             u_dram.class_ready_percent[2], u_dram.class_ready_percent[3],
             u_dram.class_gap_percent[0], u_dram.class_gap_percent[1],
             u_dram.class_gap_percent[2], u_dram.class_gap_percent[3]);
  end
end

// Each interrupt output sampled at the edge after an INT_STATUS read must equal that read
// masked by the enables written before it, and while every enable has been 0 for two edges
// the outputs must be low.
bit check_irq_outputs = 1'b0;
logic [31:0] enable_written = '0;
longint unsigned enable_zero_since = 0;
bit irq_compare_due = 1'b0;
logic [31:0] irq_compare_status = '0;
logic [31:0] irq_compare_enable = '0;
int unsigned irq_compares = 0;

function automatic logic [2:0] irq_expected(logic [31:0] status, logic [31:0] enable);
  logic [31:0] active;
  active = status & enable;
  return {(active & DOF_INT_ERROR_MASK) != 0, active[DOF_INT_ROW_SHIFT], active[DOF_INT_FRAME_SHIFT]};
endfunction

always @(posedge clk) begin
  logic [2:0] want;
  if (irq_compare_due) begin
    irq_compare_due = 1'b0;
    want = irq_expected(irq_compare_status, irq_compare_enable);
    if (check_irq_outputs && register_open && {irq_error, irq_row, irq_frame} !== want) begin
      fail($sformatf(
           "interrupts %b%b%b (error, row, frame) at cycle %0d, expected %b from INT_STATUS 0x%08h read one cycle before and INT_ENABLE 0x%08h",
           irq_error,
           irq_row,
           irq_frame,
           cycle,
           want,
           irq_compare_status,
           irq_compare_enable
           ));
    end
    irq_compares++;
  end
  if (check_irq_outputs && register_open && enable_written == 0 && cycle >= enable_zero_since + 2 &&
      {irq_error, irq_row, irq_frame} !== 3'b000) begin
    fail($sformatf("interrupts %b%b%b (error, row, frame) at cycle %0d with every enable 0",
                   irq_error, irq_row, irq_frame, cycle));
  end
  if (!register_open) enable_written = '0;
  if (psel && penable && pready === 1'b1 && presetn) begin
    if (pwrite && paddr == DOF_INT_ENABLE_OFFSET[11:0]) begin
      enable_written = ((enable_written & ~strobe_bits(pstrb)) | (pwdata & strobe_bits(pstrb))) &
          DOF_INT_ALL_MASK;
      if (enable_written == 0) enable_zero_since = cycle;
    end
    if (!pwrite && paddr == DOF_INT_STATUS_OFFSET[11:0]) begin
      irq_compare_due = 1'b1;
      irq_compare_status = prdata;
      irq_compare_enable = enable_written;
    end
  end
end

function automatic logic [2:0] irq_now();
  return {irq_error, irq_row, irq_frame};
endfunction

// After a register write that completes at edge t, the outputs must still show the old state
// at edge t + 1 and the new state at edges t + 2 and t + 3.
task automatic expect_irq_step(logic [31:0] offset, logic [31:0] data, logic [2:0] earlier,
                               logic [2:0] later, string what);
  logic [2:0] seen[3];
  reg_write(offset, data);
  for (int edge_index = 0; edge_index < 3; edge_index++) begin
    @(posedge clk);
    seen[edge_index] = irq_now();
  end
  if (seen[0] !== earlier || seen[1] !== later || seen[2] !== later) begin
    fail($sformatf(
         "%s: interrupts (error, row, frame) %b %b %b at the three edges after the write of cycle %0d, expected %b %b %b",
         what,
         seen[0],
         seen[1],
         seen[2],
         u_apb.done_cycle,
         earlier,
         later,
         later
         ));
  end
endtask

function automatic logic [2:0] output_of(logic [31:0] mask);
  if (mask == DOF_INT_FRAME_MASK) return 3'b001;
  if (mask == DOF_INT_ROW_MASK) return 3'b010;
  return 3'b100;
endfunction

function automatic string source_name(logic [31:0] mask);
  case (mask)
    DOF_INT_FRAME_MASK: return "FRAME";
    DOF_INT_ROW_MASK: return "ROW";
    DOF_INT_LINE_MASK: return "LINE";
    DOF_INT_TRUNCATED_MASK: return "TRUNCATED";
    DOF_INT_EXTRA_ROWS_MASK: return "EXTRA_ROWS";
    DOF_INT_STRAY_MASK: return "STRAY";
    DOF_INT_DROPPED_MASK: return "DROPPED";
    DOF_INT_INVALID_CONFIG_MASK: return "INVALID_CONFIG";
    DOF_INT_AXI_ERROR_MASK: return "AXI_ERROR";
    default: return "unknown";
  endcase
endfunction

// One source whose status bit is set, with nothing else changing: its enable off, every other
// enable on, its enable alone on, and its clear.
task automatic exercise_source(logic [31:0] mask);
  logic [31:0] status;
  logic [2:0] others;
  string name;
  name = source_name(mask);
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & mask) == 0) begin
    fail($sformatf("INT_STATUS 0x%08h without %s after its event", status, name));
    return;
  end
  others = irq_expected(status, DOF_INT_ALL_MASK & ~mask);
  expect_irq_step(DOF_INT_ENABLE_OFFSET, 32'h0, irq_expected(status, enable_written), 3'b000,
                  {name, " enables off"});
  expect_irq_step(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK & ~mask, 3'b000, others, {
                  name, " disabled, every other source enabled"});
  expect_irq_step(DOF_INT_ENABLE_OFFSET, mask, others, output_of(mask), {name, " enabled alone"});
  expect_irq_step(DOF_INT_STATUS_OFFSET, mask, output_of(mask), 3'b000, {name, " cleared"});
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & mask) != 0) fail($sformatf("%s still set after its clear", name));
  expect_irq_step(DOF_INT_ENABLE_OFFSET, 32'h0, 3'b000, 3'b000, {name, " enable off again"});
  $display("%s: enable off, others on, alone on and clear checked at cycle %0d", name, cycle);
endtask

task automatic wait_status_bits(logic [31:0] mask, string what);
  logic [31:0] status;
  longint unsigned limit;
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & mask) == mask) break;
    if (cycle > limit) begin
      fail($sformatf("INT_STATUS 0x%08h never showed 0x%08h (%s)", status, mask, what));
      finish_test();
    end
  end
endtask

// INT_STATUS read back to back, so that the monitor compares the outputs in most cycles
bit status_polling = 1'b0;

task automatic poll_int_status();
  logic [31:0] status;
  while (status_polling) reg_read(DOF_INT_STATUS_OFFSET, status);
endtask

// Every source once, in frames numbered from first. Starts idle without a reference and ends
// idle without one, after an abort. Returns the number of frames started.
task automatic interrupt_events(int first, output int started);
  dof_tb_expect frames[$];
  dof_tb_expect dropped;
  faults_t faults;
  addr_t error_addr;
  longint unsigned limit;
  logic [31:0] status;
  int stream;

  // stray beats before any frame
  for (int index = 0; index < 3; index++) begin
    u_stream.push(16'(index), 1'b0, 1'b0, (index == 0) ? line_period : 0, -1, -1);
  end
  wait_stream_done();
  wait_status_bits(DOF_INT_STRAY_MASK, "stray beats");

  // a long line and two extra rows in a frame without a reference
  faults = clean();
  faults.long_row = 5;
  faults.long_length = test_case.width + 7;
  faults.extra_rows = 2;
  stream = queue_stream(test_case, 0, 2, faults);
  frames.push_back(expect_end(test_case, layout, stream, 0, first, DOF_OUTCOME_NO_REFERENCE));
  check_end_kept(frames[0]);
  wait_stream_done();
  wait_status_bits(DOF_INT_LINE_MASK | DOF_INT_EXTRA_ROWS_MASK | DOF_INT_ROW_MASK |
                       DOF_INT_FRAME_MASK, "frame with a long line and extra rows");

  // truncation against that frame
  faults = clean();
  faults.cut_rows = test_case.cut_rows;
  stream = queue_stream(test_case, 1, 2, faults);
  frames.push_back(expect_end(test_case, layout, stream, 1, first + 1, DOF_OUTCOME_TRUNCATED, 1'b1
                   ));
  stream = queue_stream(test_case, 0, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, first + 2, DOF_OUTCOME_NO_REFERENCE));
  check_end_kept(frames[1]);
  check_end_kept(frames[2]);
  wait_status_bits(DOF_INT_TRUNCATED_MASK, "truncated frame");

  // rejected start
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  void'(queue_stream(test_case, 1, 2, clean()));
  wait_stream_done();
  wait_status_bits(DOF_INT_INVALID_CONFIG_MASK, "rejected start");
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());

  // a frame cut to two rows in the tail of the one before, dropped by the next start
  stream = queue_stream(test_case, 0, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, first + 3, DOF_OUTCOME_NO_REFERENCE));
  faults = clean();
  faults.cut_rows = 2;
  stream = queue_stream(test_case, 1, 1, faults);
  dropped = new(test_case, layout, 1, first + 4, int'(DOF_OUTCOME_DROPPED), 1'b1);
  dropped.rows = 2;
  dropped.stream = stream;
  stream = queue_stream(test_case, 0, 0, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, first + 5, DOF_OUTCOME_NO_REFERENCE));
  check_end_kept(frames[3]);
  wait_status_bits(DOF_INT_DROPPED_MASK, "dropped frame");
  check_frame_pyramid(dropped);
  check_end_kept(frames[4]);

  // SLVERR on the last flow row of a frame with a reference
  error_addr = layout.flow_addr(0, test_case.height - 1);
  u_dram.error_addr = error_addr;
  u_dram.error_id = int'(DOF_AXI_ID_FLOW);
  u_dram.error_resp = 2'b10;
  u_dram.error_addr_once = 1'b1;
  u_dram.error_addr_armed = 1'b1;
  rows_paused = 1'b1;
  void'(queue_stream(test_case, 1, 2, clean()));
  wait_status_bits(DOF_INT_AXI_ERROR_MASK, "SLVERR on a flow write");
  wait_stream_done();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the SLVERR", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  reg_expect(DOF_LAST_FRAME_OFFSET, record(first + 6, DOF_OUTCOME_ABORTED),
             "LAST_FRAME after the SLVERR");
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  started = 7;
endtask

// Every source with its enable off and on, each output one cycle behind INT_STATUS and
// INT_ENABLE, irq_error as the OR of the enabled error bits, and the clears.
task automatic test_interrupts();
  logic [31:0] status;
  logic [31:0] remaining;
  logic [31:0] sources[$];
  int started;
  int total;
  row_irq = 4;
  setup_recovery(1'b0);
  if (test_case.cut_rows < 2) begin
    fail($sformatf("case %s has no cut frame", case_name));
    finish_test();
  end
  check_irq_outputs = 1'b1;

  // every event with every enable off, then each source on its own
  reg_write(DOF_INT_ENABLE_OFFSET, 32'h0);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  interrupt_events(0, started);
  total = started;
  reg_read(DOF_INT_STATUS_OFFSET, status);
  $display("INT_STATUS 0x%08h after every event with the enables off", status);
  sources.push_back(DOF_INT_FRAME_MASK);
  sources.push_back(DOF_INT_ROW_MASK);
  sources.push_back(DOF_INT_LINE_MASK);
  sources.push_back(DOF_INT_TRUNCATED_MASK);
  sources.push_back(DOF_INT_EXTRA_ROWS_MASK);
  sources.push_back(DOF_INT_STRAY_MASK);
  sources.push_back(DOF_INT_DROPPED_MASK);
  sources.push_back(DOF_INT_INVALID_CONFIG_MASK);
  sources.push_back(DOF_INT_AXI_ERROR_MASK);
  foreach (sources[index]) exercise_source(sources[index]);

  // the same events with every enable on, the status read back to back
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK);
  status_polling = 1'b1;
  fork
    poll_int_status();
  join_none
  interrupt_events(total, started);
  total += started;
  status_polling = 1'b0;
  repeat (8) @(posedge clk);

  // irq_error stays high until the last enabled error bit is cleared
  reg_read(DOF_INT_STATUS_OFFSET, status);
  remaining = status & DOF_INT_ERROR_MASK;
  if (remaining != DOF_INT_ERROR_MASK) begin
    fail($sformatf("INT_STATUS 0x%08h after the second round, every error bit expected", status));
  end
  expect_irq_step(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK,
                  irq_expected(status, DOF_INT_ALL_MASK), 3'b100, "FRAME and ROW cleared");
  for (int bit_index = DOF_INT_LINE_SHIFT; bit_index <= DOF_INT_AXI_ERROR_SHIFT; bit_index++) begin
    remaining = remaining & ~(32'h1 << bit_index);
    expect_irq_step(DOF_INT_STATUS_OFFSET, 32'h1 << bit_index, 3'b100, {
                    remaining != 0, 2'b00}, $sformatf("error bit %0d cleared", bit_index));
  end
  check_irq_outputs = 1'b0;
  $display("%0d INT_STATUS reads compared with the outputs", irq_compares);
  if (irq_compares < 1000) fail($sformatf("only %0d INT_STATUS reads compared", irq_compares));
  check_log_empty();
  reg_expect(DOF_FRAMES_STARTED_OFFSET, total, "FRAMES_STARTED at the end");
endtask

// Two SLVERR responses held back, the first on a pyramid write and the second on a flow write.
// The first sets INT_STATUS.AXI_ERROR (or AXI_ERR_INFO.VALID with +clear=info) and aborts, and
// the second is released so that its handshake lands a set number of cycles from a W1C of the
// bit. A W1C before the event leaves the bit set by it after a gap, one in its cycle leaves it
// set throughout, and a later one clears it. The sweep must find the cycle where the bit is
// kept, because an event in the cycle of its clear must not be lost.
typedef enum int {
  CLEAR_RESET,
  CLEAR_KEPT,
  CLEAR_CLEARED
} clear_result_e;

localparam int PYRAMID_ID = int'(DOF_AXI_ID_PYRAMID);

function automatic string clear_result_name(clear_result_e result);
  case (result)
    CLEAR_RESET: return "cleared and set again";
    CLEAR_KEPT: return "kept";
    default: return "cleared";
  endcase
endfunction

task automatic hold_all_writes();
  u_dram.hold[PYRAMID_ID] = 1'b1;
  u_dram.hold[FLOW_ID] = 1'b1;
  while (u_dram.b_active) @(negedge clk);
  @(negedge clk);
endtask

// releases the head response of one ID at once and keeps the rest of that ID back
task automatic release_head(int id);
  for (int index = 1; index < u_dram.write_responses[id].size(); index++) begin
    u_dram.write_responses[id][index].due = 64'hffff_ffff_ffff_ffff;
  end
  u_dram.write_responses[id][0].due = 0;
  u_dram.hold[id] = 1'b0;
endtask

task automatic clear_attempt(int offset, bit info_register, int attempt, int unsigned wait_states,
                             output clear_result_e result, output int actual);
  addr_t first_addr;
  addr_t second_addr;
  logic [31:0] status;
  logic [31:0] info;
  logic [31:0] address;
  logic [31:0] data;
  logic error;
  longint unsigned limit;
  longint unsigned release_at;
  longint unsigned setup_at;
  longint unsigned handshake;
  longint unsigned done;
  bit low_seen;
  int stream;

  // a frame with pyramid and flow responses waiting
  rows_paused = 1'b1;
  stream = queue_stream(test_case, attempt % 2, 2, clean());
  limit = cycle + frame_limit(test_case.height);
  forever begin
    @(negedge clk);
    if (cycle > limit) begin
      fail("no pyramid and flow responses waiting together");
      finish_test();
    end
    if (u_dram.write_responses[PYRAMID_ID].size() == 0 ||
        u_dram.write_responses[FLOW_ID].size() == 0) begin
      continue;
    end
    hold_all_writes();
    if (u_dram.write_responses[PYRAMID_ID].size() != 0 &&
        u_dram.write_responses[FLOW_ID].size() != 0) begin
      break;
    end
    u_dram.hold[PYRAMID_ID] = 1'b0;
    u_dram.hold[FLOW_ID] = 1'b0;
  end
  u_dram.write_responses[PYRAMID_ID][0].resp = 2'b10;
  u_dram.write_responses[FLOW_ID][0].resp = 2'b10;
  first_addr = u_dram.write_responses[PYRAMID_ID][0].addr;
  second_addr = u_dram.write_responses[FLOW_ID][0].addr;

  // first error, and the bit it sets
  release_head(PYRAMID_ID);
  do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == PYRAMID_ID));
  @(negedge clk);
  u_dram.hold[PYRAMID_ID] = 1'b1;
  repeat (16) @(negedge clk);
  if (info_register) begin
    reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
    if (info[0] !== 1'b1) fail($sformatf("AXI_ERR_INFO 0x%08h after the first SLVERR", info));
  end else begin
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_AXI_ERROR_MASK) == 0) begin
      fail($sformatf("INT_STATUS 0x%08h after the first SLVERR", status));
    end
  end
  if (!info_register && irq_error !== 1'b1) fail("irq_error low after the first SLVERR");

  // The flow response goes out at the edge after its release and is accepted at the next.
  @(negedge clk);
  release_at = cycle + 8;
  setup_at = longint'(release_at) + 1 + longint'(offset) - 1 - longint'(wait_states);
  fork
    begin
      while (cycle < release_at) @(negedge clk);
      release_head(FLOW_ID);
      do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == FLOW_ID));
      handshake = cycle;
    end
    begin
      while (cycle < setup_at) @(negedge clk);
      u_apb.access(info_register ? DOF_AXI_ERR_INFO_OFFSET[11:0] : DOF_INT_STATUS_OFFSET[11:0],
                   1'b1, info_register ? DOF_AXI_ERR_INFO_VALID_MASK : DOF_INT_AXI_ERROR_MASK, 4'hf,
                   1'b1, data, error);
      done = u_apb.done_cycle;
      low_seen = 1'b0;
      for (int edge_index = 0; edge_index < 8; edge_index++) begin
        @(posedge clk);
        if (irq_error !== 1'b1) low_seen = 1'b1;
      end
    end
  join
  actual = int'(longint'(done) - longint'(handshake));
  if (actual != offset) begin
    fail($sformatf("the clear came %0d cycles after the response, the test asked for %0d", actual,
                   offset));
  end

  if (info_register) begin
    reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
    reg_read(DOF_AXI_ERR_ADDR_LO_OFFSET, address);
    if (info[0] === 1'b1 && address === second_addr[31:0]) result = CLEAR_KEPT;
    else if (info[0] === 1'b0 && address === first_addr[31:0]) result = CLEAR_CLEARED;
    else begin
      fail($sformatf(
           "AXI_ERR_INFO 0x%08h with address 0x%08h after a clear %0d cycles from the second SLVERR (first at 0x%08h, second at 0x%08h)",
           info,
           address,
           actual,
           first_addr[31:0],
           second_addr[31:0]
           ));
      result = CLEAR_CLEARED;
    end
    if (info[31:16] != 16'(2 * (attempt + 1))) begin
      fail($sformatf("AXI_ERR_INFO COUNT %0d after %0d error responses", info[31:16], 2 * (attempt
                     + 1)));
    end
  end else begin
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_AXI_ERROR_MASK) == 0) result = CLEAR_CLEARED;
    else if (low_seen) result = CLEAR_RESET;
    else result = CLEAR_KEPT;
  end
  $display("attempt %0d: clear %0d cycles after the second SLVERR (edge %0d, response at %0d): %s",
           attempt, actual, done, handshake, clear_result_name(result));

  // drain, and nothing of the aborted frame is checked
  for (int id = 0; id < 2; id++) begin
    for (int index = 0; index < u_dram.write_responses[id].size(); index++) begin
      u_dram.write_responses[id][index].due = 0;
    end
    u_dram.hold[id] = 1'b0;
  end
  u_stream.flush();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the errors", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  repeat (16) @(posedge clk);
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
endtask

task automatic test_error_clear_same_cycle();
  clear_result_e results[$];
  clear_result_e result;
  logic [31:0] unused;
  logic error;
  string clear;
  bit info_register;
  int unsigned wait_states;
  int offsets[$];
  int actual;
  int kept;
  int first_offset;
  int last_offset;
  clear = "status";
  first_offset = -3;
  last_offset = 6;
  void'($value$plusargs("clear=%s", clear));
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  info_register = clear == "info";
  row_irq = 0;
  setup_recovery(1'b0);
  u_dram.gap_percent = 0;
  u_apb.gap_percent = 0;
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_AXI_ERROR_MASK);

  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = int'(u_apb.done_cycle - u_apb.setup_cycle) - 1;

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    clear_attempt(offset, info_register, offset - first_offset, wait_states, result, actual);
    results.push_back(result);
    offsets.push_back(actual);
  end

  // results must run from early to late without a lost event
  kept = 0;
  foreach (results[index]) begin
    if (results[index] == CLEAR_KEPT) kept++;
    if (index > 0 && int'(results[index]) < int'(results[index-1])) begin
      fail($sformatf("clear %0d cycles after the response %s, one cycle earlier %s", offsets[index],
                     clear_result_name(results[index]), clear_result_name(results[index-1])));
    end
  end
  if (info_register) begin
    if (kept == 0 || kept == results.size()) begin
      fail($sformatf("%0d of %0d clears of AXI_ERR_INFO.VALID kept the second error", kept,
                     results.size()));
    end
  end else begin
    if (kept != 1) begin
      fail($sformatf(
           "%0d clears of INT_STATUS.AXI_ERROR kept the bit set without a gap, expected exactly one (the clear in the cycle of the event)",
           kept));
    end else begin
      $display("cover cp_event_clear_same_cycle.axi_error 1");
    end
  end
  check_log_empty();
endtask

// BP_CYCLES against the stream's own count: a frame while ENABLE is 0, frames stalled inside by
// held AXI readies, a memory-source frame, and a stream frame whose first beat waits while the
// port is closed in memory-source mode.
task automatic expect_bp_cycles(int stream, string what);
  longint unsigned expected;
  expected = u_stream.backpressure.exists(stream) ? u_stream.backpressure[stream] : 0;
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'(expected), what);
  $display("BP_CYCLES of %s: %0d expected", what, expected);
endtask

task automatic wait_first_beat(int stream);
  while (!u_stream.first_accept.exists(stream)) @(posedge clk);
  repeat (8) @(posedge clk);
endtask

task automatic test_backpressure_count();
  dof_tb_expect frames[$];
  longint unsigned stalls_before;
  longint unsigned limit;
  longint unsigned wanted;
  int unsigned saved_ready;
  int streams[$];
  int stream;
  int held_stream;
  wanted = 1500;
  void'($value$plusargs("stall_cycles=%d", wanted));
  setup_recovery(1'b0);

  // a whole frame while disabled: taken without a stall and not counted
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  stalls_before = stall_cycles;
  void'(queue_stream(test_case, 0, 2, clean()));
  wait_stream_done();
  if (stall_cycles != stalls_before) begin
    fail($sformatf("%0d stall cycles while ENABLE was 0", stall_cycles - stalls_before));
  end
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'h0, "BP_CYCLES after a frame while disabled");
  check_counters_all(0, 0, 0, 0, 0, 0, 0, "after a frame while disabled");
  check_stream_counters(0, 0, 0, 0, "after a frame while disabled");
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));

  // frame 1 is held inside by every AXI ready low from its first row
  for (int index = 0; index < 3; index++) begin
    stream = queue_stream(test_case, index, (index == 0) ? first_vblank_lines : vblank_lines, clean(
                          ));
    streams.push_back(stream);
    frames.push_back(expect_end(
                     test_case,
                     layout,
                     stream,
                     index,
                     index,
                     (index == 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE
                     ));
  end
  wait_row_accepted(streams[1], 0);
  saved_ready = u_dram.ready_percent;
  u_dram.ready_percent = 0;
  stalls_before = stall_cycles;
  limit = cycle + watchdog_cycles / 2;
  while (stall_cycles - stalls_before < wanted && cycle < limit) @(posedge clk);
  u_dram.ready_percent = saved_ready;
  if (stall_cycles - stalls_before < wanted) begin
    fail($sformatf("the stream stalled only %0d cycles with the readies low", stall_cycles -
                   stalls_before));
  end

  // each frame's count is read once the next frame has started, which needs its front end idle
  wait_first_beat(streams[1]);
  expect_bp_cycles(streams[0], "frame 0");
  check_end(frames[0]);
  wait_first_beat(streams[2]);
  expect_bp_cycles(streams[1], "frame 1, stalled inside");
  if (u_stream.backpressure[streams[1]] < wanted) begin
    fail($sformatf("frame 1 saw %0d stall cycles, %0d wanted", u_stream.backpressure[streams[1]],
                   wanted));
  end
  check_end(frames[1]);
  check_end(frames[2]);
  wait_idle();
  expect_bp_cycles(streams[2], "frame 2");

  // a memory-source frame reports 0, while a stream frame waits at the closed port
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  stalls_before = stall_cycles;
  held_stream = queue_stream(test_case, 1, 0, clean());
  start_frame(0, 0, 1'b1, 3, stream);
  frames.push_back(expect_end(test_case, layout, stream, 0, 3, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[3]);
  wait_idle();
  reg_expect(DOF_BP_CYCLES_OFFSET, 32'h0, "BP_CYCLES after a memory-source frame");
  if (u_stream.first_accept.exists(held_stream)) begin
    fail("a stream beat was accepted in memory-source mode");
  end
  $display("stream frame held at the closed port for %0d cycles", stall_cycles - stalls_before);
  if (stall_cycles - stalls_before < 1000) fail("the stream frame did not wait at the closed port");

  // the held frame starts when the port opens, against the memory-source frame
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  frames.push_back(expect_end(test_case, layout, held_stream, 1, 4, DOF_OUTCOME_COMPLETE));
  check_end(frames[4]);
  wait_idle();
  expect_bp_cycles(held_stream, "the stream frame held before its start");
  check_log_empty();
  check_counters_all(5, 3, 0, 0, 0, 2, 0, "at the end");
endtask

// Copy of one register at a frame start. +copy_register names it, and the write lands one
// cycle before, in and one cycle after the cycle in which the frame's s_axis_tuser beat is
// accepted with the front end idle. Only the write before may reach the frame.
typedef enum int {
  COPY_REJECTS,
  COPY_LAYOUT,
  COPY_FLOW,
  COPY_ROW_IRQ,
  COPY_ENABLE,
  COPY_HOLD
} copy_kind_e;

// a write completing offset cycles from the next queued frame start
task automatic write_near_frame_start(logic [11:0] offset, logic [31:0] data, int when);
  logic [31:0] unused;
  logic error;
  longint unsigned accepted;
  longint unsigned target;
  longint unsigned wait_states;
  int unsigned starts_before;
  @(negedge clk);
  u_apb.access(offset, 1'b0, '0, 4'h0, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;
  forever begin
    @(negedge clk);
    if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
        64'(u_stream.gap_left) > wait_states + 6) begin
      break;
    end
  end
  target = longint'(cycle) + longint'(u_stream.gap_left) + 1 + longint'(when);
  starts_before = tuser_cycles.size();
  while (cycle + 1 + wait_states < target) @(negedge clk);
  u_apb.access(offset, 1'b1, data, 4'hf, 1'b1, unused, error);
  if (error) fail($sformatf("write of 0x%03h returned pslverr", offset));
  while (tuser_cycles.size() == starts_before) @(posedge clk);
  accepted = tuser_cycles[starts_before];
  $display("write of 0x%08h to 0x%03h completed at cycle %0d, frame start accepted at %0d", data,
           offset, u_apb.done_cycle, accepted);
  if (longint'(u_apb.done_cycle) - longint'(accepted) != when) begin
    fail($sformatf(
         "the write to 0x%03h completed at cycle %0d, %0d from the frame start at %0d, wanted %0d",
         offset,
         u_apb.done_cycle,
         longint'(u_apb.done_cycle) - longint'(accepted),
         accepted,
         when
         ));
  end
endtask

task automatic test_copy_race();
  dof_tb_expect previous;
  dof_tb_expect frame;
  dof_tb_layout moved;
  logic [31:0] status;
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] address;
  string register;
  copy_kind_e kind;
  bit taken;
  bit accepted;
  int last_case;
  int number;
  int rejected;
  int complete;
  int no_reference;
  int case_frame;
  int stream;
  register = "frame_size";
  void'($value$plusargs("copy_register=%s", register));
  vblank_lines = 4;
  row_irq = 0;
  setup_case();

  // a second flow placement, used by the frames that take a new flow base or pitch
  moved = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  moved.flow_base = layout.flow_base + 40'h00_0040_0000;
  moved.flow_pitch = layout.flow_pitch + 64;
  case (register)
    "flow_base_lo": moved.flow_pitch = layout.flow_pitch;
    "flow_base_hi": begin
      moved.flow_base = layout.flow_base + 40'h01_0000_0000;
      moved.flow_pitch = layout.flow_pitch;
    end
    "flow_pitch", "ctrl_cfg_hold": moved.flow_base = layout.flow_base;
    default: ;
  endcase
  layout.add_regions(u_dram.memory);
  moved.add_regions(u_dram.memory, 1'b1);
  reset_all();
  program_registers(1'b0);

  case (register)
    "frame_size": begin
      kind = COPY_REJECTS;
      address = DOF_FRAME_SIZE_OFFSET;
      new_value = frame_size_value() & ~DOF_FRAME_SIZE_WIDTH_MASK;
    end
    "flow_cfg": begin
      kind = COPY_REJECTS;
      address = DOF_FLOW_CFG_OFFSET;
      new_value = flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK;
    end
    "pyr_pitch0", "pyr_pitch1", "pyr_pitch2", "pyr_pitch3": begin
      kind = COPY_REJECTS;
      address = DOF_PYR_PITCH_OFFSET(register.substr(9, 9).atoi());
      new_value = 32'h0;
    end
    "pyr_base0_lo", "pyr_base1_lo": begin
      kind = COPY_LAYOUT;
      address = DOF_PYR_BASE_LO_OFFSET((register == "pyr_base0_lo") ? 0 : 1);
      new_value = layout.pyr_base[(register=="pyr_base0_lo")?0 : 1][31:0] + 32'h0010_0000;
    end
    "pyr_base0_hi", "pyr_base1_hi": begin
      kind = COPY_LAYOUT;
      address = DOF_PYR_BASE_HI_OFFSET((register == "pyr_base0_hi") ? 0 : 1);
      new_value = 32'(layout.pyr_base[(register=="pyr_base0_hi")?0 : 1][39:32]) + 32'h1;
    end
    "pyr_offset0", "pyr_offset1", "pyr_offset2", "pyr_offset3": begin
      kind = COPY_LAYOUT;
      address = DOF_PYR_OFFSET_OFFSET(register.substr(10, 10).atoi());
      new_value = layout.pyr_offset[register.substr(10, 10).atoi()][31:0] + 32'h0001_0000;
    end
    "flow_base_lo": begin
      kind = COPY_FLOW;
      address = DOF_FLOW_BASE_LO_OFFSET;
      new_value = moved.flow_base[31:0];
    end
    "flow_base_hi": begin
      kind = COPY_FLOW;
      address = DOF_FLOW_BASE_HI_OFFSET;
      new_value = 32'(moved.flow_base[39:32]);
    end
    "flow_pitch": begin
      kind = COPY_FLOW;
      address = DOF_FLOW_PITCH_OFFSET;
      new_value = moved.flow_pitch;
    end
    "row_irq": begin
      kind = COPY_ROW_IRQ;
      address = DOF_ROW_IRQ_OFFSET;
      new_value = 4;
    end
    "ctrl_enable": begin
      kind = COPY_ENABLE;
      address = DOF_CTRL_OFFSET;
      new_value = ctrl_value(1'b0, 1'b0);
    end
    "ctrl_cfg_hold": begin
      kind = COPY_HOLD;
      address = DOF_CTRL_OFFSET;
      new_value = ctrl_value(1'b1, 1'b0) | DOF_CTRL_CFG_HOLD_MASK;
    end
    default: begin
      fail($sformatf("unknown +copy_register=%s", register));
      finish_test();
    end
  endcase
  reg_read(address, old_value);
  $display("register %s at 0x%03h: 0x%08h, written 0x%08h near each start", register, address,
           old_value, new_value);

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  previous = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  wait_first_beat(stream);
  last_case = 0;
  number = 1;
  rejected = 0;
  complete = 0;
  no_reference = 1;

  for (int when = -1; when <= 1; when++) begin
    taken = when < 0;
    accepted = !(taken && (kind == COPY_REJECTS || kind == COPY_LAYOUT || kind == COPY_ENABLE));

    // the frame that a start with a reference continues, or case frame 0 without one
    if (last_case == 2) begin
      if (previous != null) check_end(previous);
      previous = null;
      reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
      reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
      last_case = -1;
    end
    case_frame = (last_case < 0) ? 0 : last_case + 1;
    if (kind == COPY_HOLD) reg_write(DOF_FLOW_BASE_LO_OFFSET, moved.flow_base[31:0]);
    if (kind == COPY_HOLD) reg_write(DOF_FLOW_PITCH_OFFSET, moved.flow_pitch);
    stream = queue_stream(test_case, case_frame, vblank_lines, clean());
    if (accepted) begin
      frame = expect_end(
          test_case,
          ((kind == COPY_FLOW && taken) || (kind == COPY_HOLD && !taken)) ? moved : layout,
          stream,
          case_frame,
          number,
          (last_case < 0) ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE
      );
    end
    write_near_frame_start(address[11:0], new_value, when);
    reg_read(DOF_STATUS_OFFSET, status);
    reg_write(address, old_value);
    if (kind == COPY_HOLD) begin
      reg_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
      reg_write(DOF_FLOW_PITCH_OFFSET, layout.flow_pitch);
    end
    if (kind == COPY_LAYOUT && taken && (status & DOF_STATUS_BACK_BUSY_MASK) == 0) begin
      fail($sformatf("the frame before had left the back end at the start, STATUS 0x%08h", status
           ));
    end
    if (previous != null) check_end(previous);
    previous = null;

    if (accepted) begin
      if (kind == COPY_ROW_IRQ) begin
        check_end(frame);
        if (((end_status & DOF_INT_ROW_MASK) != 0) != taken) begin
          fail($sformatf("INT_STATUS 0x%08h at the end of frame %0d, ROW %s expected", end_status,
                         number, taken ? "set" : "clear"));
        end
      end else begin
        previous = frame;
      end
      if (last_case < 0) no_reference++;
      else complete++;
      last_case = case_frame;
      number++;
    end else begin
      wait_stream_done();
      repeat (4 * line_period) @(posedge clk);
      if (kind != COPY_ENABLE) rejected++;
      reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
      last_case = -1;
    end
    $display("write %0d cycles from the start of the next frame: %s", when, accepted ? (taken ?
             "frame ran on the new value" : "frame ran on the old value") :
             "start refused on the new value");
  end
  if (previous != null) check_end(previous);
  wait_idle();
  check_log_empty();
  check_counters_all(number, complete, 0, 0, 0, no_reference, rejected, "at the end");
endtask

// Only pyramid writes held: ID 0 gets no AWREADY or WREADY from frame 1's first row until the
// stream has stalled +stall_cycles cycles, while the other IDs keep their rates. Band reads
// must go on meanwhile, and every word and pyramid row must still match.
task automatic test_slow_pyramid_only();
  dof_tb_expect frames[$];
  longint unsigned stalls_before;
  longint unsigned limit;
  longint unsigned wanted;
  int unsigned reads_before;
  int stream;
  wanted = 2000;
  void'($value$plusargs("stall_cycles=%d", wanted));
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;
  u_dram.class_rates = 1'b1;

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_COMPLETE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  check_end(frames[0]);

  wait_row_accepted(frames[1].stream, 0);
  u_dram.class_ready_percent[PYRAMID_ID] = 0;
  stalls_before = stall_cycles;
  reads_before = band_reads;
  limit = cycle + watchdog_cycles / 2;
  while (stall_cycles - stalls_before < wanted && cycle < limit) @(posedge clk);
  u_dram.class_ready_percent[PYRAMID_ID] = 80;
  $display("pyramid writes held until cycle %0d: stream stalled %0d cycles, %0d band reads meanwhile",
           cycle, stall_cycles - stalls_before, band_reads - reads_before);
  if (stall_cycles - stalls_before < wanted) begin
    fail($sformatf("the stream stalled only %0d cycles with pyramid writes held", stall_cycles -
                   stalls_before));
  end
  if (band_reads == reads_before) fail("no band read was accepted while pyramid writes were held");

  check_end(frames[1]);
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 2, 0, 0, 0, 1, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// A W1C of STRAY (+clear=stray, before any frame), EXTRA_ROWS (+clear=extra, after one
// frame, each beat a one-pixel line with s_axis_tlast) or INVALID_CONFIG (+clear=invalid, each
// beat a frame start with LEVELS 0) moved from +first_offset to +last_offset cycles around the
// acceptance of the beat that sets it again, with the bit set beforehand. Classed as for the
// AXI error: exactly one clear must keep the bit.
task automatic test_beat_clear_same_cycle();
  dof_tb_expect frame;
  clear_result_e results[$];
  clear_result_e result;
  logic [31:0] mask;
  logic [31:0] status;
  logic [31:0] unused;
  logic error;
  string clear;
  bit extra;
  bit invalid;
  bit low_seen;
  longint unsigned wait_states;
  longint unsigned target;
  longint unsigned accepted;
  longint unsigned done;
  int beats_before;
  int offsets[$];
  int actual;
  int kept;
  int first_offset;
  int last_offset;
  int stream;
  clear = "stray";
  first_offset = -3;
  last_offset = 6;
  void'($value$plusargs("clear=%s", clear));
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  extra = clear == "extra";
  invalid = clear == "invalid";
  mask = extra ? DOF_INT_EXTRA_ROWS_MASK : invalid ? DOF_INT_INVALID_CONFIG_MASK :
      DOF_INT_STRAY_MASK;
  row_irq = 0;
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;
  reg_write(DOF_INT_ENABLE_OFFSET, mask);
  if (extra) begin
    stream = queue_stream(test_case, 0, first_vblank_lines, clean());
    frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
    check_end_kept(frame);
  end
  if (invalid) reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);

  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    // the bit set by a beat of its own
    u_stream.push(16'h0, invalid, extra || invalid, 4, -1, -1);
    wait_stream_done();
    repeat (16) @(posedge clk);
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & mask) == 0) fail($sformatf("INT_STATUS 0x%08h after a %s beat", status, clear));

    // the next beat's acceptance against the clear
    u_stream.push(16'h0, invalid, extra || invalid, 60, -1, -1);
    forever begin
      @(negedge clk);
      if (!s_axis_tvalid && u_stream.beats.size() != 0 &&
          64'(u_stream.gap_left) > wait_states + 8) begin
        break;
      end
    end
    target = longint'(cycle) + longint'(u_stream.gap_left) + 1 + longint'(offset);
    beats_before = beat_cycles.size();
    while (cycle + 1 + wait_states < target) @(negedge clk);
    u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, mask, 4'hf, 1'b1, unused, error);
    done = u_apb.done_cycle;
    low_seen = 1'b0;
    for (int edge_index = 0; edge_index < 8; edge_index++) begin
      @(posedge clk);
      if (irq_error !== 1'b1) low_seen = 1'b1;
    end
    wait_stream_done();
    if (beat_cycles.size() == beats_before) begin
      fail("the timed beat was not accepted");
      finish_test();
    end
    accepted = beat_cycles[beats_before];
    actual = int'(longint'(done) - longint'(accepted));
    if (actual != offset) begin
      fail($sformatf("the clear came %0d cycles after the beat, the test asked for %0d", actual,
                     offset));
    end
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & mask) == 0) result = CLEAR_CLEARED;
    else if (low_seen) result = CLEAR_RESET;
    else result = CLEAR_KEPT;
    $display("clear %0d cycles after the %s beat (edge %0d, beat at %0d): %s", actual, clear,
             done, accepted, clear_result_name(result));
    results.push_back(result);
    offsets.push_back(actual);
  end

  kept = 0;
  foreach (results[index]) begin
    if (results[index] == CLEAR_KEPT) kept++;
    if (index > 0 && int'(results[index]) < int'(results[index-1])) begin
      fail($sformatf("clear %0d cycles after the beat %s, one cycle earlier %s", offsets[index],
                     clear_result_name(results[index]), clear_result_name(results[index-1])));
    end
  end
  if (kept != 1) begin
    fail($sformatf("%0d clears of %s kept the bit set without a gap, expected exactly one", kept,
                   clear));
  end
  if (extra) check_stream_counters(0, 0, 2 * results.size(), 0, "after the extra rows");
  else check_stream_counters(0, 0, 0, 2 * results.size(), "after the stray beats");
  if (invalid) begin
    reg_expect(DOF_FRAMES_REJECTED_OFFSET, 2 * results.size(), "FRAMES_REJECTED at the end");
  end
endtask

// Requests that meet in one cycle. +meet=two_errors: an SLVERR on a pyramid write response
// and a DECERR on a band read beat, both accepted in one cycle, where the write must be
// captured and COUNT must rise by two. +meet=abort_error: ABORT completing +abort_offset
// cycles from an SLVERR on a pyramid write response, where there must be one abort and, in
// the same cycle, the error must be captured. Then a frame without a reference and a valid
// one.
localparam int BAND_ID = int'(DOF_AXI_ID_BAND);

task automatic release_read_head(int id);
  bit in_head;
  in_head = 1'b1;
  for (int index = 0; index < u_dram.read_beats[id].size(); index++) begin
    u_dram.read_beats[id][index].due = in_head ? 0 : 64'hffff_ffff_ffff_ffff;
    if (u_dram.read_beats[id][index].last) in_head = 1'b0;
  end
  u_dram.hold[id] = 1'b0;
endtask

task automatic test_meet_errors();
  dof_tb_expect frames[$];
  logic [31:0] info;
  logic [31:0] started;
  logic [31:0] status;
  logic [31:0] data;
  logic error;
  addr_t write_addr;
  string meet;
  longint unsigned limit;
  longint unsigned release_at;
  longint unsigned setup_at;
  longint unsigned write_handshake;
  longint unsigned read_handshake;
  longint unsigned abort_done;
  int unsigned wait_states;
  int offset;
  int stream;
  meet = "two_errors";
  offset = 0;
  void'($value$plusargs("meet=%s", meet));
  void'($value$plusargs("abort_offset=%d", offset));
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  check_end(frames[0]);
  @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, data, error);
  wait_states = int'(u_apb.done_cycle - u_apb.setup_cycle) - 1;

  // frame 1 with a pyramid response and a band read waiting, everything held
  wait_row_accepted(stream, test_case.height / 2);
  limit = cycle + frame_limit(test_case.height);
  forever begin
    @(negedge clk);
    if (cycle > limit) begin
      fail("no pyramid response and band read waiting together");
      finish_test();
    end
    if (u_dram.write_responses[PYRAMID_ID].size() == 0 || u_dram.read_beats[BAND_ID].size() == 0)
      continue;
    u_dram.hold[PYRAMID_ID] = 1'b1;
    u_dram.hold[FLOW_ID] = 1'b1;
    u_dram.hold[BAND_ID] = 1'b1;
    while (u_dram.b_active || u_dram.r_active) @(negedge clk);
    if (u_dram.write_responses[PYRAMID_ID].size() != 0 && u_dram.read_beats[BAND_ID].size() != 0)
      break;
    u_dram.hold[PYRAMID_ID] = 1'b0;
    u_dram.hold[FLOW_ID] = 1'b0;
    u_dram.hold[BAND_ID] = 1'b0;
  end
  rows_paused = 1'b1;
  u_dram.gap_percent = 0;
  u_dram.write_responses[PYRAMID_ID][0].resp = 2'b10;
  write_addr = u_dram.write_responses[PYRAMID_ID][0].addr;

  @(negedge clk);
  release_at = cycle + 8;
  if (meet == "two_errors") begin
    for (int index = 0; index < u_dram.read_beats[BAND_ID].size(); index++) begin
      u_dram.read_beats[BAND_ID][index].resp = 2'b11;
      if (u_dram.read_beats[BAND_ID][index].last) break;
    end
    while (cycle < release_at) @(negedge clk);
    release_head(PYRAMID_ID);
    release_read_head(BAND_ID);
    fork
      begin
        do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == PYRAMID_ID));
        write_handshake = cycle;
      end
      begin
        do @(posedge clk); while (!(m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == BAND_ID));
        read_handshake = cycle;
      end
    join
    $display("SLVERR on the pyramid write accepted at cycle %0d, DECERR on the band read at %0d",
             write_handshake, read_handshake);
    if (write_handshake != read_handshake) begin
      fail("the two error responses were not accepted in one cycle");
    end
  end else begin
    setup_at = longint'(release_at) - longint'(offset) - longint'(wait_states);
    fork
      begin
        while (cycle < release_at) @(negedge clk);
        release_head(PYRAMID_ID);
        do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == PYRAMID_ID));
        write_handshake = cycle;
      end
      begin
        while (cycle < setup_at) @(negedge clk);
        u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, data, error);
        abort_done = u_apb.done_cycle;
      end
    join
    $display("ABORT completed at cycle %0d, SLVERR on the pyramid write accepted at %0d",
             abort_done, write_handshake);
    if (longint'(write_handshake) - longint'(abort_done) != longint'(offset)) begin
      fail($sformatf("the SLVERR came %0d cycles after the ABORT, the test asked for %0d",
                     longint'(write_handshake) - longint'(abort_done), offset));
    end
  end

  // drain
  for (int id = 0; id < 4; id++) begin
    for (int index = 0; index < u_dram.write_responses[id].size(); index++) begin
      u_dram.write_responses[id][index].due = 0;
    end
    for (int index = 0; index < u_dram.read_beats[id].size(); index++) begin
      u_dram.read_beats[id][index].due = 0;
    end
    u_dram.hold[id] = 1'b0;
  end
  u_dram.gap_percent = 20;
  u_stream.flush();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the errors", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  repeat (16) @(posedge clk);

  // one abort of frame 1, and the capture
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  check_counters_all(int'(started), 0, 0, int'(started) - 1, 0, 1, 0, "after the errors");
  reg_expect(DOF_LAST_FRAME_OFFSET, record(int'(started) - 1, DOF_OUTCOME_ABORTED),
             "LAST_FRAME after the errors");
  reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
  $display("AXI_ERR_INFO 0x%08h", info);
  if (meet == "two_errors" || offset == 0) begin
    if (info !== (DOF_AXI_ERR_INFO_VALID_MASK | field(
            PYRAMID_ID, DOF_AXI_ERR_INFO_CLIENT_SHIFT
        ) | field(
            2'b10, DOF_AXI_ERR_INFO_RESP_SHIFT
        ) | field(
            (meet == "two_errors") ? 2 : 1, DOF_AXI_ERR_INFO_COUNT_SHIFT
        ))) begin
      fail($sformatf(
           "AXI_ERR_INFO 0x%08h, expected the pyramid write's SLVERR captured with a count of %0d",
           info,
           (meet == "two_errors") ? 2 : 1
           ));
    end
    reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, write_addr[31:0], "AXI_ERR_ADDR_LO");
    reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, 32'(write_addr[39:32]), "AXI_ERR_ADDR_HI");
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;

  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, int'(started), DOF_OUTCOME_NO_REFERENCE
                   ));
  check_end(frames[1]);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, int'(started) + 1, DOF_OUTCOME_COMPLETE
                   ));
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(int'(started) + 2, 1, 0, int'(started) - 1, 0, 2, 0, "at the end");
endtask

// ABORT completing +abort_offset cycles after the acceptance of frame 1's s_axis_tuser beat,
// with frame 0 still in the back end. With the ABORT in the beat's cycle or before it the beat
// is dropped as stray input and frame 1 never starts, and with the ABORT one cycle later
// frame 1 starts and is aborted. Then a frame without a reference and a valid one. With
// +alone frame 1 comes after idle, so that nothing is outstanding and the drain ends at once.
task automatic test_abort_at_start();
  dof_tb_expect frame;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] stray;
  longint unsigned limit;
  int offset;
  int started;
  int pixels;
  int stream;
  bit alone;
  offset = 0;
  void'($value$plusargs("abort_offset=%d", offset));
  alone = $test$plusargs("alone");
  setup_recovery(1'b0);
  pixels = test_case.width * test_case.height;

  if (!alone) begin
    stream = queue_stream(test_case, 0, first_vblank_lines, clean());
    scoreboard.expect_rows(stream, 0, test_case.width, test_case.height);
    wait_first_beat(stream);
  end
  void'(queue_stream(test_case, 1, alone ? first_vblank_lines : 2, clean()));
  rows_paused = 1'b1;
  write_near_frame_start(DOF_CMD_OFFSET[11:0], DOF_CMD_ABORT_MASK, offset);
  reg_read(DOF_STATUS_OFFSET, status);
  $display("STATUS 0x%08h after the ABORT", status);
  if (!alone && (status & DOF_STATUS_DRAINING_MASK) == 0 && (status & DOF_STATUS_BUSY_MASK) == 0)
  begin
    fail("nothing was in flight at the ABORT");
  end

  wait_stream_done();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the abort", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  repeat (16) @(posedge clk);

  // frame 1 started only if the abort came after its start
  started = (alone ? 0 : 1) + ((offset > 0) ? 1 : 0);
  check_counters_all(started, 0, 0, started, 0, 0, 0, "after the abort");
  reg_expect(DOF_LAST_FRAME_OFFSET, (started > 0) ? record(started - 1, DOF_OUTCOME_ABORTED) : 0,
             "LAST_FRAME after the abort");
  reg_expect(DOF_STATUS_OFFSET, field(started, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after the drain");

  // the frames after it are numbered from the starts that the design counted
  reg_read(DOF_FRAMES_STARTED_OFFSET, value);
  started = int'(value);
  reg_read(DOF_STRAY_PIXELS_OFFSET, stray);
  $display("STRAY_PIXELS %0d of frame 1's %0d beats", stray, pixels);
  if (offset <= 0 && stray != pixels) begin
    fail($sformatf("STRAY_PIXELS %0d, every one of frame 1's %0d beats expected", stray, pixels));
  end
  if (offset > 0 && (stray > pixels || stray + test_case.width + 2 < pixels)) begin
    fail($sformatf("STRAY_PIXELS %0d after frame 1 started and was aborted (%0d beats)", stray,
                   pixels));
  end

  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  repeat (4) @(posedge clk);
  stream = queue_stream(test_case, 1, 2, clean());
  frame  = expect_end(test_case, layout, stream, 1, started, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 2, started + 1, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_idle();
  check_log_empty();
  check_counters_all(started + 2, 1, 0, started, 0, 1, 0, "at the end");
endtask

// START and ABORT in one CMD write while memory-source frame 1 runs: frame 1 ends aborted and
// the START is held through the drain, then runs as frame 2 without a reference. A second
// START while the first is held must not add a frame. Frame 3 follows against frame 2.
task automatic test_start_with_abort();
  dof_tb_expect frames[$];
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned limit;
  addr_t base;
  int stream;
  setup_recovery(1'b1);
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;

  start_frame(0, 0, 1'b1, 0, stream);
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[0]);
  start_frame(1, 0, 1'b1, 1, stream);
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  poll_status(DOF_STATUS_FRONT_BUSY_MASK, "frame 1 in the front end", status);
  repeat (2000) @(posedge clk);

  // the source of the held frame goes to the slot that frame 0 used
  base = source_slot(2);
  reg_write(DOF_SRC_BASE_LO_OFFSET, base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(base[39:32]));
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(base + addr_t'(y) * addr_t'(layout.src_pitch) + addr_t'(2 * x),
                           test_case.frame[1].pixels[y*test_case.width+x]);
    end
  end
  rows_paused = 1'b1;
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK | DOF_CMD_ABORT_MASK);
  reg_read(DOF_STATUS_OFFSET, status);
  $display("START and ABORT written at cycle %0d, STATUS 0x%08h after", u_apb.done_cycle, status);
  if ((status & DOF_STATUS_START_HELD_MASK) == 0) begin
    fail($sformatf("STATUS 0x%08h after START and ABORT in one write, START_HELD expected",
                   status));
  end
  if (status[31:16] != 16'd2) fail($sformatf("STATUS 0x%08h, NEXT_FRAME 2 expected", status));

  // a second START while one is held has no effect
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);

  // frame 1's abort is recorded when the drain ends, and the held START is taken after it
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
    if (value === record(1, DOF_OUTCOME_ABORTED)) break;
    if (cycle > limit) begin
      fail($sformatf("LAST_FRAME 0x%08h, frame 1 never ended aborted", value));
      finish_test();
    end
  end
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  frames.push_back(expect_end(test_case, layout, -1, 1, 2, DOF_OUTCOME_NO_REFERENCE));
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_ROW_MASK);
  repeat (4) @(posedge clk);
  check_end(frames[1]);
  start_frame(2, 0, 1'b1, 3, stream);
  frames.push_back(expect_end(test_case, layout, stream, 2, 3, DOF_OUTCOME_COMPLETE));
  check_end(frames[2]);
  wait_idle();
  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(4, 1, 0, 1, 0, 2, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// STATUS.DROPPING, sampled by STATUS reads back to back: never set by stray beats before the
// first frame after rst_n or in a clean frame, seen set while the beats of a rejected start and
// of an aborted frame are discarded, and clear once the input has stopped.
bit dropping_polling = 1'b0;
int unsigned dropping_reads = 0;
int unsigned dropping_set = 0;
longint unsigned dropping_first = 0;
logic [31:0] dropping_status = '0;

task automatic poll_dropping();
  logic [31:0] status;
  while (dropping_polling) begin
    reg_read(DOF_STATUS_OFFSET, status);
    dropping_reads++;
    if ((status & DOF_STATUS_DROPPING_MASK) != 0) begin
      if (dropping_set == 0) begin
        dropping_first = u_apb.done_cycle;
        dropping_status = status;
      end
      dropping_set++;
    end
  end
endtask

task automatic dropping_phase(bit start);
  if (start) begin
    dropping_reads = 0;
    dropping_set = 0;
    dropping_polling = 1'b1;
    fork
      poll_dropping();
    join_none
  end else begin
    dropping_polling = 1'b0;
    repeat (8) @(posedge clk);
  end
endtask

task automatic expect_dropping_clear(string when);
  repeat (16) @(posedge clk);
  reg_expect(DOF_STATUS_OFFSET, 32'h0, {"DROPPING ", when}, DOF_STATUS_DROPPING_MASK);
endtask

task automatic test_status_dropping();
  dof_tb_expect frame;
  longint unsigned limit;
  logic [31:0] status;
  int stream;
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;

  // stray beats before the first frame
  dropping_phase(1'b1);
  for (int index = 0; index < 3 * test_case.width; index++) begin
    u_stream.push(16'(index), 1'b0, 1'b0, (index == 0) ? 16 : 0, -1, -1);
  end
  wait_stream_done();
  dropping_phase(1'b0);
  $display("stray beats before the first frame: DROPPING in %0d of %0d STATUS reads", dropping_set,
           dropping_reads);
  if (dropping_set != 0) fail("DROPPING set by stray beats before the first frame after rst_n");

  // a clean frame
  stream = queue_stream(test_case, 0, 2, clean());
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  dropping_phase(1'b1);
  wait_stream_done();
  dropping_phase(1'b0);
  check_end(frame);
  $display("clean frame: DROPPING in %0d of %0d STATUS reads", dropping_set, dropping_reads);
  if (dropping_set != 0) fail("DROPPING set during a clean frame");

  // a rejected start
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value() & ~DOF_FLOW_CFG_LEVELS_MASK);
  void'(queue_stream(test_case, 1, 2, clean()));
  dropping_phase(1'b1);
  wait_stream_done();
  dropping_phase(1'b0);
  $display("rejected start: DROPPING in %0d of %0d STATUS reads", dropping_set, dropping_reads);
  if (dropping_set == 0) fail("DROPPING never seen while the beats of a rejected start were dropped");
  expect_dropping_clear("after the input of the rejected start stopped");
  reg_write(DOF_FLOW_CFG_OFFSET, flow_cfg_value());

  // an aborted frame
  stream = queue_stream(test_case, 0, 2, clean());
  scoreboard.expect_rows(stream, 1, test_case.width, test_case.height);
  wait_row_accepted(stream, 3);
  rows_paused = 1'b1;
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  dropping_phase(1'b1);
  wait_stream_done();
  dropping_phase(1'b0);
  $display("aborted frame: DROPPING in %0d of %0d STATUS reads", dropping_set, dropping_reads);
  if (dropping_set == 0) fail("DROPPING never seen while the rest of an aborted frame was dropped");
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the abort", status));
      finish_test();
    end
    repeat (16) @(posedge clk);
  end
  expect_dropping_clear("after the input of the aborted frame stopped");

  // the next frame ends the drop
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (4) @(posedge clk);
  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  stream = queue_stream(test_case, 1, 2, clean());
  frame = expect_end(test_case, layout, stream, 1, 2, DOF_OUTCOME_NO_REFERENCE);
  dropping_phase(1'b1);
  wait_stream_done();
  dropping_phase(1'b0);
  check_end(frame);
  if (dropping_set != 0) begin
    fail($sformatf(
         "DROPPING set in %0d of %0d STATUS reads during the frame after the abort, first at cycle %0d (STATUS 0x%08h), the frame's first beat accepted at %0d and its last at %0d",
         dropping_set,
         dropping_reads,
         dropping_first,
         dropping_status,
         u_stream.first_accept[stream],
         u_stream.last_accept[stream]
         ));
  end
  wait_idle();
  check_log_empty();
  check_counters_all(3, 0, 0, 1, 0, 2, 1, "at the end");
endtask

// The held START of memory-source mode. A START held while frame 0's front end runs survives
// ENABLE falling and rising again before that front end is idle. A START held while frame 1's
// front end runs is discarded when SOURCE_MEMORY is 0 as the front end becomes idle. A START
// written while ENABLE or SOURCE_MEMORY is 0 is ignored. Frames run only from the STARTs that
// count, and every frame number follows from them.
task automatic load_source(int case_frame, int number);
  addr_t base;
  base = source_slot(number);
  reg_write(DOF_SRC_BASE_LO_OFFSET, base[31:0]);
  reg_write(DOF_SRC_BASE_HI_OFFSET, 32'(base[39:32]));
  for (int y = 0; y < test_case.height; y++) begin
    for (int x = 0; x < test_case.width; x++) begin
      u_dram.memory.poke16(base + addr_t'(y) * addr_t'(layout.src_pitch) + addr_t'(2 * x),
                           test_case.frame[case_frame].pixels[y*test_case.width+x]);
    end
  end
endtask

task automatic expect_status_bits(logic [31:0] mask, logic [31:0] value, string what);
  logic [31:0] status;
  reg_read(DOF_STATUS_OFFSET, status);
  if ((status & mask) !== value) begin
    fail($sformatf("STATUS 0x%08h %s, expected 0x%08h under mask 0x%08h", status, what, value, mask
         ));
  end
endtask

task automatic test_held_start_rules();
  dof_tb_expect frames[$];
  logic [31:0] busy_held;
  int stream;
  setup_recovery(1'b1);
  u_apb.gap_percent = 0;
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;
  busy_held = DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_START_HELD_MASK;

  // held across ENABLE falling and rising while the front end is busy
  start_frame(0, 0, 1'b1, 0, stream);
  frames.push_back(expect_end(test_case, layout, -1, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  wait_start_taken();
  load_source(1, 1);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  expect_status_bits(busy_held, busy_held, "after a START while frame 0 is read");
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b1));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  expect_status_bits(busy_held, busy_held, "after ENABLE fell and rose with the front end busy");
  // frame 0's front end ends after ENABLE has risen again, so it sets the reference flag
  frames.push_back(expect_end(test_case, layout, -1, 1, 1, DOF_OUTCOME_COMPLETE));
  check_end(frames[0]);
  check_end(frames[1]);

  // discarded when SOURCE_MEMORY is 0 as the front end becomes idle
  load_source(2, 2);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  frames.push_back(expect_end(test_case, layout, -1, 2, 2, DOF_OUTCOME_COMPLETE));
  load_source(0, 3);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  expect_status_bits(busy_held, busy_held, "after a START while frame 2 is read");
  expect_tready_low = 1'b0;
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  wait_front_idle("with SOURCE_MEMORY at 0");
  repeat (16) @(posedge clk);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;
  expect_status_bits(DOF_STATUS_START_HELD_MASK | DOF_STATUS_NEXT_FRAME_MASK, field(
                     3, DOF_STATUS_NEXT_FRAME_SHIFT), "after SOURCE_MEMORY was 0 with the front end idle");
  check_end(frames[2]);
  wait_idle();
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 3, "FRAMES_STARTED after the discarded START");

  // ignored while ENABLE or SOURCE_MEMORY is 0
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b1));
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  expect_status_bits(DOF_STATUS_START_HELD_MASK | DOF_STATUS_BUSY_MASK, 32'h0,
                     "after a START with ENABLE at 0");
  expect_tready_low = 1'b0;
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  repeat (8) @(posedge clk);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b1));
  repeat (8) @(posedge clk);
  expect_tready_low = 1'b1;
  expect_status_bits(DOF_STATUS_START_HELD_MASK | DOF_STATUS_BUSY_MASK, 32'h0,
                     "after a START with SOURCE_MEMORY at 0");
  repeat (2000) @(posedge clk);
  reg_expect(DOF_FRAMES_STARTED_OFFSET, 3, "FRAMES_STARTED after the ignored STARTs");

  // the next STARTs run as frames 3 and 4, the first without a reference after ENABLE fell
  start_frame(0, 0, 1'b1, 3, stream);
  frames.push_back(expect_end(test_case, layout, -1, 0, 3, DOF_OUTCOME_NO_REFERENCE));
  check_end(frames[3]);
  start_frame(1, 0, 1'b1, 4, stream);
  frames.push_back(expect_end(test_case, layout, -1, 1, 4, DOF_OUTCOME_COMPLETE));
  check_end(frames[4]);
  wait_idle();
  expect_tready_low = 1'b0;
  check_log_empty();
  check_counters_all(5, 3, 0, 0, 0, 2, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// The configuration check at its limits, one memory-source START per candidate with the engine
// idle. An accepted start is aborted +abort_delay cycles after the next access could complete,
// before any source data can return, so no frame writes. Each candidate must count in
// FRAMES_STARTED or in FRAMES_REJECTED as the check's rules give.
localparam logic [31:0] WIDE_PITCH = 32'h0000_ffc0;
int unsigned abort_delay = 0;

task automatic program_check_base(int width, int height, int levels);
  reg_write(DOF_FRAME_SIZE_OFFSET, field(width, DOF_FRAME_SIZE_WIDTH_SHIFT) | field(
            height, DOF_FRAME_SIZE_HEIGHT_SHIFT));
  reg_write(DOF_FLOW_CFG_OFFSET, field(levels, DOF_FLOW_CFG_LEVELS_SHIFT) | field(
            1, DOF_FLOW_CFG_ITERATIONS_SHIFT));
  reg_write(DOF_FLOW_PITCH_OFFSET, WIDE_PITCH);
  reg_write(DOF_SRC_PITCH_OFFSET, WIDE_PITCH);
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    reg_write(DOF_PYR_PITCH_OFFSET(level), WIDE_PITCH);
  end
endtask

task automatic check_candidate(string what, int width, int height, logic [31:0] offset,
                               logic [31:0] value, bit accept, int levels = 2);
  logic [31:0] started_before;
  logic [31:0] rejected_before;
  logic [31:0] started;
  logic [31:0] rejected;
  logic [31:0] status;
  longint unsigned limit;
  longint unsigned start_done;
  program_check_base(width, height, levels);
  if (offset != 32'hffff_ffff) reg_write(offset, value);
  reg_read(DOF_FRAMES_STARTED_OFFSET, started_before);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, rejected_before);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_START_MASK);
  start_done = u_apb.done_cycle;
  repeat (abort_delay) @(posedge clk);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  $display("%s: START completed at cycle %0d, ABORT at %0d", what, start_done, u_apb.done_cycle);
  limit = cycle + 20000;
  forever begin
    reg_read(DOF_STATUS_OFFSET, status);
    if ((status & (DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK)) == 0) break;
    if (cycle > limit) begin
      fail($sformatf("STATUS 0x%08h long after the start of %s", status, what));
      finish_test();
    end
    repeat (8) @(posedge clk);
  end
  reg_read(DOF_FRAMES_STARTED_OFFSET, started);
  reg_read(DOF_FRAMES_REJECTED_OFFSET, rejected);
  $display("%s: %s", what, (started != started_before) ? "accepted" : (rejected != rejected_before
           ) ? "rejected" : "neither accepted nor rejected");
  if (accept && !(started == started_before + 1 && rejected == rejected_before)) begin
    fail($sformatf("%s must be accepted: FRAMES_STARTED %0d to %0d, FRAMES_REJECTED %0d to %0d",
                   what, started_before, started, rejected_before, rejected));
  end
  if (!accept && !(started == started_before && rejected == rejected_before + 1)) begin
    fail($sformatf("%s must be rejected: FRAMES_STARTED %0d to %0d, FRAMES_REJECTED %0d to %0d",
                   what, started_before, started, rejected_before, rejected));
  end
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
endtask

task automatic test_config_check();
  logic [31:0] cfg;
  int max_width;
  int max_levels;
  int none;
  max_width = int'(dof_pkg::MAX_WIDTH);
  max_levels = int'(dof_pkg::MAX_LEVELS);
  none = -1;
  void'($value$plusargs("abort_delay=%d", abort_delay));
  setup_recovery(1'b1);
  u_apb.gap_percent = 0;
  u_dram.latency_min = 400;
  u_dram.latency_max = 600;
  reg_write(DOF_INT_ENABLE_OFFSET, 32'h0);

  // frame size
  check_candidate("WIDTH 16", 16, 16, 32'(none), 0, 1'b1);
  check_candidate("WIDTH 15", 15, 16, 32'(none), 0, 1'b0);
  check_candidate("WIDTH MAX_WIDTH", max_width, 16, 32'(none), 0, 1'b1);
  check_candidate("WIDTH MAX_WIDTH + 1", max_width + 1, 16, 32'(none), 0, 1'b0);
  check_candidate("HEIGHT 8", 64, 8, 32'(none), 0, 1'b1);
  check_candidate("HEIGHT 7", 64, 7, 32'(none), 0, 1'b0);
  check_candidate("HEIGHT 4095", 64, 4095, 32'(none), 0, 1'b1);

  // levels and iterations
  cfg = field(1, DOF_FLOW_CFG_ITERATIONS_SHIFT);
  check_candidate("LEVELS 0", 64, 16, DOF_FLOW_CFG_OFFSET, cfg, 1'b0);
  check_candidate("LEVELS 1", 64, 16, DOF_FLOW_CFG_OFFSET, cfg | field(1, DOF_FLOW_CFG_LEVELS_SHIFT
                  ), 1'b1);
  check_candidate("LEVELS MAX_LEVELS", 64, 16, DOF_FLOW_CFG_OFFSET, cfg | field(
                  max_levels, DOF_FLOW_CFG_LEVELS_SHIFT), 1'b1);
  if (max_levels < 7) begin
    check_candidate("LEVELS MAX_LEVELS + 1", 64, 16, DOF_FLOW_CFG_OFFSET, cfg | field(
                    max_levels + 1, DOF_FLOW_CFG_LEVELS_SHIFT), 1'b0);
  end
  cfg = field(2, DOF_FLOW_CFG_LEVELS_SHIFT) | field(3, DOF_FLOW_CFG_WINDOW_SHIFT);
  check_candidate("ITERATIONS 0", 64, 16, DOF_FLOW_CFG_OFFSET, cfg, 1'b0);
  check_candidate("ITERATIONS 3", 64, 16, DOF_FLOW_CFG_OFFSET, cfg | field(
                  3, DOF_FLOW_CFG_ITERATIONS_SHIFT), 1'b1);

  // pitches at WIDTH 100: flow 400 bytes, level 0 200, level 1 100, source 200
  check_candidate("FLOW_PITCH 448", 100, 16, DOF_FLOW_PITCH_OFFSET, 448, 1'b1);
  check_candidate("FLOW_PITCH 384", 100, 16, DOF_FLOW_PITCH_OFFSET, 384, 1'b0);
  check_candidate("PYR_PITCH(0) 256", 100, 16, DOF_PYR_PITCH_OFFSET(0), 256, 1'b1);
  check_candidate("PYR_PITCH(0) 192", 100, 16, DOF_PYR_PITCH_OFFSET(0), 192, 1'b0);
  check_candidate("PYR_PITCH(1) 128", 100, 16, DOF_PYR_PITCH_OFFSET(1), 128, 1'b1);
  check_candidate("PYR_PITCH(1) 64", 100, 16, DOF_PYR_PITCH_OFFSET(1), 64, 1'b0);
  check_candidate("PYR_PITCH(2) 0 at LEVELS 2", 100, 16, DOF_PYR_PITCH_OFFSET(2), 0, 1'b1);
  check_candidate("SRC_PITCH 256", 100, 16, DOF_SRC_PITCH_OFFSET, 256, 1'b1);
  check_candidate("SRC_PITCH 192", 100, 16, DOF_SRC_PITCH_OFFSET, 192, 1'b0);

  // at 128 pixels every figure is an exact multiple of 64 bytes
  check_candidate("FLOW_PITCH 512 at WIDTH 128", 128, 16, DOF_FLOW_PITCH_OFFSET, 512, 1'b1);
  check_candidate("PYR_PITCH(0) 256 at WIDTH 128", 128, 16, DOF_PYR_PITCH_OFFSET(0), 256, 1'b1);
  check_candidate("PYR_PITCH(1) 128 at WIDTH 128", 128, 16, DOF_PYR_PITCH_OFFSET(1), 128, 1'b1);
  check_candidate("SRC_PITCH 256 at WIDTH 128", 128, 16, DOF_SRC_PITCH_OFFSET, 256, 1'b1);
  check_candidate("PYR_PITCH(1) 64 at WIDTH 128", 128, 16, DOF_PYR_PITCH_OFFSET(1), 64, 1'b0);

  // odd widths, where a level rounded down would fit one 64-byte step less
  check_candidate("PYR_PITCH(1) 128 at WIDTH 129", 129, 16, DOF_PYR_PITCH_OFFSET(1), 128, 1'b0);
  check_candidate("PYR_PITCH(1) 192 at WIDTH 129", 129, 16, DOF_PYR_PITCH_OFFSET(1), 192, 1'b1);
  check_candidate("PYR_PITCH(2) 128 at WIDTH 257, LEVELS 3", 257, 16, DOF_PYR_PITCH_OFFSET(2), 128,
                  1'b0, 3);
  check_candidate("PYR_PITCH(2) 192 at WIDTH 257, LEVELS 3", 257, 16, DOF_PYR_PITCH_OFFSET(2), 192,
                  1'b1, 3);
  check_candidate("FLOW_PITCH 512 at WIDTH 129", 129, 16, DOF_FLOW_PITCH_OFFSET, 512, 1'b0);
  check_candidate("SRC_PITCH 256 at WIDTH 129", 129, 16, DOF_SRC_PITCH_OFFSET, 256, 1'b0);
  check_log_empty();
endtask

// Two bounds of the registers: LINE_CYCLES holds the new configuration's figure 4,096
// cycles after the back end takes a frame (seen as ROW_PROGRESS showing its number), and
// irq_frame rises no later than 8,192 cycles, plus its one cycle of delay, after the frame's
// last write response. Frames alternate between two geometries, each run with the engine idle.
longint unsigned frame_rises[$];
logic irq_frame_before = 1'b0;

always @(posedge clk) begin
  if (irq_frame === 1'b1 && irq_frame_before !== 1'b1) frame_rises.push_back(cycle);
  irq_frame_before <= irq_frame;
end

task automatic check_bounds(dof_tb_case frame_case, dof_tb_layout frame_layout, int case_frame,
                            int number, logic [31:0] outcome);
  dof_tb_expect frame;
  logic [31:0] progress;
  logic [31:0] value;
  longint unsigned taken;
  longint unsigned limit;
  longint unsigned last_response;
  longint unsigned rise;
  int unsigned expected;
  int record;
  int stream;
  stream = queue_stream(frame_case, case_frame, 2, clean());
  frame = expect_end(frame_case, frame_layout, stream, case_frame, number, outcome);

  // the take, seen in ROW_PROGRESS
  limit = cycle + frame_limit(frame_case.height);
  forever begin
    reg_read(DOF_ROW_PROGRESS_OFFSET, progress);
    if (progress[31:16] == 16'(number)) break;
    if (cycle > limit) begin
      fail($sformatf("ROW_PROGRESS never showed frame %0d", number));
      finish_test();
    end
  end
  taken = u_apb.done_cycle;
  while (cycle < taken + 4097) @(posedge clk);
  reg_read(DOF_LINE_CYCLES_OFFSET, value);
  expected = line_cycles(frame_case.width, frame_case.levels, frame_case.window_sel,
                         frame_case.iterations, dof_pkg::WARP_ROWS, 16);
  $display("frame %0d: ROW_PROGRESS showed it at cycle %0d, LINE_CYCLES %0d at %0d (formula %0d)",
           number, taken, value, u_apb.done_cycle, expected);
  if (value != 32'(expected)) begin
    fail($sformatf("LINE_CYCLES %0d 4,096 cycles after frame %0d was taken, expected %0d", value,
                   number, expected));
  end

  // FRAME after the last write response
  check_end(frame);
  record = scoreboard.find_finished(stream, number);
  if (record < 0) begin
    fail($sformatf("no row record of frame %0d", number));
    return;
  end
  last_response = scoreboard.finished[record].done[frame_case.height-1];
  rise = 0;
  foreach (frame_rises[index]) begin
    if (frame_rises[index] > last_response) begin
      rise = frame_rises[index];
      break;
    end
  end
  $display("frame %0d: last write response at cycle %0d, irq_frame rose at %0d", number,
           last_response, rise);
  if (rise == 0 || rise > last_response + 8193) begin
    fail($sformatf("irq_frame of frame %0d rose at cycle %0d, its last write response was at %0d",
                   number, rise, last_response));
  end
  wait_idle();
endtask

task automatic test_timing_bounds();
  dof_tb_case other;
  dof_tb_layout other_layout;
  dof_tb_expect frame;
  logic [31:0] value;
  string other_name;
  int stream;
  other_name = "two_object8_96x64";
  void'($value$plusargs("case2=%s", other_name));
  setup_case();
  other = load_case(other_name);
  if (other == null) finish_test();
  if (test_case.iterations != 1 || other.iterations != 1) begin
    fail("both cases must run at K = 1, where LINE_CYCLES follows the formula");
    finish_test();
  end
  other_layout = new(other.width, other.height, other.levels, dof_pkg::MAX_LEVELS);
  other_layout.add_regions(u_dram.memory, 1'b1);
  if (case_line_period(other) > line_period) line_period = case_line_period(other);
  reset_all();
  program_registers(1'b0);
  reg_expect(DOF_LINE_CYCLES_OFFSET, 32'h0, "LINE_CYCLES before the first frame");

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frame = expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  wait_idle();
  program_config(other, other_layout, 1'b0);
  check_bounds(other, other_layout, 0, 1, DOF_OUTCOME_NO_REFERENCE);
  program_config(test_case, layout, 1'b0);
  check_bounds(test_case, layout, 0, 2, DOF_OUTCOME_NO_REFERENCE);
  check_bounds(test_case, layout, 1, 3, DOF_OUTCOME_COMPLETE);
  program_config(other, other_layout, 1'b0);
  check_bounds(other, other_layout, 0, 4, DOF_OUTCOME_NO_REFERENCE);
  check_bounds(other, other_layout, 1, 5, DOF_OUTCOME_COMPLETE);
  check_log_empty();
  check_counters_all(6, 2, 0, 0, 0, 4, 0, "at the end");
endtask

// A W1C of LINE moved from +first_offset to +last_offset cycles around the s_axis_tlast of a
// short line. Every line of one frame is 20 pixels long, so each sets LINE. Even rows set the
// bit and each odd row is one attempt, classed and checked as for the AXI error.
task automatic test_line_clear_same_cycle();
  clear_result_e results[$];
  clear_result_e result;
  logic [31:0] status;
  logic [31:0] unused;
  logic [31:0] value;
  logic error;
  bit low_seen;
  longint unsigned wait_states;
  longint unsigned target;
  longint unsigned done;
  longint unsigned limit;
  int offsets[$];
  int actual;
  int kept;
  int offset;
  int first_offset;
  int last_offset;
  int length;
  int stream;
  first_offset = -3;
  last_offset = 6;
  length = 20;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  row_irq = 0;
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_LINE_MASK);
  rows_paused = 1'b1;
  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  // one frame of short lines
  stream = next_stream++;
  for (int row = 0; row < test_case.height; row++) begin
    for (int column = 0; column < length; column++) begin
      u_stream.push(test_case.frame[0].pixels[row*test_case.width+column], row == 0 && column == 0,
                    column == length - 1, (column == 0) ? ((row == 0) ? 2 * line_period : 0) +
                                                              line_period - length : 0, stream,
                    row);
    end
  end

  for (int row = 1; row + 1 < test_case.height; row += 2) begin
    offset = first_offset + row / 2;
    if (offset > last_offset) break;
    forever begin
      @(negedge clk);
      if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].row == row &&
          64'(u_stream.gap_left) > wait_states + 8) begin
        break;
      end
    end
    repeat (16) @(negedge clk);
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_LINE_MASK) == 0) fail($sformatf("LINE clear before row %0d", row));
    @(negedge clk);
    target = longint'(cycle) + longint'(u_stream.gap_left) + longint'(length) + longint'(offset);
    while (cycle + 1 + wait_states < target) @(negedge clk);
    u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, DOF_INT_LINE_MASK, 4'hf, 1'b1, unused, error);
    done = u_apb.done_cycle;
    low_seen = 1'b0;
    for (int edge_index = 0; edge_index < 8; edge_index++) begin
      @(posedge clk);
      if (irq_error !== 1'b1) low_seen = 1'b1;
    end
    wait_row_accepted(stream, row);
    actual = int'(longint'(done) - longint'(u_stream.row_end[stream][row]));
    if (actual != offset) begin
      fail($sformatf("the clear came %0d cycles after the line end, the test asked for %0d", actual,
                     offset));
    end
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_LINE_MASK) == 0) result = CLEAR_CLEARED;
    else if (low_seen) result = CLEAR_RESET;
    else result = CLEAR_KEPT;
    $display("row %0d: clear %0d cycles after the short line's end (edge %0d): %s", row, actual,
             done, clear_result_name(result));
    results.push_back(result);
    offsets.push_back(actual);
  end

  kept = 0;
  foreach (results[index]) begin
    if (results[index] == CLEAR_KEPT) kept++;
    if (index > 0 && int'(results[index]) < int'(results[index-1])) begin
      fail($sformatf("clear %0d cycles after the line end %s, one cycle earlier %s", offsets[index],
                     clear_result_name(results[index]), clear_result_name(results[index-1])));
    end
  end
  if (kept != 1) begin
    fail($sformatf("%0d clears of LINE kept the bit set without a gap, expected exactly one", kept
         ));
  end

  // the padded frame ends without a reference, and its words are not checked
  wait_stream_done();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
    if (value === record(0, DOF_OUTCOME_NO_REFERENCE)) break;
    if (cycle > limit) begin
      fail($sformatf("LAST_FRAME 0x%08h, the frame of short lines never ended", value));
      finish_test();
    end
  end
  wait_idle();
  u_dram.memory.clear_log();
  check_stream_counters(test_case.height, 0, 0, 0, "after the frame of short lines");
endtask

// A W1C of TRUNCATED moved from +first_offset to +last_offset cycles around the acceptance of
// the s_axis_tuser beat that cuts the frame before it. Every frame is cut after two rows and
// the next follows 30 line periods later. The cuts at odd frame starts set the bit, and each
// even frame start is one attempt, classed and checked as for the AXI error. A whole frame
// closes the run.
task automatic test_truncated_clear_same_cycle();
  clear_result_e results[$];
  clear_result_e result;
  faults_t faults;
  logic [31:0] status;
  logic [31:0] unused;
  logic [31:0] value;
  logic error;
  bit low_seen;
  longint unsigned wait_states;
  longint unsigned target;
  longint unsigned done;
  longint unsigned limit;
  int streams[$];
  int offsets[$];
  int actual;
  int kept;
  int attempts;
  int first_offset;
  int last_offset;
  int frames;
  first_offset = -3;
  last_offset = 6;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  attempts = last_offset - first_offset + 1;
  frames = 2 * attempts + 1;
  row_irq = 0;
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_TRUNCATED_MASK);
  rows_paused = 1'b1;
  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  faults = clean();
  faults.cut_rows = 2;
  for (int index = 0; index < frames; index++) begin
    streams.push_back(queue_stream(test_case, index % 2, (index == 0) ? 2 : 30, faults));
  end
  streams.push_back(queue_stream(test_case, 0, 30, clean()));

  for (int attempt = 0; attempt < attempts; attempt++) begin
    forever begin
      @(negedge clk);
      if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
          u_stream.beats[0].frame == streams[2*attempt+2] &&
          64'(u_stream.gap_left) > wait_states + 24) begin
        break;
      end
    end
    repeat (16) @(negedge clk);
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_TRUNCATED_MASK) == 0) begin
      fail($sformatf("TRUNCATED clear before attempt %0d", attempt));
    end
    @(negedge clk);
    target = longint'(cycle) + longint'(u_stream.gap_left) + 1 + longint'(first_offset + attempt);
    while (cycle + 1 + wait_states < target) @(negedge clk);
    u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, DOF_INT_TRUNCATED_MASK, 4'hf, 1'b1, unused,
                 error);
    done = u_apb.done_cycle;
    low_seen = 1'b0;
    for (int edge_index = 0; edge_index < 8; edge_index++) begin
      @(posedge clk);
      if (irq_error !== 1'b1) low_seen = 1'b1;
    end
    while (!u_stream.first_accept.exists(streams[2*attempt+2])) @(posedge clk);
    actual = int'(longint'(done) - longint'(u_stream.first_accept[streams[2*attempt+2]]));
    if (actual != first_offset + attempt) begin
      fail($sformatf("the clear came %0d cycles after the frame start, the test asked for %0d",
                     actual, first_offset + attempt));
    end
    reg_read(DOF_INT_STATUS_OFFSET, status);
    if ((status & DOF_INT_TRUNCATED_MASK) == 0) result = CLEAR_CLEARED;
    else if (low_seen) result = CLEAR_RESET;
    else result = CLEAR_KEPT;
    $display("attempt %0d: clear %0d cycles after the start that cuts the frame before (edge %0d): %s",
             attempt, actual, done, clear_result_name(result));
    results.push_back(result);
    offsets.push_back(actual);
  end

  kept = 0;
  foreach (results[index]) begin
    if (results[index] == CLEAR_KEPT) kept++;
    if (index > 0 && int'(results[index]) < int'(results[index-1])) begin
      fail($sformatf("clear %0d cycles after the frame start %s, one cycle earlier %s",
                     offsets[index], clear_result_name(results[index]), clear_result_name(
                     results[index-1])));
    end
  end
  if (kept != 1) begin
    fail($sformatf("%0d clears of TRUNCATED kept the bit set without a gap, expected exactly one",
                   kept));
  end

  // the closing frame has no reference and is not checked
  wait_stream_done();
  limit = cycle + frame_limit(2 * test_case.height);
  forever begin
    reg_read(DOF_LAST_FRAME_OFFSET, value);
    if (value === record(frames, DOF_OUTCOME_NO_REFERENCE)) break;
    if (cycle > limit) begin
      fail($sformatf("LAST_FRAME 0x%08h, the closing frame never ended", value));
      finish_test();
    end
  end
  wait_idle();
  u_dram.memory.clear_log();
  check_counters_all(frames + 1, 0, frames, 0, 0, 1, 0, "at the end");
endtask

// The first frame after reset is one s_axis_tuser beat followed by the next frame's. It must
// end truncated with one row padded from that pixel, all-zero words and statistics, and a
// pyramid of that row. The next frame has no reference and the one after it is valid.
task automatic test_one_pixel_frame();
  dof_tb_expect frames[$];
  dof_tb_expect single;
  logic [15:0] pixel;
  int stream;
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b0;

  pixel = test_case.frame[0].pixels[0];
  stream = next_stream++;
  u_stream.push(pixel, 1'b1, 1'b0, first_vblank_lines * line_period, stream, 0);
  single = new(test_case, layout, 0, 0, int'(DOF_OUTCOME_TRUNCATED), 1'b1);
  single.rows = 1;
  single.stream = stream;
  single.pixels.delete();
  for (int x = 0; x < test_case.width; x++) single.pixels.push_back(pixel);
  scoreboard.expect_rows(stream, 0, test_case.width, 1, layout);
  stream = queue_stream(test_case, 1, 0, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));

  check_end(single);
  if ((end_status & DOF_INT_TRUNCATED_MASK) == 0) begin
    fail("INT_STATUS.TRUNCATED not set at the end of the one-pixel frame");
  end
  check_end(frames[0]);
  check_end(frames[1]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 1, 0, 0, 1, 0, "at the end");
  check_stream_counters(0, 0, 0, 0, "at the end");
endtask

// ENABLE cleared in the middle of frame 0, which must still complete with every word. Frame 1
// streamed while ENABLE is 0 must not start and its beats must not be counted. With ENABLE set
// again, frame 1 runs without a reference and frame 2 against it.
task automatic test_enable_mid_frame();
  dof_tb_expect frames[$];
  longint unsigned stalls_before;
  int stream;
  setup_recovery(1'b0);
  expect_no_error_irq = 1'b1;

  stream = queue_stream(test_case, 0, first_vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 0, 0, DOF_OUTCOME_NO_REFERENCE));
  wait_row_accepted(stream, test_case.height / 2);
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  $display("ENABLE cleared at cycle %0d, in row %0d of frame 0", u_apb.done_cycle,
           test_case.height / 2 + 1);
  check_end(frames[0]);

  wait_stream_done();
  stalls_before = stall_cycles;
  void'(queue_stream(test_case, 1, 2, clean()));
  wait_stream_done();
  repeat (4 * line_period) @(posedge clk);
  if (stall_cycles != stalls_before) begin
    fail($sformatf("%0d stall cycles while ENABLE was 0", stall_cycles - stalls_before));
  end
  reg_expect(DOF_STATUS_OFFSET, field(1, DOF_STATUS_NEXT_FRAME_SHIFT),
             "STATUS after a frame streamed with ENABLE at 0");
  check_counters_all(1, 0, 0, 0, 0, 1, 0, "after a frame streamed with ENABLE at 0");
  check_stream_counters(0, 0, 0, 0, "after a frame streamed with ENABLE at 0");

  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  stream = queue_stream(test_case, 1, 2, clean());
  frames.push_back(expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_NO_REFERENCE));
  stream = queue_stream(test_case, 2, vblank_lines, clean());
  frames.push_back(expect_end(test_case, layout, stream, 2, 2, DOF_OUTCOME_COMPLETE));
  check_end(frames[1]);
  check_end(frames[2]);
  wait_idle();
  check_log_empty();
  check_counters_all(3, 1, 0, 0, 0, 2, 0, "at the end");
  check_error_bits(32'h0, "at the end");
endtask

// A frame start against the back end taking a pending frame. Per attempt, frame A (no
// reference) waits in the back end on its last flow response, frame B finishes its front end
// and is pending, and frame C, whose FLOW_BASE differs, starts +take_offset cycles from the
// cycle in which B is taken. A start before the take drops B and C runs without a reference.
// A start in the take's cycle or later leaves B to run on its own configuration, against A,
// and C then runs against B. Attempt 0 finds the delay from A's last response to the first
// ROW_PROGRESS read that shows B, which bounds the take from above, so the sweep crosses it.
task automatic take_attempt(dof_tb_layout moved, int number, int offset, longint unsigned delay,
                            bit calibrate, output longint unsigned measured, output bit dropped);
  dof_tb_expect first;
  dof_tb_expect pending;
  dof_tb_expect last;
  logic [31:0] status;
  logic [31:0] progress;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  addr_t last_address;
  longint unsigned limit;
  longint unsigned response;
  longint unsigned start;
  longint unsigned release_at;
  int index;
  int stream_first;
  int stream_pending;
  int stream_last;
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b0, 1'b0));
  reg_write(DOF_CTRL_OFFSET, ctrl_value(1'b1, 1'b0));
  reg_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
  reg_read(DOF_FRAMES_DROPPED_OFFSET, drops_before);

  // A held on its last flow response while B streams
  stream_first = queue_stream(test_case, 0, 2, clean());
  stream_pending = queue_stream(test_case, 1, 2, clean());
  wait_row_accepted(stream_first, test_case.height - 1);
  last_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  limit = cycle + frame_limit(test_case.height);
  index = -1;
  while (index < 0 && cycle < limit) begin
    @(negedge clk);
    index = flow_response_index(last_address);
  end
  if (index < 0) begin
    fail($sformatf("the flow burst at 0x%010h never arrived", last_address));
    finish_test();
  end
  for (int later = index; later < u_dram.write_responses[FLOW_ID].size(); later++) begin
    u_dram.write_responses[FLOW_ID][later].due = 64'hffff_ffff_ffff_ffff;
  end
  wait_stream_done();
  poll_status(DOF_STATUS_PENDING_MASK, "frame B pending", status);
  reg_write(DOF_FLOW_BASE_LO_OFFSET, moved.flow_base[31:0]);

  if (calibrate) begin
    // the take seen in ROW_PROGRESS, read back to back after the response
    @(negedge clk);
    u_dram.write_responses[FLOW_ID][0].due = 0;
    do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == FLOW_ID));
    response = cycle;
    forever begin
      reg_read(DOF_ROW_PROGRESS_OFFSET, progress);
      if (progress[31:16] == 16'(number + 1)) break;
      if (cycle > response + 20000) begin
        fail("ROW_PROGRESS never showed frame B");
        finish_test();
      end
    end
    measured = u_apb.done_cycle - response;
    stream_last = queue_stream(test_case, 2, 2, clean());
    while (!u_stream.first_accept.exists(stream_last)) @(posedge clk);
  end else begin
    // C's start offset cycles from the take, the response released to match
    stream_last = queue_stream(test_case, 2, 0, clean());
    forever begin
      @(negedge clk);
      if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
          64'(u_stream.gap_left) > delay + 16) begin
        break;
      end
    end
    start = cycle + 64'(u_stream.gap_left) + 1;
    release_at = longint'(start) - longint'(offset) - longint'(delay) - 1;
    while (cycle < release_at) @(negedge clk);
    u_dram.write_responses[FLOW_ID][0].due = 0;
    do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == FLOW_ID));
    response = cycle;
    while (!u_stream.first_accept.exists(stream_last)) @(posedge clk);
    measured = u_stream.first_accept[stream_last] - response;
  end
  for (int later = 0; later < u_dram.write_responses[FLOW_ID].size(); later++) begin
    u_dram.write_responses[FLOW_ID][later].due = 0;
  end
  reg_write(DOF_FLOW_BASE_LO_OFFSET, layout.flow_base[31:0]);
  wait_stream_done();
  wait_idle();

  // B dropped, or run on its own copy
  reg_read(DOF_FRAMES_DROPPED_OFFSET, drops_after);
  dropped = drops_after != drops_before;
  first = new(test_case, layout, 0, number, int'(DOF_OUTCOME_NO_REFERENCE), 1'b1);
  pending = new(test_case, layout, 1, number + 1,
                int'(dropped ? DOF_OUTCOME_DROPPED : DOF_OUTCOME_COMPLETE), 1'b0);
  last = new(test_case, moved, 2, number + 2,
             int'(dropped ? DOF_OUTCOME_NO_REFERENCE : DOF_OUTCOME_COMPLETE), dropped);
  check_words(first);
  check_frame_pyramid(first);
  if (!dropped) check_words(pending);
  check_frame_pyramid(pending);
  check_words(last);
  check_frame_pyramid(last);
  reg_expect(DOF_LAST_FRAME_OFFSET, record(number + 2, last.outcome), "LAST_FRAME after C");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
endtask

task automatic test_take_same_cycle();
  dof_tb_layout moved;
  longint unsigned delay;
  longint unsigned measured;
  bit dropped;
  bit seen_taken;
  int number;
  int first_offset;
  int last_offset;
  first_offset = -6;
  last_offset = 2;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  row_irq = 0;
  setup_case();
  moved = new(test_case.width, test_case.height, test_case.levels, dof_pkg::MAX_LEVELS);
  moved.flow_base = layout.flow_base + 40'h00_0040_0000;
  layout.add_regions(u_dram.memory);
  moved.add_regions(u_dram.memory, 1'b1);
  reset_all();
  program_registers(1'b0);
  u_apb.gap_percent = 0;
  rows_paused = 1'b1;

  number = 0;
  take_attempt(moved, number, 0, 0, 1'b1, delay, dropped);
  number += 3;
  $display("frame B taken %0d cycles after A's last flow response (read back to back)", delay);
  seen_taken = 1'b0;
  for (int offset = first_offset; offset <= last_offset; offset++) begin
    take_attempt(moved, number, offset, delay, 1'b0, measured, dropped);
    number += 3;
    $display("C started %0d cycles after A's last flow response (target %0d from the take seen): B %s",
             measured, offset, dropped ? "dropped" : "taken");
    if (dropped && seen_taken) fail("B dropped by a later start after an earlier one left it");
    if (!dropped) seen_taken = 1'b1;
  end
  if (!seen_taken) fail("no start came late enough to leave B pending until its take");
  check_log_empty();
endtask

// A W1C of DROPPED moved from +first_offset to +last_offset cycles around a frame start that
// drops the pending frame. Per attempt, frame A waits in the back end on its last flow
// response while B, C and D follow. C's start drops B and sets the bit, and D's start drops C
// with the clear timed against it, classed and checked as for the AXI error. Then A's response
// is released and D runs without a reference.
task automatic dropped_attempt(int number, int offset, longint unsigned wait_states,
                               output clear_result_e result, output int actual);
  logic [31:0] status;
  logic [31:0] unused;
  logic error;
  addr_t last_address;
  bit low_seen;
  longint unsigned target;
  longint unsigned done;
  longint unsigned limit;
  int index;
  int stream;
  int last;

  // A held on its last flow response
  stream = queue_stream(test_case, 0, 2, clean());
  wait_row_accepted(stream, test_case.height - 1);
  last_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  limit = cycle + frame_limit(test_case.height);
  index = -1;
  while (index < 0 && cycle < limit) begin
    @(negedge clk);
    index = flow_response_index(last_address);
  end
  if (index < 0) begin
    fail($sformatf("the flow burst at 0x%010h never arrived", last_address));
    finish_test();
  end
  for (int later = index; later < u_dram.write_responses[FLOW_ID].size(); later++) begin
    u_dram.write_responses[FLOW_ID][later].due = 64'hffff_ffff_ffff_ffff;
  end
  void'(queue_stream(test_case, 1, 2, clean()));
  void'(queue_stream(test_case, 2, 6, clean()));
  last = queue_stream(test_case, 1, 6, clean());

  // D's start against the clear
  limit = cycle + frame_limit(3 * test_case.height);
  forever begin
    @(negedge clk);
    if (!s_axis_tvalid && u_stream.beats.size() != 0 && u_stream.beats[0].user &&
        u_stream.beats[0].frame == last && 64'(u_stream.gap_left) > wait_states + 24) begin
      break;
    end
    if (cycle > limit) begin
      reg_read(DOF_STATUS_OFFSET, status);
      fail($sformatf("frame D never came up, STATUS 0x%08h", status));
      finish_test();
    end
  end
  repeat (16) @(negedge clk);
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_DROPPED_MASK) == 0) fail("DROPPED clear before the timed start");
  if ((status & DOF_INT_TRUNCATED_MASK) != 0) fail("a frame was truncated instead of pending");
  reg_read(DOF_STATUS_OFFSET, status);
  if ((status & DOF_STATUS_PENDING_MASK) == 0) begin
    fail($sformatf("STATUS 0x%08h before the timed start, a pending frame expected", status));
  end
  @(negedge clk);
  target = longint'(cycle) + longint'(u_stream.gap_left) + 1 + longint'(offset);
  while (cycle + 1 + wait_states < target) @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, DOF_INT_DROPPED_MASK, 4'hf, 1'b1, unused, error);
  done = u_apb.done_cycle;
  low_seen = 1'b0;
  for (int edge_index = 0; edge_index < 8; edge_index++) begin
    @(posedge clk);
    if (irq_error !== 1'b1) low_seen = 1'b1;
  end
  while (!u_stream.first_accept.exists(last)) @(posedge clk);
  actual = int'(longint'(done) - longint'(u_stream.first_accept[last]));
  if (actual != offset) begin
    fail($sformatf("the clear came %0d cycles after the frame start, the test asked for %0d",
                   actual, offset));
  end
  reg_read(DOF_INT_STATUS_OFFSET, status);
  if ((status & DOF_INT_DROPPED_MASK) == 0) result = CLEAR_CLEARED;
  else if (low_seen) result = CLEAR_RESET;
  else result = CLEAR_KEPT;

  // A ends and D runs
  wait_stream_done();
  for (int later = 0; later < u_dram.write_responses[FLOW_ID].size(); later++) begin
    u_dram.write_responses[FLOW_ID][later].due = 0;
  end
  wait_idle();
  reg_expect(DOF_LAST_FRAME_OFFSET, record(number + 3, DOF_OUTCOME_NO_REFERENCE),
             "LAST_FRAME after the attempt");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  u_dram.memory.clear_log();
endtask

task automatic test_dropped_clear_same_cycle();
  clear_result_e results[$];
  clear_result_e result;
  logic [31:0] unused;
  logic error;
  longint unsigned wait_states;
  int offsets[$];
  int actual;
  int kept;
  int attempts;
  int first_offset;
  int last_offset;
  first_offset = -3;
  last_offset = 6;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  attempts = last_offset - first_offset + 1;
  row_irq = 0;
  setup_recovery(1'b0);
  u_apb.gap_percent = 0;
  reg_write(DOF_INT_ENABLE_OFFSET, DOF_INT_DROPPED_MASK);
  rows_paused = 1'b1;
  @(negedge clk);
  u_apb.access(DOF_INT_STATUS_OFFSET[11:0], 1'b1, 32'h0, 4'hf, 1'b1, unused, error);
  wait_states = u_apb.done_cycle - u_apb.setup_cycle - 1;

  for (int attempt = 0; attempt < attempts; attempt++) begin
    dropped_attempt(4 * attempt, first_offset + attempt, wait_states, result, actual);
    $display("attempt %0d: clear %0d cycles after the start that drops the pending frame: %s",
             attempt, actual, clear_result_name(result));
    results.push_back(result);
    offsets.push_back(actual);
  end

  kept = 0;
  foreach (results[index]) begin
    if (results[index] == CLEAR_KEPT) kept++;
    if (index > 0 && int'(results[index]) < int'(results[index-1])) begin
      fail($sformatf("clear %0d cycles after the frame start %s, one cycle earlier %s",
                     offsets[index], clear_result_name(results[index]), clear_result_name(
                     results[index-1])));
    end
  end
  if (kept != 1) begin
    fail($sformatf("%0d clears of DROPPED kept the bit set without a gap, expected exactly one",
                   kept));
  end
  // every A after the first runs against the D before it
  check_counters_all(4 * attempts, attempts - 1, 0, 0, 2 * attempts, attempts + 1, 0, "at the end");
endtask
