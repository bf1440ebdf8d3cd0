// interface rules checked at the ports: register fields, writes to read-only registers, stream
// framing at line ends and apb transfers back to back

// defined bits of every mapped register
function automatic logic [31:0] if_defined_bits(logic [11:0] offset, output bit mapped);
  logic [31:0] level_offset;
  mapped = 1'b1;
  for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
    level_offset = DOF_PYR_OFFSET_OFFSET(level);
    if (offset == level_offset[11:0]) return DOF_PYR_OFFSET_MASK;
    level_offset = DOF_PYR_PITCH_OFFSET(level);
    if (offset == level_offset[11:0]) return DOF_PITCH_MASK;
  end
  if (offset >= 12'h100 && offset < 12'h200) return 32'hffff_ffff;
  case (32'(offset))
    DOF_ID_OFFSET: return 32'hffff_ffff;
    DOF_BUILD_OFFSET:
    return DOF_BUILD_MAX_WIDTH_MASK | DOF_BUILD_MAX_LEVELS_MASK | DOF_BUILD_V_RANGE_MASK |
        DOF_BUILD_WARP_ROWS_MASK;
    DOF_CTRL_OFFSET:
    return DOF_CTRL_ENABLE_MASK | DOF_CTRL_SOURCE_MEMORY_MASK | DOF_CTRL_CFG_HOLD_MASK;
    DOF_CMD_OFFSET: return 32'h0;
    DOF_STATUS_OFFSET: return 32'hffff_01ff;
    DOF_ROW_PROGRESS_OFFSET: return DOF_ROW_PROGRESS_ROWS_MASK | DOF_ROW_PROGRESS_FRAME_MASK;
    DOF_LINE_CYCLES_OFFSET: return DOF_LINE_CYCLES_CYCLES_MASK;
    DOF_BP_CYCLES_OFFSET: return 32'hffff_ffff;
    DOF_LAST_FRAME_OFFSET:
    return DOF_LAST_FRAME_OUTCOME_MASK | DOF_LAST_FRAME_PRIOR_MASK | DOF_LAST_FRAME_FRAME_MASK;
    DOF_VALID_COUNT_OFFSET: return 32'hffff_ffff;
    DOF_STATS_FRAME_OFFSET: return DOF_STATS_FRAME_FRAME_MASK | DOF_STATS_FRAME_VALID_MASK;
    DOF_FRAMES_STARTED_OFFSET, DOF_FRAMES_COMPLETE_OFFSET, DOF_FRAMES_TRUNCATED_OFFSET,
        DOF_FRAMES_ABORTED_OFFSET, DOF_FRAMES_DROPPED_OFFSET, DOF_FRAMES_NO_REF_OFFSET,
        DOF_FRAMES_REJECTED_OFFSET, DOF_FRAMES_PRIOR_OFFSET:
    return DOF_FRAMES_COUNT_MASK;
    DOF_SHORT_LINES_OFFSET, DOF_LONG_LINES_OFFSET, DOF_EXTRA_ROWS_OFFSET:
    return DOF_STREAM_COUNT_MASK;
    DOF_STRAY_PIXELS_OFFSET: return 32'hffff_ffff;
    DOF_AXI_ERR_INFO_OFFSET:
    return DOF_AXI_ERR_INFO_VALID_MASK | DOF_AXI_ERR_INFO_CLIENT_MASK |
        DOF_AXI_ERR_INFO_RESP_MASK | DOF_AXI_ERR_INFO_COUNT_MASK;
    DOF_AXI_ERR_ADDR_LO_OFFSET: return 32'hffff_ffff;
    DOF_AXI_ERR_ADDR_HI_OFFSET: return DOF_AXI_ERR_ADDR_HI_MASK;
    DOF_INT_STATUS_OFFSET, DOF_INT_ENABLE_OFFSET: return DOF_INT_ALL_MASK;
    DOF_FRAME_SIZE_OFFSET: return DOF_FRAME_SIZE_WIDTH_MASK | DOF_FRAME_SIZE_HEIGHT_MASK;
    DOF_FLOW_CFG_OFFSET:
    return DOF_FLOW_CFG_LEVELS_MASK | DOF_FLOW_CFG_WINDOW_MASK | DOF_FLOW_CFG_ITERATIONS_MASK |
        DOF_FLOW_CFG_INPUT_12BIT_MASK | DOF_FLOW_CFG_MEDIAN_EN_MASK |
        DOF_FLOW_CFG_PRIOR_ENABLE_MASK | DOF_FLOW_CFG_CONF_THRESHOLD_MASK;
    DOF_ROW_IRQ_OFFSET: return DOF_ROW_IRQ_INTERVAL_MASK;
    DOF_PYR_BASE_LO_OFFSET(0), DOF_PYR_BASE_LO_OFFSET(1), DOF_FLOW_BASE_LO_OFFSET,
        DOF_SRC_BASE_LO_OFFSET:
    return DOF_BASE_LO_MASK;
    DOF_PYR_BASE_HI_OFFSET(0), DOF_PYR_BASE_HI_OFFSET(1), DOF_FLOW_BASE_HI_OFFSET,
        DOF_SRC_BASE_HI_OFFSET:
    return DOF_BASE_HI_MASK;
    DOF_FLOW_PITCH_OFFSET, DOF_SRC_PITCH_OFFSET, DOF_PRIOR_PITCH_OFFSET: return DOF_PITCH_MASK;
    DOF_PRIOR_OFFSET_OFFSET: return DOF_PRIOR_OFFSET_MASK;
    default: begin
      mapped = 1'b0;
      return 32'h0;
    end
  endcase
endfunction

// field monitor on every completed read
bit if_field_check = 1'b0;
int unsigned if_field_reads = 0;
int unsigned if_status_reads = 0;
int unsigned if_field_errors = 0;
logic [15:0] if_next_frame = '0;

function automatic void if_field_fail(string message);
  if_field_errors++;
  if (if_field_errors <= 10) fail(message);
endfunction

function automatic void if_check_status(logic [31:0] status);
  bit held;
  held = status[1] || status[2] || status[3] || status[6];
  if_status_reads++;
  if (held && !status[0]) begin
    if_field_fail($sformatf("STATUS 0x%08h holds a frame or a drain without BUSY", status));
  end
  if (status[0] && !held) begin
    if_field_fail($sformatf(
                  "STATUS 0x%08h shows BUSY with no frame held, pending or draining", status));
  end
  if (status[3] && status[1]) begin
    if_field_fail($sformatf("STATUS 0x%08h shows PENDING with FRONT_BUSY", status));
  end
  if (status[8] && !status[5]) begin
    if_field_fail($sformatf("STATUS 0x%08h shows PRIOR_VALID without REF_VALID", status));
  end
  if (status[31:16] < if_next_frame) begin
    if_field_fail($sformatf("STATUS.NEXT_FRAME went back from %0d to %0d without rst_n",
                            if_next_frame, status[31:16]));
  end
  if_next_frame = status[31:16];
endfunction

always @(posedge clk) begin
  logic [31:0] defined;
  logic [11:0] offset;
  bit mapped;
  if (!rst_n) if_next_frame = '0;
  if (if_field_check && rst_n && presetn && psel && penable && pready === 1'b1 && !pwrite &&
      pslverr !== 1'b1) begin
    offset = {paddr[11:2], 2'b00};
    defined = if_defined_bits(offset, mapped);
    if (mapped) begin
      if_field_reads++;
      if ((prdata & ~defined) !== 32'h0) begin
        if_field_fail($sformatf("register 0x%03h reads 0x%08h, bits 0x%08h are not defined",
                                offset, prdata, prdata & ~defined));
      end
      if (32'(offset) == DOF_STATUS_OFFSET) if_check_status(prdata);
      if (32'(offset) == DOF_LAST_FRAME_OFFSET && prdata[2:0] > 3'd5) begin
        if_field_fail($sformatf("LAST_FRAME 0x%08h holds an undefined outcome", prdata));
      end
      if (32'(offset) == DOF_AXI_ERR_INFO_OFFSET && prdata[0] && !prdata[9]) begin
        if_field_fail($sformatf("AXI_ERR_INFO 0x%08h is valid with an OKAY response", prdata));
      end
    end
  end
end

// read-only registers polled in the background
localparam logic [31:0] IF_POLLED[16] = '{
    DOF_STATUS_OFFSET,
    DOF_ROW_PROGRESS_OFFSET,
    DOF_LINE_CYCLES_OFFSET,
    DOF_BP_CYCLES_OFFSET,
    DOF_LAST_FRAME_OFFSET,
    DOF_VALID_COUNT_OFFSET,
    DOF_STATS_FRAME_OFFSET,
    DOF_FRAMES_STARTED_OFFSET,
    DOF_FRAMES_ABORTED_OFFSET,
    DOF_SHORT_LINES_OFFSET,
    DOF_STRAY_PIXELS_OFFSET,
    DOF_AXI_ERR_INFO_OFFSET,
    DOF_AXI_ERR_ADDR_HI_OFFSET,
    DOF_INT_STATUS_OFFSET,
    32'h100,
    32'h1fc
};
bit if_polling = 1'b0;

task automatic if_poll_registers();
  logic [31:0] value;
  int index;
  index = 0;
  while (if_polling) begin
    if (rst_n && presetn) reg_read(IF_POLLED[index], value);
    index = (index + 1) % 16;
    repeat (8 + $urandom % 40) @(posedge clk);
  end
endtask

// An earlier sequence runs with every completed read checked. With +if_poll the read-only
// registers are also read in the background.
task automatic test_if_fields();
  string base;
  base = "random";
  void'($value$plusargs("base=%s", base));
  if_field_check = 1'b1;
  if ($test$plusargs("if_poll")) begin
    if_polling = 1'b1;
    fork
      begin
        repeat (64) @(posedge clk);
        if_poll_registers();
      end
    join_none
  end
  case (base)
    "random": test_random();
    "memory_source": test_memory_source_back_to_back();
    "abort_states": test_hunt_abort_states();
    "interrupts": test_interrupts();
    "axi_error": test_axi_error();
    default: fail($sformatf("unknown sequence %s", base));
  endcase
  if_polling = 1'b0;
  repeat (64) @(posedge clk);
  $display("fields checked on %0d reads, %0d of STATUS, %0d errors", if_field_reads,
           if_status_reads, if_field_errors);
  if (if_field_reads < 100 || if_status_reads == 0) begin
    fail($sformatf("only %0d reads and %0d STATUS reads were checked", if_field_reads,
                   if_status_reads));
  end
endtask

// Writes to read-only registers and fields, and zeros to write-one-to-clear bits, change
// nothing once an earlier sequence has left live values in them.
task automatic if_expect_snapshot(logic [31:0] snapshot[$], string when);
  foreach (registers[index]) begin
    if (registers[index].access == ACCESS_WO) continue;
    reg_expect(registers[index].offset, snapshot[index], {registers[index].name, " ", when});
  end
endtask

task automatic test_if_ro_writes();
  string base;
  logic [31:0] snapshot[$];
  logic [31:0] patterns[4];
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] info;
  logic error;
  int live;
  base = "malformed";
  void'($value$plusargs("base=%s", base));
  case (base)
    "malformed": test_malformed_stream();
    "axi_error": test_axi_error();
    "statistics": test_statistics();
    default: fail($sformatf("unknown sequence %s", base));
  endcase
  wait_stream_done();
  wait_idle();
  repeat (8200) @(posedge clk);
  build_register_map();
  hunt_apb_check = 1'b1;

  live = 0;
  foreach (registers[index]) begin
    reg_read(registers[index].offset, value);
    snapshot.push_back(value);
    if (registers[index].access != ACCESS_RW && value != 0) live++;
  end
  $display("%0d read-only and write-one-to-clear registers hold nonzero values", live);
  if (live < 8) fail($sformatf("only %0d read-only registers hold a nonzero value", live));

  // every read-only register written with four patterns, each without pslverr
  foreach (registers[index]) begin
    if (registers[index].access != ACCESS_RO) continue;
    patterns = '{32'h0, 32'hffff_ffff, 32'h5a5a_a5a5, ~snapshot[index]};
    foreach (patterns[pattern]) begin
      u_apb.access(registers[index].offset[11:0], 1'b1, patterns[pattern], 4'hf, 1'b0, value,
                   error);
      if (error !== 1'b0) fail($sformatf("write to %s returned pslverr", registers[index].name));
    end
  end

  // zeros to the clear bits, ones to the read-only fields of AXI_ERR_INFO, undefined commands
  reg_write(DOF_INT_STATUS_OFFSET, 32'h0);
  reg_write(DOF_INT_STATUS_OFFSET, ~DOF_INT_ALL_MASK);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, ~DOF_AXI_ERR_INFO_VALID_MASK);
  reg_write(DOF_CMD_OFFSET, ~(DOF_CMD_START_MASK | DOF_CMD_ABORT_MASK));
  repeat (64) @(posedge clk);
  if_expect_snapshot(snapshot, "after writes to read-only bits");

  // each set INT_STATUS bit cleared alone
  reg_read(DOF_INT_STATUS_OFFSET, status);
  $display("INT_STATUS 0x%08h before the clears", status);
  for (int bit_index = 0; bit_index < 32; bit_index++) begin
    if (!status[bit_index]) continue;
    reg_write(DOF_INT_STATUS_OFFSET, 32'h1 << bit_index);
    status[bit_index] = 1'b0;
    reg_expect(DOF_INT_STATUS_OFFSET, status, $sformatf("INT_STATUS after clearing bit %0d",
                                                        bit_index));
  end

  // clearing VALID keeps the rest of the capture
  reg_read(DOF_AXI_ERR_INFO_OFFSET, info);
  reg_write(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK);
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, info & ~DOF_AXI_ERR_INFO_VALID_MASK,
             "AXI_ERR_INFO after clearing VALID");
  reg_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, snapshot[find_register(DOF_AXI_ERR_ADDR_LO_OFFSET)],
             "AXI_ERR_ADDR_LO after clearing VALID");
  reg_expect(DOF_AXI_ERR_ADDR_HI_OFFSET, snapshot[find_register(DOF_AXI_ERR_ADDR_HI_OFFSET)],
             "AXI_ERR_ADDR_HI after clearing VALID");
  if (base == "axi_error" && !info[0]) fail("AXI_ERR_INFO.VALID was not set after the error");
endtask

// Beats of rows first to last - 1 of a picture, each row after its line blanking. With short
// set, the last row ends one pixel early without tlast.
function automatic void if_push_rows(int stream, logic [15:0] pixels[$], int width, int first,
                                     int last, int unsigned first_gap, bit short);
  int length;
  for (int row = first; row < last; row++) begin
    length = (short && row == last - 1) ? width - 1 : width;
    for (int column = 0; column < length; column++) begin
      u_stream.push(pixels[row*width+column], row == 0 && column == 0,
                    column == width - 1, (column == 0) ? ((row == first) ? first_gap :
                                                                           line_period - width) : 0,
                    stream, row);
    end
  end
endfunction

// The expected end of a frame without a reference whose picture differs from the case.
function automatic dof_tb_expect if_expect_zero(int stream, int number, logic [31:0] outcome,
                                                logic [15:0] pixels[$], int rows, string what);
  dof_tb_expect frame;
  frame = new(test_case, layout, 0, number, int'(outcome), 1'b1);
  frame.stream = stream;
  frame.rows = rows;
  frame.pixels = pixels;
  frame.name = $sformatf("%s (number %0d)", what, number);
  scoreboard.expect_rows(stream, number, test_case.width, rows, layout);
  return frame;
endfunction

// A frame cut by an s_axis_tuser beat in the last pixel of a line. The cut line keeps its
// first WIDTH - 1 pixels and is padded with the last of them. The new frame starts with a
// line of +first_line pixels (1 or 2), ended by s_axis_tlast and padded from its last pixel,
// so with one pixel the tuser beat also carries tlast.
task automatic if_cut_at_line_end(int number, int cut_row, int case_frame, int next_frame,
                                  int unsigned blank_lines);
  dof_tb_expect cut;
  dof_tb_expect next;
  logic [15:0] cut_pixels[$];
  logic [15:0] next_pixels[$];
  logic [15:0] first_pixel;
  logic [15:0] second_pixel;
  int width;
  int stream;
  int first_line;
  width = test_case.width;
  first_line = 1;
  void'($value$plusargs("first_line=%d", first_line));

  cut_pixels = test_case.frame[case_frame].pixels;
  for (int column = 0; column < width; column++) begin
    cut_pixels[cut_row*width+column] = (column < width - 1) ? cut_pixels[cut_row*width+column] :
        cut_pixels[cut_row*width+width-2];
  end
  next_pixels = test_case.frame[next_frame].pixels;
  first_pixel = next_pixels[width-1];
  second_pixel = next_pixels[width-2];
  for (int column = 0; column < width; column++) begin
    next_pixels[column] = (first_line == 1 || column == 0) ? first_pixel : second_pixel;
  end

  stream = next_stream++;
  if_push_rows(stream, test_case.frame[case_frame].pixels, width, 0, cut_row + 1,
               blank_lines * line_period + line_period - width, 1'b1);
  cut = if_expect_zero(stream, number, DOF_OUTCOME_TRUNCATED, cut_pixels, cut_row + 1,
                       $sformatf("frame %0d cut in the last pixel of row %0d", case_frame, cut_row));
  stream = next_stream++;
  u_stream.push(first_pixel, 1'b1, first_line == 1, 0, stream, 0);
  if (first_line != 1) u_stream.push(second_pixel, 1'b0, 1'b1, 0, stream, 0);
  if_push_rows(stream, test_case.frame[next_frame].pixels, width, 1, test_case.height,
               line_period - width, 1'b0);
  next = if_expect_zero(stream, number + 1, DOF_OUTCOME_NO_REFERENCE, next_pixels,
                        test_case.height, $sformatf("frame %0d with a first line of %0d pixels",
                                                    next_frame, first_line));
  check_end(cut);
  check_end(next);
  wait_stream_done();
  wait_idle();
endtask

task automatic if_clear_reference();
  reg_write(DOF_CTRL_OFFSET, 32'h0);
  reg_write(DOF_CTRL_OFFSET, DOF_CTRL_ENABLE_MASK);
endtask

task automatic test_if_tuser_tlast();
  dof_tb_expect frame;
  int stream;
  setup_recovery(1'b0);
  hunt_apb_check = 1'b1;
  if_field_check = 1'b1;

  // cut in the middle row of the first frame, then in the last row of the frame after a
  // cleared reference, so that every frame of the pairs has no usable reference
  if_cut_at_line_end(0, test_case.height / 2, 0, 1, first_vblank_lines);
  check_counters_all(2, 0, 1, 0, 0, 1, 0, "after the first cut");
  check_stream_counters(1, 0, 0, 0, "after the first cut");
  check_error_bits(DOF_INT_LINE_MASK | DOF_INT_TRUNCATED_MASK, "after the first cut");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  check_log_empty();

  if_clear_reference();
  if_cut_at_line_end(2, test_case.height - 1, 1, 2, vblank_lines);
  check_counters_all(4, 0, 2, 0, 0, 2, 0, "after the cut in the last row");
  check_stream_counters(2, 0, 0, 0, "after the cut in the last row");
  check_error_bits(DOF_INT_LINE_MASK | DOF_INT_TRUNCATED_MASK, "after the cut in the last row");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  check_log_empty();

  // clean frames after them
  if_clear_reference();
  stream = queue_stream(test_case, 0, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 0, 4, DOF_OUTCOME_NO_REFERENCE);
  check_end(frame);
  stream = queue_stream(test_case, 1, vblank_lines, clean());
  frame  = expect_end(test_case, layout, stream, 1, 5, DOF_OUTCOME_COMPLETE);
  check_end(frame);
  wait_stream_done();
  wait_idle();
  check_log_empty();
  check_counters_all(6, 1, 2, 0, 0, 3, 0, "at the end");
  check_error_bits(32'h0, "after the clean frames");
endtask

// apb transfers back to back, psel held high from one access phase into the next setup phase
typedef struct {
  logic [11:0] addr;
  bit write;
  logic [31:0] data;
  logic [3:0] strb;
  logic [31:0] expected;
  bit error;
} if_transfer_t;

logic [11:0] if_paddr;
logic if_pwrite;
logic [31:0] if_pwdata;
logic [3:0] if_pstrb;
logic if_psel;
logic if_penable;

task automatic if_run_back_to_back(if_transfer_t transfers[$]);
  logic [31:0] read_data;
  logic error;
  u_apb.bus.get(1);
  @(negedge clk);
  if_psel = 1'b0;
  if_penable = 1'b0;
  force paddr = if_paddr;
  force pwrite = if_pwrite;
  force pwdata = if_pwdata;
  force pstrb = if_pstrb;
  force psel = if_psel;
  force penable = if_penable;
  foreach (transfers[index]) begin
    if_paddr = transfers[index].addr;
    if_pwrite = transfers[index].write;
    if_pwdata = transfers[index].write ? transfers[index].data : 32'($urandom);
    if_pstrb = transfers[index].write ? transfers[index].strb : 4'h0;
    if_psel = 1'b1;
    if_penable = 1'b0;
    @(negedge clk);
    if_penable = 1'b1;
    @(posedge clk);
    read_data = prdata;
    error = pslverr;
    if (pready !== 1'b1) begin
      fail($sformatf("transfer %0d to 0x%03h waits in its first access cycle", index,
                     transfers[index].addr));
      while (pready !== 1'b1) @(posedge clk);
      read_data = prdata;
      error = pslverr;
    end
    if (error !== transfers[index].error ||
        (!transfers[index].write && read_data !== transfers[index].expected)) begin
      fail($sformatf(
           "back-to-back transfer %0d (%s 0x%03h): data 0x%08h pslverr %b, expected 0x%08h pslverr %b",
           index, transfers[index].write ? "write" : "read", transfers[index].addr,
           read_data, error, transfers[index].expected, transfers[index].error));
    end
    @(negedge clk);
  end
  if_psel = 1'b0;
  if_penable = 1'b0;
  @(negedge clk);
  release paddr;
  release pwrite;
  release pwdata;
  release pstrb;
  release psel;
  release penable;
  u_apb.bus.put(1);
endtask

function automatic if_transfer_t if_write(logic [31:0] offset, logic [31:0] data,
                                          logic [3:0] strb = 4'hf, bit error = 1'b0);
  return '{offset[11:0], 1'b1, data, strb, 32'h0, error};
endfunction

function automatic if_transfer_t if_read(logic [31:0] offset, logic [31:0] expected,
                                         bit error = 1'b0);
  return '{offset[11:0], 1'b0, 32'h0, 4'h0, expected, error};
endfunction

task automatic test_if_apb_back_to_back();
  if_transfer_t transfers[$];
  progress_by_apb = 1'b1;
  reset_all();
  hunt_apb_check = 1'b1;
  if_field_check = 1'b1;

  // each write seen by the read in the next transfer, errors in between
  transfers.push_back(if_write(DOF_INT_ENABLE_OFFSET, 32'hffff_ffff));
  transfers.push_back(if_read(DOF_INT_ENABLE_OFFSET, DOF_INT_ALL_MASK));
  transfers.push_back(if_write(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK));
  transfers.push_back(if_read(DOF_CTRL_OFFSET, DOF_CTRL_CFG_HOLD_MASK));
  transfers.push_back(if_read(32'h02c, 32'h0, 1'b1));
  transfers.push_back(if_read(DOF_ID_OFFSET, DOF_ID_RESET));
  transfers.push_back(if_write(DOF_FRAME_SIZE_OFFSET, 32'h0abc_0def, 4'b0011));
  transfers.push_back(if_read(DOF_FRAME_SIZE_OFFSET, 32'h0000_0def));
  transfers.push_back(if_write(32'h0fc, 32'hffff_ffff, 4'hf, 1'b1));
  transfers.push_back(if_write(DOF_PYR_BASE_LO_OFFSET(0), 32'hffff_ffff));
  transfers.push_back(if_write(DOF_PYR_BASE_LO_OFFSET(1), 32'h1234_5678));
  transfers.push_back(if_read(DOF_PYR_BASE_LO_OFFSET(0), DOF_BASE_LO_MASK));
  transfers.push_back(if_read(DOF_PYR_BASE_LO_OFFSET(1), 32'h1234_5640));
  transfers.push_back(if_write(DOF_FRAMES_STARTED_OFFSET, 32'hffff_ffff));
  transfers.push_back(if_read(DOF_FRAMES_STARTED_OFFSET, 32'h0));
  transfers.push_back(if_read(DOF_BUILD_OFFSET, build_value()));
  transfers.push_back(if_write(DOF_INT_ENABLE_OFFSET, 32'h0));
  transfers.push_back(if_read(DOF_INT_ENABLE_OFFSET, 32'h0));
  transfers.push_back(if_write(DOF_CTRL_OFFSET, 32'h0));
  transfers.push_back(if_read(DOF_CTRL_OFFSET, 32'h0));
  if_run_back_to_back(transfers);
  repeat (4) @(posedge clk);

  // the same values through the ordinary master
  reg_expect(DOF_FRAME_SIZE_OFFSET, 32'h0000_0def, "FRAME_SIZE after the back-to-back transfers");
  reg_expect(DOF_PYR_BASE_LO_OFFSET(1), 32'h1234_5640, "PYR_BASE1_LO after the transfers");
  reg_expect(DOF_INT_ENABLE_OFFSET, 32'h0, "INT_ENABLE after the transfers");
endtask

// With +error_beat only some beats of a read burst carry the injected error: first, last,
// middle or odd.
initial begin
  string mode;
  if ($value$plusargs("error_beat=%s", mode)) begin
    case (mode)
      "first": u_dram.error_beat = 1;
      "last": u_dram.error_beat = 2;
      "middle": u_dram.error_beat = 3;
      "odd": u_dram.error_beat = 4;
      default: begin
        $error("unknown +error_beat=%s", mode);
        u_dram.error_beat = 0;
      end
    endcase
  end
end

// Pyramid writes and band reads of one DRAM row meet only as the two interlocks allow: a band
// read is issued with no pyramid write of its bytes outstanding, and a pyramid write with no
// band read of its bytes outstanding. Write responses of one ID return in order, as do the
// read bursts of one ID.
typedef struct {
  addr_t first;
  addr_t last;
  longint unsigned cycle;
} if_span_t;

bit if_interlock_check = 1'b0;
if_span_t if_writes[$];
if_span_t if_reads[$];
int unsigned if_interlock_reads = 0;
int unsigned if_interlock_writes = 0;
int unsigned if_interlock_errors = 0;

function automatic string if_overlap(if_span_t spans[$], addr_t first, addr_t last);
  foreach (spans[index]) begin
    if (spans[index].first <= last && first <= spans[index].last) begin
      return $sformatf("0x%010h to 0x%010h from cycle %0d", spans[index].first, spans[index].last,
                       spans[index].cycle);
    end
  end
  return "";
endfunction

always @(posedge clk) begin
  addr_t first;
  addr_t last;
  string other;
  if (!rst_n || error_response_seen) begin
    if_writes.delete();
    if_reads.delete();
  end else if (if_interlock_check) begin
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == 2'(DOF_AXI_ID_PYRAMID) &&
        if_writes.size() != 0) begin
      void'(if_writes.pop_front());
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 2'(DOF_AXI_ID_BAND) &&
        if_reads.size() != 0) begin
      void'(if_reads.pop_front());
    end
    if (m_axi_awvalid && m_axi_awready && m_axi_awid == 2'(DOF_AXI_ID_PYRAMID)) begin
      first = m_axi_awaddr;
      last = first + addr_t'(16 * (int'(m_axi_awlen) + 1) - 1);
      other = if_overlap(if_reads, first, last);
      if_interlock_writes++;
      if (other != "") begin
        if_interlock_errors++;
        if (if_interlock_errors <= 10) begin
          fail($sformatf("pyramid write 0x%010h to 0x%010h issued while the band read of %s waits",
                         first, last, other));
        end
      end
      if_writes.push_back('{first, last, cycle});
    end
    if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'(DOF_AXI_ID_BAND)) begin
      first = m_axi_araddr;
      last = first + addr_t'(16 * (int'(m_axi_arlen) + 1) - 1);
      other = if_overlap(if_writes, first, last);
      if_interlock_reads++;
      if (other != "") begin
        if_interlock_errors++;
        if (if_interlock_errors <= 10) begin
          fail($sformatf("band read 0x%010h to 0x%010h issued while the pyramid write of %s waits",
                         first, last, other));
        end
      end
      if_reads.push_back('{first, last, cycle});
    end
  end
end

task automatic test_if_interlock();
  string base;
  base = "flow";
  void'($value$plusargs("base=%s", base));
  if_interlock_check = 1'b1;
  case (base)
    "flow": test_flow();
    "random": test_random();
    "slow_pyramid_only": test_slow_pyramid_only();
    default: fail($sformatf("unknown sequence %s", base));
  endcase
  $display("interlocks checked on %0d pyramid writes and %0d band reads, %0d errors",
           if_interlock_writes, if_interlock_reads, if_interlock_errors);
  if (if_interlock_reads == 0 || if_interlock_writes == 0) begin
    fail("no band read or no pyramid write was checked");
  end
endtask

// A region that runs past 2^40 continues at address 0. +wrap=flow places the flow region and
// +wrap=pyramid pyramid buffer 1 so that their rows from the middle of the frame on wrap.
task automatic test_if_wrap();
  string region;
  int stream;
  int last_stream;
  region = "flow";
  void'($value$plusargs("wrap=%s", region));
  setup_case();
  if (region == "flow") begin
    layout.flow_base = addr_t'(0) - addr_t'((test_case.height / 2) * layout.flow_pitch);
  end else begin
    layout.pyr_base[1] = addr_t'(0) - addr_t'((test_case.height / 2) * layout.pyr_pitch[0]) -
        layout.pyr_offset[0];
  end
  layout.add_regions(u_dram.memory);
  $display("flow base 0x%010h, pyramid bases 0x%010h and 0x%010h", layout.flow_base,
           layout.pyr_base[0], layout.pyr_base[1]);
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);
  hunt_apb_check = 1'b1;
  if_interlock_check = 1'b1;

  last_stream = -1;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines);
    expect_frame(stream, frame, frame, frame == 0);
    last_stream = stream;
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO after frames across 2^40");
  check_rate_registers(last_stream);
endtask

// The flow region placed over level 0 of pyramid buffer 0. The words and pyramids may be
// corrupted, but every frame must end with its outcome and its rows.
task automatic test_if_overlap();
  logic [31:0] last_frame;
  logic [31:0] status;
  longint unsigned limit;
  setup_case();
  layout.flow_base = layout.pyr_base[0] + layout.pyr_offset[0];
  layout.add_regions(u_dram.memory);
  $display("flow base 0x%010h over pyramid buffer 0 at 0x%010h", layout.flow_base,
           layout.pyr_base[0]);
  rows_paused = 1'b1;
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  hunt_apb_check = 1'b1;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    void'(queue_case_frame(frame, (frame == 0) ? first_vblank_lines : vblank_lines));
  end
  for (int frame = 0; frame < test_case.frames; frame++) begin
    limit = cycle + frame_limit(2 * test_case.height);
    while (irq_frame !== 1'b1 && cycle < limit) @(posedge clk);
    if (irq_frame !== 1'b1) begin
      fail($sformatf("frame %0d never ended over the overlapping regions", frame));
      finish_test();
    end
    wait_frame_interrupt(last_frame, status);
    $display("frame %0d ended at cycle %0d, LAST_FRAME 0x%08h", frame, cycle, last_frame);
    if (last_frame !== record(frame, (frame == 0) ? DOF_OUTCOME_NO_REFERENCE :
                                                    DOF_OUTCOME_COMPLETE)) begin
      fail($sformatf("LAST_FRAME 0x%08h at the end of frame %0d over the overlapping regions",
                     last_frame, frame));
    end
  end
  wait_stream_done();
  wait_idle();
  check_counters_all(test_case.frames, test_case.frames - 1, 0, 0, 0, 1, 0,
                     "over the overlapping regions");
  reg_expect(DOF_ROW_PROGRESS_OFFSET,
             field(test_case.frames - 1, DOF_ROW_PROGRESS_FRAME_SHIFT) | 32'(test_case.height),
             "ROW_PROGRESS after the last frame");
  reg_expect(DOF_AXI_ERR_INFO_OFFSET, 32'h0, "AXI_ERR_INFO over the overlapping regions");
endtask
