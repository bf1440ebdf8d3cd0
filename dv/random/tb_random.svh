// frames of a random case, with the line timing, blanking and memory behaviour of its cfg

int unsigned random_settings[string];

function automatic bit read_random_settings(string path);
  int file;
  string line;
  random_settings.delete();
  file = $fopen(path, "r");
  if (file == 0) return 1'b0;
  while (!$feof(
      file
  )) begin
    line = "";
    if ($fgets(line, file) == 0) break;
    if (line.len() < 3 || line.substr(0, 1) == "//") continue;
    for (int index = 1; index < line.len(); index++) begin
      if (line[index] == "=") begin
        random_settings[line.substr(0, index-1)] = line.substr(index + 1, line.len() - 1).atoi();
        break;
      end
    end
  end
  $fclose(file);
  return 1'b1;
endfunction

// a key missing from the cfg fails the test rather than falling back to a default
function automatic int unsigned random_setting(string key);
  if (!random_settings.exists(key)) begin
    fail($sformatf("case %s has no %s in its cfg", case_name, key));
    return 0;
  end
  return random_settings[key];
endfunction

// a plusarg of the same name wins over the case
task automatic apply_random_settings();
  int unsigned period_min;
  int unsigned period_max;
  if (!read_random_settings({case_root, "/", case_name, "/cfg"})) begin
    fail($sformatf("case %s has no cfg in %s", case_name, case_root));
    finish_test();
  end
  if (!$test$plusargs("lat_min")) u_dram.latency_min = random_setting("lat_min");
  if (!$test$plusargs("lat_max")) u_dram.latency_max = random_setting("lat_max");
  if (!$test$plusargs("ready_pct")) u_dram.ready_percent = random_setting("ready_pct");
  if (!$test$plusargs("gap_pct")) u_dram.gap_percent = random_setting("gap_pct");
  if (!$test$plusargs("reorder")) u_dram.reorder = random_setting("reorder") != 0;
  if (!$test$plusargs("row_irq")) row_irq = random_setting("row_irq");
  if (!$test$plusargs("no_bp")) no_backpressure = random_setting("check_backpressure") != 0;
  period_min = random_setting("period_min");
  period_max = random_setting("period_max");
  if (line_period == 0) line_period = (period_min + period_max) / 2;
endtask

// Every line gets its own horizontal blanking between period_min and period_max less the
// width, and a pixel is preceded by 1 to 4 idle cycles with pixel_gap_pct percent chance.
function automatic int queue_random_frame(int case_frame, int unsigned blank_lines);
  int stream;
  int width;
  int unsigned gap;
  int unsigned period;
  logic [15:0] pixels[$];
  stream = next_stream++;
  width  = test_case.width;
  pixels = test_case.frame[case_frame].pixels;
  for (int row = 0; row < test_case.height; row++) begin
    period = $urandom_range(random_setting("period_max"), random_setting("period_min"));
    gap = period - width;
    if (row == 0) gap += blank_lines * line_period;
    for (int column = 0; column < width; column++) begin
      if (column != 0) begin
        gap = 0;
        if ($urandom_range(99, 0) < random_setting("pixel_gap_pct")) gap = $urandom_range(4, 1);
      end
      u_stream.push(pixels[row*width+column], row == 0 && column == 0, column == width - 1, gap,
                    stream, row);
    end
  end
  return stream;
endfunction

task automatic test_random();
  int stream;
  int last_stream;
  apply_random_settings();
  setup_case();
  $display(
      "random run: line period %0d to %0d cycles, LINE_CYCLES %0d (P = 32), pixel gaps %0d%%, blanking %0d %0d %0d lines, row_irq %0d, backpressure %s",
      random_setting("period_min"), random_setting("period_max"), random_setting("line_cycles"),
      random_setting("pixel_gap_pct"), random_setting("vblank0"), random_setting("vblank1"),
      random_setting("vblank2"), row_irq, no_backpressure ? "checked" : "allowed");
  reset_all();
  program_registers(1'b0);
  expect_no_error_irq = 1'b1;
  start_row_irq_check(1'b1);

  last_stream = -1;
  for (int frame = 0; frame < test_case.frames; frame++) begin
    stream = queue_random_frame(frame, random_setting($sformatf("vblank%0d", frame)));
    expect_frame(stream, frame, frame, frame == 0);
    last_stream = stream;
  end

  foreach (expected_frames[index]) check_frame_end(expected_frames[index]);
  wait_idle();
  check_pyramids_and_log();
  check_counters(test_case.frames, test_case.frames - 1, 1);
  check_prior_end();
  check_rate_registers(last_stream);
endtask
