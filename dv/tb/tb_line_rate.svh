// With +line_rate the level-0 rows of the middle half of every frame, in whole periods of the
// coarsest level, must leave the scheduler at the rate that LINE_CYCLES states. The stream must
// then run faster than the back end, so these tests set a short line period. The rows before
// the middle wait for input and the coarse levels run ahead of level 0 there, so the check
// allows a small difference below LINE_CYCLES.
localparam real LINE_RATE_ABOVE = 0.01;
localparam real LINE_RATE_BELOW = 0.03;

bit line_rate_check = 1'b0;
int unsigned line_rate_row = 0;
int unsigned line_rate_frames = 0;
longint unsigned line_rate_done[int unsigned];

initial line_rate_check = $test$plusargs("line_rate");

// the checks read the scheduler's hierarchy, which a synthesized netlist does not keep
`ifndef DOF_GATE_LEVEL
always @(posedge clk) begin
  if (line_rate_check && rst_n) begin
    if (u_dut.u_sched.back_start) begin
      line_rate_row = 0;
      line_rate_done.delete();
    end
    if (u_dut.u_sched.result_valid && u_dut.u_sched.result.line_end) begin
      line_rate_done[line_rate_row] = cycle;
      line_rate_row++;
      if (u_dut.u_sched.result.frame_end) check_line_rate(line_rate_row);
    end
  end
end

function automatic void check_line_rate(int unsigned rows);
  int unsigned period;
  int unsigned first;
  int unsigned last;
  int unsigned stated;
  real measured;
  period = 1 << (test_case.levels - 1);
  first = (rows / 4 + period - 1) / period * period;
  last = first + (rows / 2) / period * period;
  stated = int'(u_dut.u_sched.line_cycles);

  // With +line_rate_formula the rate may not run faster than the formula of doc/interface.rst
  // at the smallest pass length P of 16. The register is not used then.
  if ($test$plusargs("line_rate_formula")) begin
    stated = line_cycles(test_case.width, test_case.levels, test_case.window_sel,
                         test_case.iterations, dof_pkg::WARP_ROWS, 16);
  end
  if (last <= first || last >= rows) begin
    fail($sformatf("frame of %0d rows is too short to measure the line rate", rows));
    return;
  end
  measured = real'(line_rate_done[last] - line_rate_done[first]) / real'(last - first);
  line_rate_frames++;
  $display("line rate: %0.1f cycles per input line over rows %0d to %0d, %s %0d", measured,
           first, last, $test$plusargs("line_rate_formula") ? "formula at P = 16" : "LINE_CYCLES",
           stated);
  if ((measured > real'(stated) * (1.0 + LINE_RATE_ABOVE) && !$test$plusargs("line_rate_formula")) ||
      measured < real'(stated) * (1.0 - LINE_RATE_BELOW)) begin
    fail($sformatf("%0.1f cycles per input line, expected %0d", measured, stated));
  end
endfunction
`endif

final begin
  if (line_rate_check && line_rate_frames == 0) $error("line rate: no frame was measured");
end
