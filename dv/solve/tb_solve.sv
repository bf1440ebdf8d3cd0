module tb;
  import dof_pkg::*;

  localparam int unsigned MAX_RECORDS = 8192;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned GROUP = 16;
  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned B_LATENCY = 12;
  localparam int unsigned G_LATENCY = 22;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct packed {
    logic [31:0] gxx;
    logic [31:0] gxy;
    logic [31:0] gyy;
    logic [31:0] bx;
    logic [31:0] by;
    logic [15:0] dx;
    logic [15:0] dy;
    logic [7:0]  conf;
    logic [3:0]  level;
    logic [3:0]  reference_ok;
    logic [15:0] out_x;
    logic [15:0] out_y;
    logic [3:0]  out_valid;
    logic [7:0]  out_conf;
    logic [3:0]  pad;
  } record_t;

  logic clk;
  logic rst_n;
  logic abort;
  dof_cfg_t cfg;
  logic tensor_valid;
  logic tensor_ready;
  dof_tensor_t tensor;
  logic issue_valid;
  dof_issue_t issue;
  logic mismatch_valid;
  dof_mismatch_t mismatch;
  logic update_valid;
  dof_update_t update;
  logic [CONTEXTS-1:0] context_ready;

  dof_solve dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .cfg           (cfg),
      .tensor_valid  (tensor_valid),
      .tensor_ready  (tensor_ready),
      .tensor        (tensor),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .mismatch_valid(mismatch_valid),
      .mismatch      (mismatch),
      .update_valid  (update_valid),
      .update        (update),
      .context_ready (context_ready)
  );

  record_t records[MAX_RECORDS];
  logic [31:0] header[3];
  int unsigned groups;
  int unsigned iterations;
  int unsigned seed;
  int unsigned warp_delay;
  int unsigned tensor_gap;
  int unsigned slot_cycles;
  int unsigned errors;
  int unsigned checked;
  int unsigned cycle;
  int unsigned tensors_sent;

  // An abort at a chosen cycle, after which the run restarts from the first
  // group once every issued pixel has returned
  int unsigned abort_at;
  int unsigned abort_cycles;
  int unsigned abort_left;
  logic stopped;
  logic restart;
  logic quiet;

  // record of group g, iteration k, pixel i
  function automatic int unsigned record_index(int unsigned group, int unsigned iteration,
                                               int unsigned pixel);
    return (group * iterations + iteration) * GROUP + pixel;
  endfunction

  function automatic logic [CTX_W-1:0] ctx_of(int unsigned group, int unsigned pixel);
    return {group[0], GROUP_IDX_W'(pixel)};
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d of %0d pixel-iterations checked", checked, groups * iterations * GROUP);
      $finish;
    end
  end

  // tensors, in group order, with random gaps
  int unsigned tensor_index;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      tensor_valid <= 1'b0;
      tensor_index <= 0;
    end else if (abort || stopped) begin
      tensor_valid <= 1'b0;
    end else if (!tensor_valid || tensor_ready) begin
      tensor_valid <= 1'b0;
      if (tensor_index < groups * GROUP && $urandom_range(99) >= tensor_gap) begin
        record_t source;
        int unsigned group;
        int unsigned pixel;
        group  = tensor_index / GROUP;
        pixel  = tensor_index % GROUP;
        source = records[record_index(group, 0, pixel)];
        tensor_valid <= 1'b1;
        tensor.gxx   <= source.gxx;
        tensor.gxy   <= source.gxy;
        tensor.gyy   <= source.gyy;
        tensor.conf  <= source.conf;
        tensor.ctx   <= ctx_of(group, pixel);
        tensor_index <= tensor_index + 1;
      end
    end
  end

  // with +full_rate a tensor must never wait for a divider alone
  logic full_rate;
  int unsigned divider_waits;

  always @(posedge clk) begin
    if (rst_n && tensor_valid && !tensor_ready && !abort && !dut.tensor_accepted_last &&
        !dut.context_loaded[tensor.ctx]) begin
      divider_waits++;
      if (full_rate && divider_waits == 1) begin
        $error("tensor for context %0d waits for a divider at cycle %0d", tensor.ctx, cycle);
        errors++;
      end
    end
  end

  // issue and mismatch, sched and warp stand-ins
  int unsigned issued[CONTEXTS];
  int unsigned updated[CONTEXTS];
  int unsigned expected_record[CONTEXTS];
  int unsigned issue_cycle[CONTEXTS];
  int unsigned issue_index;
  int unsigned slot_timer;

  typedef struct {
    int unsigned due;
    logic [CTX_W-1:0] ctx;
    logic [31:0] bx;
    logic [31:0] by;
  } delayed_t;

  delayed_t delay_line[$];

  always @(posedge clk) begin
    mismatch_valid <= 1'b0;
    if (delay_line.size() != 0 && delay_line[0].due == cycle) begin
      delayed_t head;
      head = delay_line.pop_front();
      mismatch_valid <= 1'b1;
      mismatch.ctx <= head.ctx;
      mismatch.bx <= head.bx;
      mismatch.by <= head.by;
    end
  end

  // record order is group, iteration, pixel
  always @(posedge clk) begin
    issue_valid <= 1'b0;
    if (!rst_n || restart) begin
      issue_index <= 0;
      slot_timer  <= 0;
    end else if (abort || stopped) begin
      slot_timer <= 0;
    end else if (slot_timer != 0) begin
      slot_timer <= slot_timer - 1;
    end else if (issue_index < groups * iterations * GROUP) begin
      int unsigned group;
      int unsigned pixel;
      int unsigned iteration;
      logic [CTX_W-1:0] ctx;
      record_t source;
      group = issue_index / (iterations * GROUP);
      iteration = (issue_index / GROUP) % iterations;
      pixel = issue_index % GROUP;
      ctx = ctx_of(group, pixel);
      source = records[issue_index];
      if (issued[ctx] == updated[ctx] && context_ready[ctx]) begin
        issue_valid <= 1'b1;
        issue.ctx <= ctx;
        issue.iteration <= ITER_W'(iteration + 1);
        issue.last_iteration <= (iteration == iterations - 1);
        issue.level <= LEVEL_W'(source.level);
        issue.flow.x <= FLOW_X_W'(source.dx);
        issue.flow.y <= FLOW_Y_W'(source.dy);
        issue.reference_ok <= source.reference_ok[0];
        issued[ctx] <= issued[ctx] + 1;
        expected_record[ctx] <= issue_index;
        issue_cycle[ctx] <= cycle;
        delay_line.push_back('{due: cycle + warp_delay, ctx: ctx, bx: source.bx, by: source.by
                             });
        issue_index <= issue_index + 1;
        slot_timer  <= slot_cycles - 1;
      end
    end
  end

  // check every update against the model
  always @(posedge clk) begin
    if (rst_n && update_valid) begin
      record_t want;
      int unsigned latency;
      want = records[expected_record[update.ctx]];
      latency = cycle - issue_cycle[update.ctx] - warp_delay;
      if (issued[update.ctx] == updated[update.ctx]) begin
        $error("update for idle context %0d", update.ctx);
        errors++;
      end
      if (latency != B_LATENCY + 1) begin
        $error("context %0d: b-side latency %0d, expected %0d", update.ctx, latency - 1, B_LATENCY);
        errors++;
      end
      if (update.flow.x != FLOW_X_W'(want.out_x) || update.flow.y != FLOW_Y_W'(want.out_y) ||
          update.valid != want.out_valid[0] || update.conf != want.out_conf) begin
        if (errors < 20) begin
          logic signed [15:0] want_x;
          logic signed [15:0] want_y;
          want_x = want.out_x;
          want_y = want.out_y;
          $error(
              "record %0d ctx %0d: flow (%0d,%0d) valid %0d conf %0d, expected (%0d,%0d) valid %0d conf %0d",
              expected_record[update.ctx], update.ctx, update.flow.x, update.flow.y, update.valid,
              update.conf, want_x, want_y, want.out_valid[0], want.out_conf);
        end
        errors++;
      end
      updated[update.ctx] <= updated[update.ctx] + 1;
      checked++;
    end
  end

  always_comb begin
    quiet = delay_line.size() == 0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (issued[index] != updated[index]) quiet = 1'b0;
    end
  end

  always @(posedge clk) begin
    restart <= 1'b0;
    if (!rst_n) begin
      abort <= 1'b0;
      abort_left <= 0;
      stopped <= 1'b0;
    end else if (abort_at != 0 && cycle == abort_at) begin
      abort <= 1'b1;
      abort_left <= abort_cycles - 1;
      stopped <= 1'b1;
    end else if (abort_left != 0) begin
      abort_left <= abort_left - 1;
    end else if (abort) begin
      abort <= 1'b0;
    end else if (stopped && quiet && !abort && !update_valid) begin
      if (context_ready != '0) begin
        $error("contexts 0x%0h still ready after the abort", context_ready);
        errors++;
      end
      stopped <= 1'b0;
      restart <= 1'b1;
      checked = 0;
      $display("abort at cycle %0d, run restarted at cycle %0d", abort_at, cycle);
    end
  end

  initial begin
    string path;
    errors = 0;
    checked = 0;
    divider_waits = 0;
    cycle = 0;
    for (int index = 0; index < CONTEXTS; index++) begin
      issued[index]  = 0;
      updated[index] = 0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors given");
    end
    if (!$value$plusargs("warp_delay=%d", warp_delay)) warp_delay = 24;
    if (!$value$plusargs("slot=%d", slot_cycles)) slot_cycles = 2;
    if (!$value$plusargs("tensor_gap=%d", tensor_gap)) tensor_gap = 25;
    full_rate = $test$plusargs("full_rate");
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("abort_cycles=%d", abort_cycles)) abort_cycles = 1;
    header[0] = 'x;
    $readmemh({path, ".cfg.hex"}, header);
    if ($isunknown(header[0])) $fatal(1, "cannot read %s.cfg.hex", path);
    groups = header[0];
    iterations = header[1];
    records[0] = 'x;
    $readmemh({path, ".hex"}, records, 0, groups * iterations * GROUP - 1);
    if ($isunknown(records[0])) $fatal(1, "cannot read %s.hex", path);
    cfg = '0;
    cfg.conf_threshold = CONF_W'(header[2]);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (checked == groups * iterations * GROUP);
    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("PASS: %0d pixel-iterations of %0d groups, K=%0d", checked, groups, iterations);
    end else begin
      $error("FAIL: %0d errors in %0d pixel-iterations", errors, checked);
    end
    $finish;
  end

endmodule
