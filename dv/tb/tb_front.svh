// ABORT in the padding of a short line

// Frame 0 has no reference. Rows 0 and 1 are full, row 2 is one pixel long and comes after a
// gap that lets every burst of the earlier rows retire, so the drain ends while the front end
// still pads row 2. The rows after it must be dropped as stray input, and the next frame must
// have no reference.
task automatic test_pad_abort();
  logic [15:0] pixels[$];
  logic [31:0] status;
  dof_tb_expect fresh;
  faults_t faults;
  int unsigned hblank;
  int unsigned width;
  int unsigned height;
  int stream;
  row_irq = 0;
  setup_recovery(1'b0);
  width = test_case.width;
  height = test_case.height;
  hblank = line_period - width;
  pixels = test_case.frame[0].pixels;

  rows_paused = 1'b1;
  faults = clean();
  faults.cut_rows = 2;
  stream = queue_stream(test_case, 0, 1, faults);
  u_stream.push(pixels[2*width], 1'b0, 1'b1, 8 * line_period, stream, 2);
  for (int unsigned row = 3; row < height; row++) begin
    for (int unsigned column = 0; column < width; column++) begin
      u_stream.push(pixels[row*width+column], 1'b0, column == width - 1, (column == 0) ? hblank : 0,
                    stream, int'(row));
    end
  end

  wait_row_accepted(stream, 2);
  reg_write(DOF_CMD_OFFSET, DOF_CMD_ABORT_MASK);
  $display("ABORT done at cycle %0d, %0d cycles after the short line's tlast", u_apb.done_cycle,
           u_apb.done_cycle - u_stream.row_end[stream][2]);
  wait_stream_done();
  wait_abort_interrupt("after the ABORT in the padding");
  wait_drain_end(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK | DOF_STATUS_DROPPING_MASK,
                 "in the padding");
  repeat (8) @(posedge clk);

  reg_read(DOF_STATUS_OFFSET, status);
  if ((status & DOF_STATUS_REF_VALID_MASK) != 0) begin
    fail($sformatf("STATUS 0x%08h shows REF_VALID after the aborted frame", status));
  end
  reg_expect(DOF_LAST_FRAME_OFFSET, record(0, DOF_OUTCOME_ABORTED), "LAST_FRAME after the abort");
  check_counters_all(1, 0, 0, 1, 0, 0, 0, "after the abort");
  check_stream_counters(1, 0, 0, (height - 3) * width, "after the abort");
  reg_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_LINE_MASK | DOF_INT_STRAY_MASK,
             "INT_STATUS after the abort");
  reg_write(DOF_INT_STATUS_OFFSET, DOF_INT_ALL_MASK);
  repeat (2) @(posedge clk);

  u_dram.memory.clear_log();
  scoreboard.reset_rows();
  rows_paused = 1'b0;
  stream = queue_stream(test_case, 1, 1, clean());
  fresh = expect_end(test_case, layout, stream, 1, 1, DOF_OUTCOME_NO_REFERENCE);
  check_end(fresh);
  check_counters_all(2, 0, 0, 1, 0, 1, 0, "after the next frame");
  wait_idle();
  check_log_empty();
endtask
