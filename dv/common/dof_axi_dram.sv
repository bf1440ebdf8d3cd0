// model state is kept in blocking assignments inside clocked processes, and counters
// start from their declared value because the model has no reset of its own
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module dof_axi_dram
  import dof_axi_dram_pkg::*;
#(
    parameter int unsigned ID_W = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    // write address
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic              awvalid,
    output logic              awready,
    // write data
    input  logic [DATA_W-1:0] wdata,
    input  logic [STRB_W-1:0] wstrb,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    // write response
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    // read address
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic              arvalid,
    output logic              arready,
    // read data
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam addr_t BEAT_BYTES = addr_t'(STRB_W);

  typedef struct {
    longint unsigned serial;
    logic [ID_W-1:0] id;
    addr_t addr;
    logic [7:0] len;
    longint unsigned accepted;
  } request_t;

  typedef struct {
    data_t data;
    strb_t strb;
    logic  last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [1:0] resp;
    int unsigned bytes;
    longint unsigned due;
  } write_response_t;

  typedef struct {
    data_t data;
    logic [1:0] resp;
    logic last;
    longint unsigned due;
  } read_beat_t;

  // settings, changed by the test at any time
  int unsigned latency_min = 20;
  int unsigned latency_max = 1150;
  int unsigned ready_percent = 80;
  int unsigned gap_percent = 20;
  bit reorder = 1'b1;
  bit hold[IDS];

  // With class_rates set, each ID has its own ready and response gap rate, and ready_percent
  // and gap_percent are unused. A ready is drawn one cycle ahead, so the first cycle of a
  // request runs at the rate of the ID presented before it.
  bit class_rates = 1'b0;
  int unsigned class_ready_percent[IDS];
  int unsigned class_gap_percent[IDS];
  logic [ID_W-1:0] aw_class = '0;
  logic [ID_W-1:0] ar_class = '0;

  // error injection: one burst by its serial number, or every burst covering an address
  bit error_serial_armed = 1'b0;
  longint unsigned error_serial = 0;
  bit error_addr_armed = 1'b0;
  bit error_addr_once = 1'b0;
  addr_t error_addr = '0;
  logic [1:0] error_resp = 2'b10;
  int error_id = -1;
  int unsigned errors_injected = 0;
  // beats of a failed read burst that carry the error: 0 all, 1 first, 2 last, 3 middle, 4 odd
  int unsigned error_beat = 0;

  // state
  dof_dram_memory memory = new();
  longint unsigned cycle = 0;
  longint unsigned serial = 0;
  request_t write_requests[$];
  write_beat_t write_beats[$];
  write_response_t write_responses[IDS][$];
  read_beat_t read_beats[IDS][$];
  longint unsigned last_due[2][IDS];
  completion_t completions[$];
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;

  write_response_t b_current;
  logic b_active;
  logic r_active;
  logic [ID_W-1:0] r_current;
  logic r_locked;

  initial begin
    foreach (hold[index]) hold[index] = 1'b0;
    foreach (class_ready_percent[index]) class_ready_percent[index] = 80;
    foreach (class_gap_percent[index]) class_gap_percent[index] = 20;
    foreach (last_due[kind, index]) last_due[kind][index] = 0;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit gap_for(int id);
    return class_rates ? chance(class_gap_percent[id]) : 1'b0;
  endfunction

  // the burst that the next write beat belongs to
  function automatic logic [ID_W-1:0] w_class();
    return (write_requests.size() != 0) ? write_requests[0].id : aw_class;
  endfunction

  function automatic longint unsigned due_time(bit kind, logic [ID_W-1:0] id);
    longint unsigned due;
    int unsigned span;
    span = (latency_max > latency_min) ? latency_max - latency_min + 1 : 1;
    due = cycle + 64'(latency_min) + 64'($urandom % span);
    if (due < last_due[kind][id]) due = last_due[kind][id];
    last_due[kind][id] = due;
    return due;
  endfunction

  function automatic logic [1:0] response_for(logic [ID_W-1:0] id, addr_t addr, logic [7:0] len,
                                               longint unsigned number);
    addr_t last_byte;
    last_byte = addr + addr_t'(len) * BEAT_BYTES + BEAT_BYTES - addr_t'(1);
    if (error_id >= 0 && int'(id) != error_id) return RESP_OKAY;
    if (error_serial_armed && number == error_serial) begin
      error_serial_armed = 1'b0;
      errors_injected++;
      return error_resp;
    end
    if (error_addr_armed && error_addr >= addr && error_addr <= last_byte) begin
      if (error_addr_once) error_addr_armed = 1'b0;
      errors_injected++;
      return error_resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count;
    count = write_requests.size();
    for (int unsigned index = 0; index < IDS; index++) begin
      count += write_responses[index].size() + read_beats[index].size();
    end
    return count + (b_active ? 1 : 0) + (r_active ? 1 : 0);
  endfunction

  function automatic void clear();
    write_requests.delete();
    write_beats.delete();
    for (int unsigned index = 0; index < IDS; index++) begin
      write_responses[index].delete();
      read_beats[index].delete();
      last_due[0][index] = 0;
      last_due[1][index] = 0;
    end
    b_active = 1'b0;
    r_active = 1'b0;
    r_locked = 1'b0;
  endfunction

  // one burst whose data are all in: apply it and queue its response
  function automatic void retire_write();
    request_t request;
    write_beat_t beat;
    write_response_t response;
    request = write_requests.pop_front();
    response.id = request.id;
    response.addr = request.addr;
    response.len = request.len;
    response.resp = response_for(request.id, request.addr, request.len, request.serial);
    response.bytes = 0;
    for (int unsigned index = 0; index <= int'(request.len); index++) begin
      beat = write_beats.pop_front();
      if (beat.last !== (index == int'(request.len))) begin
        $error("dram: wlast %0b on beat %0d of a %0d-beat burst at 0x%010h", beat.last, index,
               int'(request.len) + 1, request.addr);
      end
      response.bytes += $countones(beat.strb);
      if (response.resp == RESP_OKAY) begin
        memory.write_line(request.addr + addr_t'(index * STRB_W), beat.data, beat.strb);
      end
    end
    response.due = due_time(0, request.id);
    write_responses[request.id].push_back(response);
  endfunction

  function automatic bit error_on_beat(int unsigned index, int unsigned beats);
    case (error_beat)
      1: return index == 0;
      2: return index == beats - 1;
      3: return index == beats / 2;
      4: return index % 2 == 1;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void accept_read();
    read_beat_t beat;
    logic [1:0] resp;
    longint unsigned due;
    resp = response_for(arid, araddr, arlen, serial);
    due = due_time(1, arid);
    for (int unsigned index = 0; index <= int'(arlen); index++) begin
      beat.data = memory.read_line(araddr + addr_t'(index * STRB_W));
      beat.resp = error_on_beat(index, int'(arlen) + 1) ? resp : RESP_OKAY;
      beat.last = (index == int'(arlen));
      beat.due = due;
      read_beats[arid].push_back(beat);
    end
  endfunction

  function automatic int pick(bit is_read);
    int candidates[$];
    int oldest;
    longint unsigned oldest_due;
    oldest = -1;
    oldest_due = 0;
    for (int index = 0; index < int'(IDS); index++) begin
      if (hold[index]) continue;
      if (is_read) begin
        if (read_beats[index].size() == 0 || read_beats[index][0].due > cycle) continue;
        if (oldest < 0 || read_beats[index][0].due < oldest_due) begin
          oldest = index;
          oldest_due = read_beats[index][0].due;
        end
      end else begin
        if (write_responses[index].size() == 0 || write_responses[index][0].due > cycle) continue;
        if (oldest < 0 || write_responses[index][0].due < oldest_due) begin
          oldest = index;
          oldest_due = write_responses[index][0].due;
        end
      end
      candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    if (reorder) return candidates[$urandom%candidates.size()];
    return oldest;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // The memory and its interconnect reset with rst_n at once, also with the clock stopped, so
  // no response to a burst from before a reset reaches the master after the release.
  always @(posedge clk or negedge rst_n) begin
    int chosen;
    read_beat_t beat;
    completion_t completion;
    if (!rst_n) begin
      clear();
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
    end else begin
      // handshakes of the cycle that ends
      if (awvalid && awready) begin
        write_requests.push_back('{serial, awid, awaddr, awlen, cycle});
        serial++;
        writes_accepted++;
      end
      if (wvalid && wready) write_beats.push_back('{wdata, wstrb, wlast});
      if (arvalid && arready) begin
        accept_read();
        serial++;
        reads_accepted++;
      end
      if (bvalid && bready) begin
        completion.id = 2'(b_current.id);
        completion.addr = b_current.addr;
        completion.bytes = b_current.bytes;
        completion.resp = b_current.resp;
        completion.cycle = cycle;
        completions.push_back(completion);
        b_active = 1'b0;
      end
      if (rvalid && rready) begin
        if (rlast) r_locked = 1'b0;
        r_active = 1'b0;
      end

      while (write_requests.size() != 0 && write_beats.size() > int'(write_requests[0].len)) begin
        retire_write();
      end
      if (write_requests.size() == 0 && write_beats.size() > 256) begin
        $error("dram: %0d write beats without an address", write_beats.size());
      end

      // write response
      if (!b_active && (class_rates || !chance(gap_percent))) begin
        chosen = pick(1'b0);
        if (chosen >= 0 && gap_for(chosen)) chosen = -1;
        if (chosen >= 0) begin
          b_current = write_responses[chosen].pop_front();
          b_active = 1'b1;
        end
      end
      bvalid <= b_active;
      bid <= b_active ? b_current.id : '0;
      bresp <= b_active ? b_current.resp : '0;

      // read data, interleaved across IDs only in reorder mode
      if (!r_active && (class_rates || !chance(gap_percent))) begin
        if (r_locked && !reorder) begin
          chosen = (!hold[r_current] && read_beats[r_current].size() != 0 &&
                    read_beats[r_current][0].due <= cycle) ? int'(r_current) : -1;
        end else begin
          chosen = pick(1'b1);
        end
        if (chosen >= 0 && gap_for(chosen)) chosen = -1;
        if (chosen >= 0) begin
          beat = read_beats[chosen].pop_front();
          r_current = ID_W'(chosen);
          r_locked = !beat.last;
          r_active = 1'b1;
          rid <= ID_W'(chosen);
          rdata <= beat.data;
          rresp <= beat.resp;
          rlast <= beat.last;
        end
      end
      rvalid <= r_active;

      if (class_rates) begin
        if (awvalid) aw_class = awid;
        if (arvalid) ar_class = arid;
        awready <= chance(class_ready_percent[aw_class]);
        wready <= chance(class_ready_percent[w_class()]);
        arready <= chance(class_ready_percent[ar_class]);
      end else begin
        awready <= chance(ready_percent);
        wready <= chance(ready_percent);
        arready <= chance(ready_percent);
      end
    end
  end

`ifndef SYNTHESIS
  // master rules
  property stable_while_waiting(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (stable_while_waiting(
      awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst, awcache, awprot})
  ))
  else $error("dram: AW changed while waiting");
  assert property (stable_while_waiting(wvalid, wready, 512'({wdata, wstrb, wlast})))
  else $error("dram: W changed while waiting");
  assert property (stable_while_waiting(
      arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst, arcache, arprot})
  ))
  else $error("dram: AR changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> 13'(awaddr[11:0]) + ((13'(awlen) + 1) << awsize) <= 13'h1000)
  else $error("dram: write burst at 0x%010h, %0d beats, crosses 4 KB", awaddr, awlen + 1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> 13'(araddr[11:0]) + ((13'(arlen) + 1) << arsize) <= 13'h1000)
  else $error("dram: read burst at 0x%010h, %0d beats, crosses 4 KB", araddr, arlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awburst == BURST_INCR && awsize == 3'(LINE_SHIFT))
  else $error("dram: unsupported write burst type %0d size %0d", awburst, awsize);
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> arburst == BURST_INCR && arsize == 3'(LINE_SHIFT))
  else $error("dram: unsupported read burst type %0d size %0d", arburst, arsize);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({awvalid, wvalid, bready, arvalid, rready}))
  else $error("dram: unknown valid or ready from the master");
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> !$isunknown({awid, awaddr, awlen}))
  else $error("dram: unknown AW payload");
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> !$isunknown({arid, araddr, arlen}))
  else $error("dram: unknown AR payload");
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("dram: unknown W control");

  // own responses
  assert property (stable_while_waiting(bvalid, bready, 512'({bid, bresp})))
  else $error("dram: B changed while waiting");
  assert property (stable_while_waiting(rvalid, rready, 512'({rid, rdata, rresp, rlast})))
  else $error("dram: R changed while waiting");
`endif

endmodule
