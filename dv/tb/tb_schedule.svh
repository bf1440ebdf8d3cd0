// The issue trace records, at the scheduler's ports, the frame starts, the ring pointers of the
// I and J rows, the flow row credits and every pixel-iteration issue. The schedule model reads
// it back and checks the issues against the slot timeline, the passes and the readiness rules
// of doc/algorithm.rst for the same port events.
int issue_trace = 0;
bit issue_trace_primed = 1'b0;
dof_pkg::dof_ring_ptr_t issue_trace_i;
dof_pkg::dof_ring_ptr_t issue_trace_j;

task automatic issue_trace_open(string path);
  dof_tb_case settings;
  int status;
  settings = new();
  if (!settings.load(case_root, case_name)) begin
    fail($sformatf("case %s cannot be loaded from %s", case_name, case_root));
    finish_test();
  end
  status = $system($sformatf("mkdir -p $(dirname %s)", path));
  issue_trace = $fopen(path, "w");
  if (issue_trace == 0) begin
    fail($sformatf("issue trace %s cannot be written", path));
    finish_test();
  end
  $fdisplay(
      issue_trace,
      "config width %0d height %0d levels %0d window %0d iterations %0d warp_rows %0d v_range %0d max_levels %0d ring_bits %0d",
      settings.width, settings.height, settings.levels, 5 + 2 * settings.window_sel,
      settings.iterations, dof_pkg::WARP_ROWS, dof_pkg::V_RANGE, dof_pkg::MAX_LEVELS,
      dof_pkg::RING_W);
endtask

`ifndef DOF_GATE_LEVEL
always @(posedge clk) begin
  if (issue_trace != 0 && rst_n) begin
    if (u_dut.u_sched.front_valid && u_dut.u_sched.front_ready) begin
      string bases;
      bases = "";
      for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
        bases = {bases, $sformatf(" %0d", u_dut.u_sched.front.base[level])};
      end
      $fdisplay(issue_trace, "front %0d %0d%s", cycle, u_dut.u_sched.front.frame.frame, bases);
    end
    if (u_dut.u_sched.back_start) begin
      $fdisplay(issue_trace, "start %0d %0d", cycle, u_dut.u_sched.back_frame.frame);
    end
    for (int level = 0; level < int'(dof_pkg::MAX_LEVELS); level++) begin
      if (!issue_trace_primed || u_dut.u_sched.i_write_ptr[level] != issue_trace_i[level]) begin
        $fdisplay(issue_trace, "i %0d %0d %0d", cycle, level, u_dut.u_sched.i_write_ptr[level]);
      end
      if (!issue_trace_primed || u_dut.u_sched.j_resident_ptr[level] != issue_trace_j[level]) begin
        $fdisplay(issue_trace, "j %0d %0d %0d", cycle, level, u_dut.u_sched.j_resident_ptr[level]);
      end
    end
    issue_trace_i = u_dut.u_sched.i_write_ptr;
    issue_trace_j = u_dut.u_sched.j_resident_ptr;
    issue_trace_primed = 1'b1;
    if (u_dut.u_sched.flow_credit) $fdisplay(issue_trace, "credit %0d", cycle);
    if (u_dut.u_sched.issue_valid && u_dut.u_sched.issue_first) begin
      $fdisplay(issue_trace, "issue %0d %0d %0d %0d %0d", cycle, u_dut.u_sched.issue.level,
                u_dut.u_sched.issue.y, u_dut.u_sched.issue.x, u_dut.u_sched.issue.iteration);
    end
  end
end
`endif

// the frames of a case at a fixed memory latency, every issue compared with the model
task automatic test_issue_times();
  string path;
  int status;
  if (!$value$plusargs("issue_trace=%s", path))
    path = {"build/tests/issue_trace_", case_name, ".txt"};
  issue_trace_open(path);
  test_flow();
  $fclose(issue_trace);
  issue_trace = 0;
  status = $system($sformatf("python3 dv/model/dof_schedule.py --issues %s", path));
  if (status != 0) fail($sformatf("issues of %s break the schedule, see the model's report", path));
endtask

// Frame 0 runs at the default line period. Once the back end has taken it, LINE_CYCLES is read
// and every later frame streams at LINE_CYCLES plus 1 %, which must see no backpressure. The
// stream can stay free of backpressure for a frame or two while the back end falls behind,
// because the front end runs up to a frame ahead, so the worst row latency of every frame
// after frame 1 must also stay within half a line period of that of frame 1.
localparam real STREAM_RATE_GROWTH = 0.5;

function automatic real worst_row_latency(int stream, int number);
  real latency;
  real worst;
  worst = -1.0e9;
  if (!u_stream.row_end.exists(stream)) return worst;
  foreach (scoreboard.finished[index]) begin
    if (scoreboard.finished[index].number != number ||
        scoreboard.finished[index].stream != stream) begin
      continue;
    end
    for (int row = 0; row < scoreboard.finished[index].height; row++) begin
      if (!u_stream.row_end[stream].exists(row)) continue;
      latency = (real'(scoreboard.finished[index].done[row]) -
                 real'(u_stream.row_end[stream][row])) / real'(line_period);
      if (latency > worst) worst = latency;
    end
  end
  return worst;
endfunction

task automatic test_stream_rate();
  logic [31:0] value;
  int stream;
  int last_stream;
  longint unsigned limit;
  setup_case();
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  no_backpressure = 1'b1;
  start_row_irq_check(1'b1);

  stream = queue_case_frame(0, first_vblank_lines);
  expect_frame(stream, 0, 0, 1'b1);
  value = 0;
  limit = cycle + frame_limit(test_case.height);
  while (value == 0 && cycle < limit) begin
    repeat (256) @(posedge clk);
    reg_read(DOF_LINE_CYCLES_OFFSET, value);
  end
  if (value == 0) begin
    fail("LINE_CYCLES still 0 after the back end took frame 0");
    finish_test();
  end
  line_period = (int'(value) * 101 + 99) / 100;
  if (line_period < test_case.width + 2) line_period = test_case.width + 2;
  $display("LINE_CYCLES %0d, later frames at a line period of %0d cycles", value, line_period);

  last_stream = stream;
  for (int frame = 1; frame < test_case.frames; frame++) begin
    stream = queue_case_frame(frame, vblank_lines);
    expect_frame(stream, frame, frame, 1'b0);
    last_stream = stream;
  end
  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  check_rate_registers(last_stream);
  if (test_case.frames < 3) begin
    fail("the stream rate test needs three frames or more");
  end else begin
    real first_worst;
    first_worst = worst_row_latency(expected_frames[1].stream, 1);
    for (int frame = 2; frame < test_case.frames; frame++) begin
      real worst;
      worst = worst_row_latency(expected_frames[frame].stream, frame);
      $display("frame %0d worst row latency %0.2f line periods, frame 1 %0.2f", frame, worst,
               first_worst);
      if (worst > first_worst + STREAM_RATE_GROWTH) begin
        fail($sformatf(
             "worst row latency grows from %0.2f line periods in frame 1 to %0.2f in frame %0d",
             first_worst,
             worst,
             frame
             ));
      end
    end
  end
endtask
