`timescale 1ns / 1ps

module tb_axi_memory
  import dof_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned SEED_OFFSET = 7
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // write address
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    // write data
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    // write response
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    // read address
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    // read data
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct {
    int unsigned           serial;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [1:0]            resp;
    longint unsigned       ready;
    int unsigned           beat;
  } burst_t;

  // settings
  int unsigned max_latency;
  int unsigned stall;
  int unsigned error_write;
  int unsigned error_read;
  int error_read_id;
  logic [1:0] error_read_resp;
  int unsigned ar_id_count[4];
  int unsigned seed;
  tb_random random;

  // memory image
  logic [7:0] memory[logic [AXI_ADDR_W-1:0]];
  int unsigned writes[logic [AXI_ADDR_W-1:0]];
  int unsigned written_by[logic [AXI_ADDR_W-1:0]];
  bit acked[logic [AXI_ADDR_W-1:0]];

  // transactions
  burst_t aw_queue[$];
  burst_t b_queue[IDS][$];
  burst_t r_queue[IDS][$];
  longint unsigned b_last_ready[IDS];
  longint unsigned r_last_ready[IDS];
  int unsigned w_beat;
  burst_t b_current;
  int unsigned r_current_id;
  longint unsigned now;

  // statistics
  int unsigned aw_count;
  int unsigned ar_count;
  int unsigned b_count;
  int unsigned r_count;
  int unsigned write_outstanding[IDS];
  int unsigned read_outstanding[IDS];
  int unsigned write_peak[IDS];
  int unsigned read_peak[IDS];
  int unsigned write_total_peak;
  int unsigned errors;
  logic [AXI_ADDR_W-1:0] injected_addr;
  logic [AXI_ID_W-1:0] injected_id;
  logic [1:0] injected_resp;

  // previous cycle, for the stability rules
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] aw_last;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_last;
  logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] ar_last;

  initial begin
    if (!$value$plusargs("max_latency=%d", max_latency)) max_latency = 1150;
    if (!$value$plusargs("stall=%d", stall)) stall = 30;
    if (!$value$plusargs("error_write=%d", error_write)) error_write = 0;
    if (!$value$plusargs("error_read=%d", error_read)) error_read = 0;
    // with an id, error_read counts the read bursts of that id only
    if (!$value$plusargs("error_read_id=%d", error_read_id)) error_read_id = -1;
    if (!$value$plusargs("error_read_resp=%d", error_read_resp)) error_read_resp = 2'b11;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(seed * 7919 + SEED_OFFSET);
    aw_count = 0;
    ar_count = 0;
    b_count = 0;
    r_count = 0;
    errors = 0;
    now = 0;
  end

  function automatic void fail(string message);
    errors++;
    $error("memory model: %s", message);
  endfunction

  function automatic logic [7:0] read_byte(logic [AXI_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : background(addr);
  endfunction

  function automatic longint unsigned latency();
    return now + longint'(random.range(1, max_latency));
  endfunction

  function automatic void check_address(string channel, logic [AXI_ADDR_W-1:0] addr,
                                        logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                        logic [1:0] burst);
    if (size != 3'd4) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (addr[3:0] != 0) fail($sformatf("%s address %h not beat aligned", channel, addr));
    if (32'(addr[11:0]) + (32'(len) + 1) * 16 > 4096) begin
      fail($sformatf("%s burst at %h length %0d crosses 4 KB", channel, addr, len));
    end
  endfunction

  // write data of the oldest open burst
  function automatic void take_write_beat();
    burst_t burst;
    logic [AXI_ADDR_W-1:0] addr;
    if (aw_queue.size() == 0) begin
      fail("write data before its address");
      return;
    end
    burst = aw_queue[0];
    addr  = burst.addr + AXI_ADDR_W'(w_beat * 16);
    if (burst.resp == 2'b00) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (wstrb[lane]) begin
          memory[addr+lane] = wdata[8*lane+:8];
          written_by[addr+lane] = burst.serial;
          if (writes.exists(addr + lane)) writes[addr+lane]++;
          else writes[addr+lane] = 1;
        end
      end
    end
    w_beat++;
    if (wlast != (w_beat == burst.beats)) begin
      fail($sformatf("wlast %0d on beat %0d of %0d at %h", wlast, w_beat, burst.beats, burst.addr));
    end
    if (w_beat == burst.beats) begin
      void'(aw_queue.pop_front());
      w_beat = 0;
      burst.ready = latency();
      if (burst.ready < b_last_ready[burst.id]) burst.ready = b_last_ready[burst.id];
      b_last_ready[burst.id] = burst.ready;
      b_queue[burst.id].push_back(burst);
    end
  endfunction

  function automatic void retire_write(burst_t burst);
    logic [AXI_ADDR_W-1:0] addr;
    for (int unsigned offset = 0; offset < burst.beats * 16; offset++) begin
      addr = burst.addr + AXI_ADDR_W'(offset);
      if (written_by.exists(addr) && written_by[addr] == burst.serial) acked[addr] = 1'b1;
    end
    b_count++;
    if (write_outstanding[burst.id] == 0) fail("write retired twice");
    else write_outstanding[burst.id]--;
  endfunction

  // pick a response among the ids whose head is due
  function automatic int pick_due(bit reads);
    int unsigned candidates[$];
    for (int unsigned id = 0; id < IDS; id++) begin
      if (reads) begin
        if (r_queue[id].size() != 0 && r_queue[id][0].ready <= now) candidates.push_back(id);
      end else begin
        if (b_queue[id].size() != 0 && b_queue[id][0].ready <= now) candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    return int'(candidates[random.range(0, candidates.size()-1)]);
  endfunction

  task automatic present_read(int unsigned id);
    burst_t burst;
    logic [AXI_ADDR_W-1:0] addr;
    burst = r_queue[id][0];
    addr  = burst.addr + AXI_ADDR_W'(burst.beat * 16);
    for (int lane = 0; lane < 16; lane++) begin
      rdata[8*lane+:8] <= read_byte(addr + AXI_ADDR_W'(lane));
    end
    rid <= AXI_ID_W'(id);
    rresp <= burst.resp;
    rlast <= burst.beat + 1 == burst.beats;
    rvalid <= 1'b1;
    r_current_id = id;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      for (int id = 0; id < IDS; id++) begin
        b_queue[id].delete();
        r_queue[id].delete();
        b_last_ready[id] = 0;
        r_last_ready[id] = 0;
        write_outstanding[id] = 0;
        read_outstanding[id] = 0;
      end
      w_beat = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      aw_held = 1'b0;
      w_held  = 1'b0;
      ar_held = 1'b0;
    end else begin
      now++;

      // stability of the master's channels
      if (aw_held && (!awvalid || aw_last != {awid, awaddr, awlen})) fail("write address changed");
      if (w_held && (!wvalid || w_last != {wdata, wstrb, wlast})) fail("write data changed");
      if (ar_held && (!arvalid || ar_last != {arid, araddr, arlen})) fail("read address changed");
      aw_held = awvalid && !awready;
      w_held  = wvalid && !wready;
      ar_held = arvalid && !arready;
      aw_last = {awid, awaddr, awlen};
      w_last  = {wdata, wstrb, wlast};
      ar_last = {arid, araddr, arlen};

      // write address
      if (awvalid && awready) begin
        burst_t burst;
        check_address("write", awaddr, awlen, awsize, awburst);
        aw_count++;
        burst.serial = aw_count;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = 32'(awlen) + 1;
        burst.resp = (aw_count == error_write) ? 2'b10 : 2'b00;
        if (aw_count == error_write) begin
          injected_addr = awaddr;
          injected_id   = awid;
          injected_resp = 2'b10;
        end
        burst.beat  = 0;
        burst.ready = 0;
        aw_queue.push_back(burst);
        write_outstanding[awid]++;
        if (write_outstanding[awid] > write_peak[awid]) write_peak[awid] = write_outstanding[awid];
        if (write_outstanding[0] + write_outstanding[1] > write_total_peak) begin
          write_total_peak = write_outstanding[0] + write_outstanding[1];
        end
      end

      // write data
      if (wvalid && wready) take_write_beat();

      // write response
      if (bvalid && bready) begin
        retire_write(b_current);
        void'(b_queue[b_current.id].pop_front());
        bvalid <= 1'b0;
      end else if (!bvalid && !random.percent(stall)) begin
        int id;
        id = pick_due(1'b0);
        if (id >= 0) begin
          b_current = b_queue[id][0];
          bid <= AXI_ID_W'(id);
          bresp <= b_current.resp;
          bvalid <= 1'b1;
        end
      end

      // read address
      if (arvalid && arready) begin
        burst_t burst;
        bit fault;
        check_address("read", araddr, arlen, arsize, arburst);
        ar_count++;
        ar_id_count[arid]++;
        fault = error_read_id < 0 ? ar_count == error_read :
            int'(arid) == error_read_id && ar_id_count[arid] == error_read;
        burst.serial = ar_count;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = 32'(arlen) + 1;
        burst.resp = fault ? error_read_resp : 2'b00;
        if (fault) begin
          injected_addr = araddr;
          injected_id   = arid;
          injected_resp = error_read_resp;
        end
        burst.beat  = 0;
        burst.ready = latency();
        if (burst.ready < r_last_ready[arid]) burst.ready = r_last_ready[arid];
        r_last_ready[arid] = burst.ready;
        r_queue[arid].push_back(burst);
        read_outstanding[arid]++;
        if (read_outstanding[arid] > read_peak[arid]) read_peak[arid] = read_outstanding[arid];
      end

      // read data, interleaved across ids beat by beat
      if (rvalid && rready) begin
        r_count++;
        r_queue[r_current_id][0].beat++;
        if (r_queue[r_current_id][0].beat == r_queue[r_current_id][0].beats) begin
          void'(r_queue[r_current_id].pop_front());
          read_outstanding[r_current_id]--;
        end
      end
      if (!rvalid || rready) begin
        int id;
        rvalid <= 1'b0;
        if (!random.percent(stall)) begin
          id = pick_due(1'b1);
          if (id >= 0) present_read(id);
        end
      end

      // backpressure
      awready <= !random.percent(stall);
      wready  <= !random.percent(stall);
      arready <= !random.percent(stall);
    end
  end

  // The master presents nothing from the second cycle after an edge that
  // samples the reset low. Its valids can stay high in the cycle right after
  // that edge, while this model already holds its readies low.
  logic [1:0] reset_sampled = 2'b00;

  always @(posedge clk) begin
    reset_sampled <= {reset_sampled[0], !rst_n};
    if (reset_sampled[1] && (awvalid || wvalid || arvalid)) fail("valid asserted in reset");
    if (reset_sampled[1] && (bready || rready)) fail("ready asserted in reset");
  end

endmodule
