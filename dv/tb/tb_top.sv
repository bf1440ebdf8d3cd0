// the simulators are started with --top tb
/* verilator lint_off DECLFILENAME */
// test threads keep their own state in blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb;

  import dof_regs_pkg::*;
  import dof_axi_dram_pkg::*;
  import dof_tb_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RESET_SYNC_STAGES = 3;

  // clock and resets
  logic clk;
  logic rst_n;
  logic presetn;
  longint unsigned cycle = 0;

  // the reset tests hold clk at its level with clock_stopped
  bit clock_stopped = 1'b0;
  initial clk = 1'b0;
  always #1 if (!clock_stopped) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // apb
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // stream
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [15:0] s_axis_tdata;
  logic s_axis_tuser;
  logic s_axis_tlast;

  // axi
  logic [1:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [1:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [1:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic irq_frame;
  logic irq_row;
  logic irq_error;

  dof_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq_frame(irq_frame),
      .irq_row(irq_row),
      .irq_error(irq_error)
  );

  dof_tb_apb u_apb (
      .clk(clk),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  dof_tb_stream u_stream (
      .clk(clk),
      .tready(s_axis_tready),
      .tvalid(s_axis_tvalid),
      .tdata(s_axis_tdata),
      .tuser(s_axis_tuser),
      .tlast(s_axis_tlast)
  );

  dof_axi_dram u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  // run settings
  string test_name = "flow";
  string case_name = "translate8_64x16";
  string case_root = "dv/tests/cases";
  int unsigned seed = 1;
  longint unsigned watchdog_cycles = 200000;
  longint unsigned max_cycles = 5000000;
  int unsigned line_period = 0;
  int unsigned vblank_lines = 16;
  int unsigned vblank_last_lines = 16;
  int unsigned first_vblank_lines = 2;
  int unsigned row_irq = 4;
  int unsigned stall_lines = 0;
  int unsigned reset_low_cycles = RESET_CYCLES;
  bit no_backpressure = 1'b0;
  bit progress_by_apb = 1'b0;

  // test state
  int errors = 0;
  longint unsigned last_progress = 0;
  dof_tb_case test_case;
  dof_tb_layout layout;
  dof_tb_scoreboard scoreboard;
  int next_stream = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  task automatic finish_test();
    int total;
    total = errors + ((scoreboard != null) ? scoreboard.errors : 0);
    report_row_irq();
    report_cover();
    $display(
        "cycles %0d, stream beats %0d, dram writes %0d reads %0d, apb accesses %0d (%0d wait states)",
        cycle, u_stream.beats_accepted, u_dram.writes_accepted, u_dram.reads_accepted,
        u_apb.accesses, u_apb.wait_states);
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, total);
    $finish;
  endtask

  function automatic void read_settings();
    int unsigned value;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("cases=%s", case_root));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("line_period=%d", line_period));
    void'($value$plusargs("vblank=%d", vblank_lines));
    vblank_last_lines = vblank_lines;
    void'($value$plusargs("vblank_last=%d", vblank_last_lines));
    void'($value$plusargs("first_vblank=%d", first_vblank_lines));
    void'($value$plusargs("row_irq=%d", row_irq));
    void'($value$plusargs("stall_lines=%d", stall_lines));
    void'($value$plusargs("reset_cycles=%d", reset_low_cycles));
    no_backpressure = $test$plusargs("no_bp");
    if ($value$plusargs("lat_min=%d", value)) u_dram.latency_min = value;
    if ($value$plusargs("lat_max=%d", value)) u_dram.latency_max = value;
    if ($value$plusargs("ready_pct=%d", value)) u_dram.ready_percent = value;
    if ($value$plusargs("gap_pct=%d", value)) u_dram.gap_percent = value;
    if ($value$plusargs("reorder=%d", value)) u_dram.reorder = value != 0;
    if ($value$plusargs("apb_gap_pct=%d", value)) u_apb.gap_percent = value;
    if ($value$plusargs("fixed_latency=%d", value)) begin
      u_dram.latency_min = value;
      u_dram.latency_max = value;
      u_dram.ready_percent = 100;
      u_dram.gap_percent = 0;
      u_dram.reorder = 1'b0;
    end
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (u_stream.in_gap() || (s_axis_tvalid && s_axis_tready) || (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
        (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
        (m_axi_rvalid && m_axi_rready) || (progress_by_apb && psel && penable && pready)) begin
      last_progress <= cycle;
    end
    if (cycle - last_progress > watchdog_cycles) begin
      fail($sformatf("watchdog: no progress for %0d cycles", watchdog_cycles));
      finish_test();
    end
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // acknowledged flow bursts to the scoreboard; an error response on B or R stops the row
  // checks, because rows issued before an abort may complete after a failed one
  bit rows_paused = 1'b0;
  bit error_response_seen = 1'b0;
  longint unsigned error_response_cycle = 0;

  always @(posedge clk) begin
    completion_t completion;
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp[1] && !error_response_seen) begin
      error_response_seen = 1'b1;
      error_response_cycle = cycle;
      rows_paused = 1'b1;
    end
    while (u_dram.completions.size() != 0) begin
      completion = u_dram.completions.pop_front();
      if (completion.resp != 2'b00 && !error_response_seen) begin
        error_response_seen = 1'b1;
        error_response_cycle = completion.cycle;
        rows_paused = 1'b1;
      end
      if (scoreboard != null && !rows_paused && completion.id == 2'(DOF_AXI_ID_FLOW) &&
          completion.resp == 2'b00) begin
        if (scoreboard.is_prior(completion.addr)) begin
          scoreboard.note_prior(completion.addr, completion.bytes, completion.cycle);
        end else begin
          scoreboard.note_flow(completion.addr, completion.bytes, completion.cycle);
        end
      end
    end

    // Prior requests are taken after the responses above, so that a read in the cycle after
    // the last write response of its row finds that response.
    if (rst_n && scoreboard != null && scoreboard.prior_maps.size() != 0 && !rows_paused) begin
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 2'(DOF_AXI_ID_FLOW)) begin
        scoreboard.note_prior_request(m_axi_awaddr, cycle);
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'(DOF_AXI_ID_BAND)) begin
        scoreboard.note_prior_read(m_axi_araddr, cycle);
      end
    end
  end

  // Test threads drive at falling edges with blocking assignments. Two nonblocking writes to
  // one variable in one time step from a task are not ordered reliably in every simulator.
  task automatic engine_reset_pulse(int unsigned cycles = RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic register_reset_pulse(int unsigned cycles = RESET_CYCLES);
    @(negedge clk);
    presetn = 1'b0;
    repeat (cycles) @(negedge clk);
    presetn = 1'b1;
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
  endtask

  // register access
  task automatic reg_write(logic [31:0] offset, logic [31:0] data);
    if (offset > 32'hffc) fail($sformatf("register offset 0x%0h outside the window", offset));
    u_apb.write(offset[11:0], data);
  endtask

  task automatic reg_read(logic [31:0] offset, output logic [31:0] data);
    if (offset > 32'hffc) fail($sformatf("register offset 0x%0h outside the window", offset));
    u_apb.read(offset[11:0], data);
  endtask

  task automatic reg_expect(logic [31:0] offset, logic [31:0] expected, string what,
                            logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    u_apb.read(offset[11:0], data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, offset, data, expected & mask
           ));
    end
  endtask

  function automatic logic [31:0] field(logic [31:0] value, logic [31:0] shift);
    return value << shift;
  endfunction

  function automatic logic [31:0] extract(logic [31:0] value, logic [31:0] mask,
                                          logic [31:0] shift);
    return (value & mask) >> shift;
  endfunction

  `include "tb_flow.svh"
  `include "tb_tests.svh"
  `include "tb_recovery.svh"
  `include "tb_review.svh"
  `include "tb_cover.svh"
  `include "../random/tb_random.svh"
  `include "../random/tb_directed.svh"
  `include "tb_line_rate.svh"
  `include "tb_plan.svh"
  `include "tb_hunt.svh"
  `include "tb_dp.svh"
  `include "tb_if.svh"
  `include "tb_reset.svh"
  `include "tb_abort_sweep.svh"
  `include "tb_prior.svh"
  `include "tb_front.svh"
  `include "tb_drop.svh"
  `include "tb_edge.svh"
  `include "tb_stats_rule.svh"
  `include "tb_rate_rule.svh"
  `include "tb_status_start.svh"
  `include "tb_abort_beat.svh"
  `include "tb_status_events.svh"
  `include "tb_drop_race.svh"
  `include "tb_status_ref.svh"
  `include "tb_status_front.svh"
  `include "tb_status_take.svh"
  `include "tb_record_cycle.svh"
  `include "tb_status_abort.svh"
  `include "tb_abort_response.svh"

  // The design's own assertions start once both synchronized resets have
  // asserted. Before that its flops hold the random start state, and the
  // second synchronizer stages close its ports from the second clock edge,
  // which the checks above cover.
  initial begin
    $assertoff(0, u_dut);
    repeat (RESET_SYNC_STAGES + 1) @(posedge clk);
    $asserton(0, u_dut);
  end

  initial begin
    rst_n   = 1'b0;
    presetn = 1'b0;
    read_settings();
    void'($urandom(seed));
    $display("test %s case %s seed %0d", test_name, case_name, seed);
    repeat (2) @(posedge clk);
    case (test_name)
      "flow": test_flow();
      "schedule": test_schedule();
      "registers": test_registers();
      "engine_reset": test_engine_reset();
      "register_reset": test_register_reset();
      "access_after_engine_reset": test_access_after_engine_reset();
      "access_after_register_reset": test_access_after_register_reset();
      "stream_after_engine_reset": test_stream_after_engine_reset();
      "truncated_then_clean": test_truncated_then_clean();
      "rejected_between_frames": test_rejected_between_frames();
      "truncated_in_tail": test_truncated_in_tail();
      "geometry_change": test_geometry_change();
      "mode_switch": test_mode_switch();
      "source_error_restart": test_source_error_restart();
      "axi_error": test_axi_error();
      "malformed_stream": test_malformed_stream();
      "cfg_hold": test_cfg_hold();
      "reset_release": test_reset_release();
      "truncated_first_frame": test_truncated_first_frame();
      "statistics": test_statistics();
      "stream_fault": test_stream_fault();
      "memory_source": test_memory_source();
      "register_reset_running": test_register_reset_running();
      "abort_at_frame_end": test_abort_at_frame_end();
      "memory_source_back_to_back": test_memory_source_back_to_back();
      "source_reference": test_source_reference();
      "register_reset_in_access": test_register_reset_in_access();
      "random": test_random();
      "enable_restart": test_enable_restart();
      "slow_pyramid_writes": test_slow_pyramid_writes();
      "copy_same_cycle": test_copy_same_cycle();
      "abort_states": test_abort_states();
      "frame_clear_same_cycle": test_frame_clear_same_cycle();
      "reset_in_drain": test_reset_in_drain();
      "pending_drop": test_pending_drop();
      "pending_reject": test_pending_reject();
      "interrupts": test_interrupts();
      "error_clear_same_cycle": test_error_clear_same_cycle();
      "backpressure_count": test_backpressure_count();
      "copy_race": test_copy_race();
      "slow_pyramid_only": test_slow_pyramid_only();
      "beat_clear_same_cycle": test_beat_clear_same_cycle();
      "meet_errors": test_meet_errors();
      "abort_at_start": test_abort_at_start();
      "start_with_abort": test_start_with_abort();
      "status_dropping": test_status_dropping();
      "held_start_rules": test_held_start_rules();
      "config_check": test_config_check();
      "timing_bounds": test_timing_bounds();
      "line_clear_same_cycle": test_line_clear_same_cycle();
      "truncated_clear_same_cycle": test_truncated_clear_same_cycle();
      "one_pixel_frame": test_one_pixel_frame();
      "enable_mid_frame": test_enable_mid_frame();
      "take_same_cycle": test_take_same_cycle();
      "dropped_clear_same_cycle": test_dropped_clear_same_cycle();
      "hunt_shapes": test_hunt_shapes();
      "hunt_apb_decode": test_hunt_apb_decode();
      "hunt_reset_domains": test_hunt_reset_domains();
      "hunt_counter_width": test_hunt_counter_width();
      "hunt_hold_after_reset": test_hunt_hold_after_reset();
      "hunt_config_switch": test_hunt_config_switch();
      "hunt_many_frames": test_hunt_many_frames();
      "hunt_random": test_hunt_random();
      "hunt_abort_states": test_hunt_abort_states();
      "dp_sequence": test_dp_sequence();
      "dp_layout_change": test_dp_layout_change();
      "dp_schedule": test_dp_schedule();
      "if_fields": test_if_fields();
      "if_ro_writes": test_if_ro_writes();
      "if_tuser_tlast": test_if_tuser_tlast();
      "if_apb_back_to_back": test_if_apb_back_to_back();
      "if_interlock": test_if_interlock();
      "if_wrap": test_if_wrap();
      "if_overlap": test_if_overlap();
      "reset_mid_traffic": test_reset_mid_traffic();
      "reset_clock_stopped": test_reset_clock_stopped();
      "reset_first_access": test_reset_first_access();
      "reset_interconnect": test_reset_interconnect();
      "issue_times": test_issue_times();
      "stream_rate": test_stream_rate();
      "abort_sweep": test_abort_sweep();
      "prior": test_prior();
      "prior_recovery": test_prior_recovery();
      "prior_write_stall": test_prior_write_stall();
      "prior_config": test_prior_config();
      "pad_abort": test_pad_abort();
      "drop_two_beats": test_drop_two_beats();
      "drop_three_beats": test_drop_three_beats();
      "drop_four_starts": test_drop_four_starts();
      "drop_abort_padding": test_drop_abort_padding();
      "drop_sweep": test_drop_sweep();
      "edge_prior_levels": test_edge_prior_levels();
      "edge_stats_reset": test_edge_stats_reset();
      "stats_rule": test_stats_rule();
      "stats_keep": test_stats_keep();
      "stats_abort_window": test_stats_abort_window();
      "rate_rule": test_rate_rule();
      "start_take": test_start_take();
      "start_driver": test_start_driver();
      "abort_beat": test_abort_beat();
      "status_events": test_status_events();
      "drop_race": test_drop_race();
      "status_ref": test_status_ref();
      "status_front": test_status_front();
      "status_take": test_status_take();
      "start_cycle": test_start_cycle();
      "abort_records": test_abort_records();
      "status_abort": test_status_abort();
      "abort_response": test_abort_response();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  // ports closed from the second edge that samples a reset pin low
  assert property (@(posedge clk) !rst_n |-> ##2 !s_axis_tready && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_arvalid && !m_axi_bready && !m_axi_rready && !pready)
  else
    fail($sformatf(
         "a port handshake is open after rst_n was sampled low: tready %b awvalid %b wvalid %b arvalid %b bready %b rready %b pready %b",
         s_axis_tready,
         m_axi_awvalid,
         m_axi_wvalid,
         m_axi_arvalid,
         m_axi_bready,
         m_axi_rready,
         pready
         ));
  assert property (@(posedge clk) !presetn |-> ##2 !pready && !irq_frame && !irq_row && !irq_error)
  else fail("pready or an interrupt is high after presetn was sampled low");

  // fixed fields of the memory interface
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awaddr[5:0] == 6'd0 &&
                   m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
                   (m_axi_awid == 2'(DOF_AXI_ID_PYRAMID) || m_axi_awid == 2'(DOF_AXI_ID_FLOW)))
  else
    fail($sformatf(
         "write burst id %0d addr 0x%010h len %0d breaks the interface rules",
         m_axi_awid,
         m_axi_awaddr,
         m_axi_awlen
         ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_arlen <= 8'd15 && m_axi_araddr[5:0] == 6'd0 &&
                   m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 &&
                   (m_axi_arid == 2'(DOF_AXI_ID_BAND) || m_axi_arid == 2'(DOF_AXI_ID_SOURCE)))
  else
    fail($sformatf(
         "read burst id %0d addr 0x%010h len %0d breaks the interface rules",
         m_axi_arid,
         m_axi_araddr,
         m_axi_arlen
         ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && m_axi_arid == 2'(DOF_AXI_ID_BAND) |-> m_axi_arlen == 8'd3)
  else fail($sformatf("band read of %0d beats", m_axi_arlen + 1));
  assert property (@(posedge clk) rst_n && $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) |-> m_axi_bready)
  else fail("bready low outside reset");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, irq_frame, irq_row, irq_error}
  ))
  else fail("unknown tready or interrupt output");

endmodule
