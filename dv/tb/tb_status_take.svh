// ROW_PROGRESS and STATUS read back to back while an ABORT, an AXI error or a stream start
// meets the end of a frame that has a pending frame behind it

// Frames of a sweep pass from reset: the frame that ends, the pending frame behind it and the
// frame whose start meets the take. The first runs without a reference on the same schedule, so
// no pass spends a frame on making one.
localparam int TAKE_ENDING = 0;
localparam int TAKE_PENDING = 1;
localparam int TAKE_STARTING = 2;

localparam int TAKE_LIMIT = 20000;
localparam int TAKE_PHASES = 4;

// idle cycles between the ending frame's last beat and the pending frame's start beat
localparam int TAKE_GAP = 8;

// frames that run ahead of the ending frame in the directed case
localparam int TAKE_CASE_FRAMES = 45;

bit take_polling = 1'b0;
bit take_running = 1'b0;
bit take_write_armed = 1'b0;
bit take_sync_armed = 1'b0;
longint unsigned take_sync_cycle = 0;
longint unsigned take_write_setup = 0;
longint unsigned take_write_done = 0;
logic [11:0] take_write_offset = '0;
logic [31:0] take_write_data = '0;
logic [11:0] take_round[$];
string take_part = "sweep_abort";
string take_where = "";

// responses of the pass, and the frames that write flow rows in their order
longint unsigned take_flow_seen = 0;
longint unsigned take_error_seen = 0;
longint unsigned take_flow_cycles[$];
int take_writers[$];

always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready) begin
    if (m_axi_bid == 2'(DOF_AXI_ID_FLOW)) begin
      take_flow_seen = cycle;
      take_flow_cycles.push_back(cycle);
    end
    if (m_axi_bresp[1] && take_error_seen == 0) take_error_seen = cycle;
  end
end

function automatic void take_fail(string message);
  events_fail($sformatf(
              "status_take part=%s, MAX_WIDTH %0d build, seed %0d, %s: %s",
              take_part,
              dof_pkg::MAX_WIDTH,
              seed,
              take_where,
              message
              ));
endfunction

// polling, with one write at an exact setup cycle and the round restarted at an exact cycle
task automatic take_poll();
  logic [31:0] data;
  logic [11:0] offset;
  logic error;
  int index;
  index = 0;
  take_running = 1'b1;
  @(negedge clk);
  while (take_polling) begin
    if (take_write_armed && cycle >= take_write_setup) begin
      if (cycle != take_write_setup) begin
        take_fail(
            $sformatf(
            "the write of 0x%03h missed its setup cycle %0d", take_write_offset, take_write_setup));
      end
      u_apb.access(take_write_offset, 1'b1, take_write_data, 4'hf, 1'b1, data, error);
      if (error) take_fail($sformatf("write of 0x%03h returned pslverr", take_write_offset));
      take_write_done  = u_apb.done_cycle;
      take_write_armed = 1'b0;
    end else if (take_write_armed && cycle + 2 > take_write_setup) begin
      @(negedge clk);
    end else if (take_sync_armed && cycle + 2 > take_sync_cycle && cycle < take_sync_cycle) begin
      @(negedge clk);
    end else begin
      if (take_sync_armed && cycle >= take_sync_cycle) begin
        if (cycle != take_sync_cycle) take_fail("the reads missed their restart cycle");
        take_sync_armed = 1'b0;
        index = 0;
      end
      offset = take_round[index%take_round.size()];
      u_apb.access(offset, 1'b0, '0, 4'h0, 1'b1, data, error);
      if (error) take_fail($sformatf("read of 0x%03h returned pslverr", offset));
      index++;
    end
  end
  take_running = 1'b0;
endtask

task automatic take_start_poll();
  take_round = '{DOF_ROW_PROGRESS_OFFSET[11:0], DOF_STATUS_OFFSET[11:0]};
  take_write_armed = 1'b0;
  take_sync_armed = 1'b0;
  take_polling = 1'b1;
  fork
    take_poll();
  join_none
endtask

task automatic take_stop_poll();
  take_polling = 1'b0;
  while (take_running) @(posedge clk);
endtask

// waits for a STATUS read from now on that shows value under mask
task automatic take_wait_status(logic [31:0] mask, logic [31:0] value, string what);
  int index;
  longint unsigned deadline;
  index = events_reads.size();
  deadline = cycle + TAKE_LIMIT;
  forever begin
    while (index < events_reads.size()) begin
      if (events_reads[index].offset == DOF_STATUS_OFFSET[11:0] &&
          (events_reads[index].data & mask) == (value & mask)) begin
        return;
      end
      index++;
    end
    if (cycle > deadline) begin
      take_fail($sformatf(
                "%s: no STATUS read showed 0x%08h under mask 0x%08h within %0d cycles",
                what,
                value & mask,
                mask,
                TAKE_LIMIT
                ));
      take_stop_poll();
      finish_test();
    end
    @(posedge clk);
  end
endtask

// index in the response queue of an ID of the write burst that holds the address, or -1
function automatic int take_response_index(int id, addr_t address);
  for (int index = 0; index < u_dram.write_responses[id].size(); index++) begin
    if (address >= u_dram.write_responses[id][index].addr && address < burst_end(
            u_dram.write_responses[id][index].addr, u_dram.write_responses[id][index].len
        )) begin
      return index;
    end
  end
  return -1;
endfunction

// Holds the response of the ending frame's last flow burst, and with error set the response of
// the pending frame's last pyramid row as an SLVERR, until every other transaction has ended
// and a STATUS read shows the pending frame. Returns the address of the failing burst.
task automatic take_hold(int ending_stream, int pending_stream, int pending, bit error,
                         output addr_t error_address);
  addr_t flow_address;
  addr_t pyramid_address;
  longint unsigned deadline;
  int flow_index;
  int pyramid_index;
  int held;
  int flow;
  int pyramid;
  flow = int'(DOF_AXI_ID_FLOW);
  pyramid = int'(DOF_AXI_ID_PYRAMID);
  flow_address = layout.flow_addr(test_case.width - 1, test_case.height - 1);
  pyramid_address = layout.pyr_addr(pending % 2, 0, 0, test_case.height - 1);
  error_address = '0;
  wait_row_accepted(ending_stream, test_case.height - 1);
  deadline = cycle + TAKE_LIMIT;
  flow_index = -1;
  pyramid_index = error ? -1 : 0;
  while ((flow_index < 0 || pyramid_index < 0) && cycle < deadline) begin
    @(negedge clk);
    if (flow_index < 0) begin
      flow_index = take_response_index(flow, flow_address);
      if (flow_index >= 0) u_dram.write_responses[flow][flow_index].due = '1;
    end
    if (pyramid_index < 0 && u_stream.row_end.exists(pending_stream)) begin
      pyramid_index = take_response_index(pyramid, pyramid_address);
      if (pyramid_index >= 0) begin
        u_dram.write_responses[pyramid][pyramid_index].due = '1;
        u_dram.write_responses[pyramid][pyramid_index].resp = 2'b10;
        error_address = u_dram.write_responses[pyramid][pyramid_index].addr;
      end
    end
  end
  if (flow_index < 0 || pyramid_index < 0) begin
    take_fail($sformatf(
              "the last flow burst (found %0d) or the pending frame's last pyramid burst (found %0d) never arrived",
              flow_index >= 0,
              pyramid_index >= 0
              ));
    take_stop_poll();
    finish_test();
  end

  // the held responses alone outstanding, with the pending frame shown
  take_wait_status(DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_PENDING_MASK, field(
                   pending + 1, DOF_STATUS_NEXT_FRAME_SHIFT) | DOF_STATUS_PENDING_MASK,
                   "pending frame behind the held response");
  held = error ? 2 : 1;
  deadline = cycle + TAKE_LIMIT;
  do begin
    @(negedge clk);
  end while ((u_dram.outstanding() != held || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
              u_stream.busy()) && cycle < deadline);
  if (cycle >= deadline) begin
    take_fail(
        $sformatf(
        "%0d transactions still outstanding with the last flow response held", u_dram.outstanding()
        ));
    take_stop_poll();
    finish_test();
  end
endtask

// lets the held response of one ID go at the falling edge of a cycle, so that the master
// accepts it at the next edge
task automatic take_release(int id, longint unsigned at);
  while (cycle < at) @(negedge clk);
  u_dram.write_responses[id][0].due = 0;
endtask

// Rules over every read of the pass. ROW_PROGRESS never goes back, shows 0 rows with every new
// frame and shows the pending frame only if the back end may have taken it. STATUS never shows
// the pending frame pending once ROW_PROGRESS has shown it, and once STATUS has shown its take
// (BACK_BUSY 1, PENDING 0, and REF_VALID 1 and DRAINING 0, so neither an abort nor an error
// shown), ROW_PROGRESS shows it. Only the first read that breaks each rule is reported. Returns whether
// ROW_PROGRESS showed the pending frame.
typedef enum int {
  TAKE_RULE_AHEAD,
  TAKE_RULE_BACK,
  TAKE_RULE_NEW_ROWS,
  TAKE_RULE_NEVER_TAKEN,
  TAKE_RULE_NO_ROWS,
  TAKE_RULE_AFTER_TAKE,
  TAKE_RULE_PENDING_ALONE,
  TAKE_RULE_PENDING_AFTER,
  TAKE_RULE_TAKE_SHOWN,
  TAKE_RULES
} take_rule_e;

// Rows of a frame whose write response was accepted before a read's cycle, or -1 for a frame
// that is not one of the pass's writers. Every row is one burst, and the frames that write take
// their responses in turn.
function automatic int take_rows_done(int number, longint unsigned read_cycle);
  int first;
  int count;
  first = -1;
  foreach (take_writers[index]) begin
    if (take_writers[index] == number) first = index * test_case.height;
  end
  if (first < 0) return -1;
  count = 0;
  for (int index = first; index < first + test_case.height; index++) begin
    if (index < take_flow_cycles.size() && take_flow_cycles[index] < read_cycle) count++;
  end
  return count;
endfunction

function automatic bit take_check_reads(int pending, bit taken_allowed, bit pending_aborted);
  logic [15:0] number;
  logic [31:0] data;
  logic [31:0] previous;
  logic [31:0] taken_status;
  longint unsigned shown;
  longint unsigned taken;
  longint unsigned read_cycle;
  bit seen_progress;
  bit seen_pending;
  int done;
  int broken[TAKE_RULES];
  string message[TAKE_RULES];
  number = 16'(pending);
  seen_progress = 1'b0;
  seen_pending = 1'b0;
  shown = 0;
  taken = 0;
  taken_status = '0;
  foreach (broken[rule]) broken[rule] = 0;
  foreach (events_reads[index]) begin
    data = events_reads[index].data;
    read_cycle = events_reads[index].cycle;
    if (events_reads[index].offset == DOF_ROW_PROGRESS_OFFSET[11:0]) begin
      done = take_rows_done(int'(data[31:16]), read_cycle);
      if (done >= 0 && int'(data[11:0]) > done && broken[TAKE_RULE_AHEAD]++ == 0) begin
        message[TAKE_RULE_AHEAD] = $sformatf(
            "ROW_PROGRESS 0x%08h at cycle %0d, with %0d rows of frame %0d acknowledged before it",
            data,
            read_cycle,
            done,
            data[31:16]
        );
      end
      if (seen_progress) begin
        if (!events_newer(
                data[31:16], previous[31:16]
            ) || (data[31:16] == previous[31:16] && data[11:0] < previous[11:0])) begin
          if (broken[TAKE_RULE_BACK]++ == 0) begin
            message[TAKE_RULE_BACK] = $sformatf(
                "ROW_PROGRESS 0x%08h at cycle %0d goes back after 0x%08h",
                data,
                read_cycle,
                previous
            );
          end
        end else if (data[31:16] != previous[31:16] && data[11:0] != 0) begin
          if (broken[TAKE_RULE_NEW_ROWS]++ == 0) begin
            message[TAKE_RULE_NEW_ROWS] = $sformatf(
                "ROW_PROGRESS 0x%08h at cycle %0d shows a new frame with rows, after 0x%08h",
                data,
                read_cycle,
                previous
            );
          end
        end
      end
      if (data[31:16] == number) begin
        if (!taken_allowed) begin
          if (broken[TAKE_RULE_NEVER_TAKEN]++ == 0) begin
            message[TAKE_RULE_NEVER_TAKEN] = $sformatf(
                "ROW_PROGRESS 0x%08h at cycle %0d shows frame %0d, which the back end never took",
                data,
                read_cycle,
                pending
            );
          end
        end else if (pending_aborted && data[11:0] != 0) begin
          if (broken[TAKE_RULE_NO_ROWS]++ == 0) begin
            message[TAKE_RULE_NO_ROWS] = $sformatf(
                "ROW_PROGRESS 0x%08h at cycle %0d shows rows of frame %0d, which wrote none",
                data,
                read_cycle,
                pending
            );
          end
        end
        if (shown == 0) shown = read_cycle;
      end
      if (taken != 0 && !events_newer(data[31:16], number)) begin
        if (broken[TAKE_RULE_AFTER_TAKE]++ == 0) begin
          message[TAKE_RULE_AFTER_TAKE] = $sformatf(
              "ROW_PROGRESS 0x%08h at cycle %0d, after STATUS 0x%08h at cycle %0d showed frame %0d taken",
              data,
              read_cycle,
              taken_status,
              taken,
              pending
          );
        end
      end
      previous = data;
      seen_progress = 1'b1;
    end else if (events_reads[index].offset == DOF_STATUS_OFFSET[11:0]) begin
      if (data[DOF_STATUS_PENDING_SHIFT] && !data[DOF_STATUS_BACK_BUSY_SHIFT]) begin
        if (broken[TAKE_RULE_PENDING_ALONE]++ == 0) begin
          message[TAKE_RULE_PENDING_ALONE] = $sformatf(
              "STATUS 0x%08h at cycle %0d shows PENDING with BACK_BUSY 0", data, read_cycle);
        end
      end
      if (data[31:16] != number + 16'd1) continue;
      if (data[DOF_STATUS_PENDING_SHIFT]) begin
        seen_pending = 1'b1;
        if (shown != 0 && broken[TAKE_RULE_PENDING_AFTER]++ == 0) begin
          message[TAKE_RULE_PENDING_AFTER] = $sformatf(
              "STATUS 0x%08h at cycle %0d shows frame %0d pending, after ROW_PROGRESS showed it at cycle %0d",
              data,
              read_cycle,
              pending,
              shown
          );
        end
      end else if (seen_pending && taken == 0 && data[DOF_STATUS_BACK_BUSY_SHIFT] &&
                   data[DOF_STATUS_REF_VALID_SHIFT] && !data[DOF_STATUS_DRAINING_SHIFT]) begin
        taken = read_cycle;
        taken_status = data;
        if (!taken_allowed && broken[TAKE_RULE_TAKE_SHOWN]++ == 0) begin
          message[TAKE_RULE_TAKE_SHOWN] = $sformatf(
              "STATUS 0x%08h at cycle %0d shows frame %0d taken, which the back end never took",
              data,
              read_cycle,
              pending
          );
        end
      end
    end
  end
  foreach (broken[rule]) begin
    if (broken[rule] == 0) continue;
    if (broken[rule] > 1) message[rule] = $sformatf("%s (%0d reads)", message[rule], broken[rule]);
    take_fail(message[rule]);
  end
  if (!seen_pending) take_fail($sformatf("no STATUS read showed frame %0d pending", pending));
  return shown != 0;
endfunction

// The first STATUS read after an ABORT write shows DRAINING 1 and REF_VALID 0, however short
// the drain. After an error response, the first read that shows the reference flag cleared
// shows DRAINING 1, or the engine idle when the drain has already ended, which ends every
// frame in flight.
function automatic void take_check_drain(longint unsigned event_cycle, bit written);
  logic [31:0] data;
  logic [31:0] engine;
  engine = DOF_STATUS_BUSY_MASK | DOF_STATUS_FRONT_BUSY_MASK | DOF_STATUS_BACK_BUSY_MASK |
      DOF_STATUS_PENDING_MASK | DOF_STATUS_DRAINING_MASK;
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_STATUS_OFFSET[11:0]) continue;
    if (events_reads[index].cycle <= event_cycle) continue;
    data = events_reads[index].data;
    if (!written && data[DOF_STATUS_REF_VALID_SHIFT]) continue;
    if (data[DOF_STATUS_REF_VALID_SHIFT] ||
        !(data[DOF_STATUS_DRAINING_SHIFT] || (!written && (data & engine) == 0))) begin
      take_fail($sformatf(
                "STATUS 0x%08h at cycle %0d, the first read that shows the %s at cycle %0d, expected REF_VALID 0 and %s",
                data,
                events_reads[index].cycle,
                written ? "ABORT" : "error response",
                event_cycle,
                written ? "DRAINING 1" : "DRAINING 1 or no frame in flight"
                ));
    end
    return;
  end
  take_fail($sformatf("no STATUS read after cycle %0d shows the drain", event_cycle));
endfunction

task automatic take_expect(logic [31:0] offset, logic [31:0] expected, string what,
                           logic [31:0] mask = 32'hffff_ffff);
  logic [31:0] data;
  reg_read(offset, data);
  if ((data & mask) !== (expected & mask)) begin
    take_fail(
        $sformatf(
        "%s reads 0x%08h, expected 0x%08h under mask 0x%08h", what, data, expected & mask, mask));
  end
endtask

task automatic take_expect_counters(int started, int complete, int aborted, int dropped,
                                    int no_reference);
  take_expect(DOF_FRAMES_STARTED_OFFSET, started, "FRAMES_STARTED");
  take_expect(DOF_FRAMES_COMPLETE_OFFSET, complete, "FRAMES_COMPLETE");
  take_expect(DOF_FRAMES_TRUNCATED_OFFSET, 0, "FRAMES_TRUNCATED");
  take_expect(DOF_FRAMES_ABORTED_OFFSET, aborted, "FRAMES_ABORTED");
  take_expect(DOF_FRAMES_DROPPED_OFFSET, dropped, "FRAMES_DROPPED");
  take_expect(DOF_FRAMES_NO_REF_OFFSET, no_reference, "FRAMES_NO_REF");
  take_expect(DOF_FRAMES_REJECTED_OFFSET, 0, "FRAMES_REJECTED");
endtask

// a pass from reset up to the pending frame behind the held flow response
task automatic take_begin_pass(int pass, bit error, output addr_t error_address);
  int ending_stream;
  int pending_stream;
  events_begin_pass(pass);
  rows_paused = 1'b1;
  take_error_seen = 0;
  take_flow_cycles.delete();
  take_writers = '{TAKE_ENDING};
  take_start_poll();
  ending_stream = queue_case_frame(TAKE_ENDING, 2);
  pending_stream = drop_queue(test_case, TAKE_PENDING, TAKE_GAP, line_period - test_case.width,
                              test_case.height);
  take_hold(ending_stream, pending_stream, TAKE_PENDING, error, error_address);
endtask

// The cycle at whose falling edge the held flow response goes, so that the master accepts it at
// edge N one cycle later. The reads restart at ROW_PROGRESS at the falling edge of N - 8 + phase,
// so that over the phases each register is read at every offset of the round from N.
task automatic take_place(int phase, output longint unsigned release_at);
  @(negedge clk);
  release_at = cycle + 16;
  take_sync_cycle = release_at - 7 + 64'(phase);
  take_sync_armed = 1'b1;
endtask

// ROW_PROGRESS of the ending frame after the drain: every row if it ended, all but the held last
// row if it was aborted, and the pending frame with no rows if a read showed its take
function automatic logic [31:0] take_progress_after(bit ended, bit taken);
  if (!ended) return field(TAKE_ENDING, DOF_ROW_PROGRESS_FRAME_SHIFT) | (test_case.height - 1);
  if (!taken) return field(TAKE_ENDING, DOF_ROW_PROGRESS_FRAME_SHIFT) | test_case.height;
  return field(TAKE_PENDING, DOF_ROW_PROGRESS_FRAME_SHIFT);
endfunction

// The ABORT write completes offset cycles after the ending frame's last flow write response.
// The frame ends if that response is accepted at or before the write's edge. The reads stop for
// the write and restart at ROW_PROGRESS phase cycles after it.
task automatic take_abort_pass(int pass, int offset, int phase);
  longint unsigned release_at;
  longint unsigned response;
  addr_t unused;
  int ended;
  bit taken;
  take_where = $sformatf(
      "pass %0d, ABORT %0d cycles after the last flow response, reads phase %0d",
      pass,
      offset,
      phase
  );
  take_begin_pass(pass, 1'b0, unused);

  @(negedge clk);
  release_at = cycle + 16;
  take_flow_seen = 0;
  take_write_offset = DOF_CMD_OFFSET[11:0];
  take_write_data = DOF_CMD_ABORT_MASK;
  take_write_setup = release_at + 64'(offset);
  take_sync_cycle = take_write_setup + 2 + 64'(phase);
  take_write_armed = 1'b1;
  take_sync_armed = 1'b1;
  take_release(int'(DOF_AXI_ID_FLOW), release_at);
  while (take_write_armed || take_flow_seen == 0) @(posedge clk);
  response = take_flow_seen;
  if (longint'(take_write_done) - longint'(response) != longint'(offset)) begin
    take_fail($sformatf(
              "ABORT at cycle %0d and last flow response at cycle %0d, not %0d cycles apart",
              take_write_done,
              response,
              offset
              ));
  end
  take_wait_status(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, "drain ended");
  repeat (24) @(posedge clk);
  take_stop_poll();

  $display("%s: last flow response at cycle %0d, ABORT at %0d", take_where, response,
           take_write_done);
  ended = (response <= take_write_done) ? 1 : 0;
  taken = take_check_reads(TAKE_PENDING, ended != 0, 1'b1);
  take_check_drain(take_write_done, 1'b1);
  take_expect_counters(2, 0, 2 - ended, 0, ended);
  take_expect(DOF_LAST_FRAME_OFFSET, record(TAKE_PENDING, DOF_OUTCOME_ABORTED), "LAST_FRAME");
  take_expect(DOF_STATUS_OFFSET, field(TAKE_STARTING, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS");
  take_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK, "INT_STATUS",
              DOF_INT_FRAME_MASK | DOF_INT_ERROR_MASK);
  take_expect(DOF_ROW_PROGRESS_OFFSET, take_progress_after(ended != 0, taken),
              "ROW_PROGRESS after the drain");
  $display("%s: frame %0d %s, frame %0d %s", take_where, TAKE_ENDING, ended ? "ended" : "aborted",
           TAKE_PENDING, taken ? "taken" : "not taken");
endtask

// An SLVERR on the pending frame's last pyramid write is accepted offset cycles after the ending
// frame's last flow write response. The two responses share the B channel, so they never meet
// in one cycle.
task automatic take_error_pass(int pass, int offset, int phase);
  longint unsigned release_at;
  longint unsigned response;
  addr_t error_address;
  int ended;
  bit taken;
  take_where = $sformatf(
      "pass %0d, SLVERR %0d cycles after the last flow response, reads phase %0d",
      pass,
      offset,
      phase
  );
  take_begin_pass(pass, 1'b1, error_address);

  take_place(phase, release_at);
  take_flow_seen = 0;
  fork
    take_release(int'(DOF_AXI_ID_FLOW), release_at);
    take_release(int'(DOF_AXI_ID_PYRAMID), release_at + 64'(offset));
  join
  while (take_flow_seen == 0 || take_error_seen == 0) @(posedge clk);
  response = take_flow_seen;
  if (longint'(take_error_seen) - longint'(response) != longint'(offset)) begin
    take_fail($sformatf(
              "SLVERR at cycle %0d and last flow response at cycle %0d, not %0d cycles apart",
              take_error_seen,
              response,
              offset
              ));
  end
  take_wait_status(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, "drain ended");
  repeat (24) @(posedge clk);
  take_stop_poll();

  $display("%s: last flow response at cycle %0d, SLVERR at %0d", take_where, response,
           take_error_seen);
  ended = (response < take_error_seen) ? 1 : 0;
  taken = take_check_reads(TAKE_PENDING, ended != 0, 1'b1);
  if (take_part == "sweep_error_drain") take_check_drain(take_error_seen, 1'b0);
  take_expect_counters(2, 0, 2 - ended, 0, ended);
  take_expect(DOF_LAST_FRAME_OFFSET, record(TAKE_PENDING, DOF_OUTCOME_ABORTED), "LAST_FRAME");
  take_expect(DOF_STATUS_OFFSET, field(TAKE_STARTING, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS");
  take_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_AXI_ERROR_MASK, "INT_STATUS",
              DOF_INT_FRAME_MASK | DOF_INT_ERROR_MASK);
  take_expect(DOF_AXI_ERR_INFO_OFFSET, DOF_AXI_ERR_INFO_VALID_MASK | field(
              DOF_AXI_ID_PYRAMID, DOF_AXI_ERR_INFO_CLIENT_SHIFT) | field(
              2, DOF_AXI_ERR_INFO_RESP_SHIFT) | field(1, DOF_AXI_ERR_INFO_COUNT_SHIFT),
              "AXI_ERR_INFO");
  take_expect(DOF_AXI_ERR_ADDR_LO_OFFSET, error_address[31:0], "AXI_ERR_ADDR_LO");
  take_expect(DOF_ROW_PROGRESS_OFFSET, take_progress_after(ended != 0, taken),
              "ROW_PROGRESS after the drain");
  $display("%s: frame %0d %s, frame %0d %s", take_where, TAKE_ENDING, ended ? "ended" : "aborted",
           TAKE_PENDING, taken ? "taken" : "not taken");
endtask

// A stream start beat accepted offset cycles after the ending frame's last flow write response.
// The pending frame is either dropped, and never shown, or taken and run to its end.
task automatic take_start_pass(int pass, int offset, int phase);
  longint unsigned release_at;
  longint unsigned response;
  longint unsigned accepted;
  addr_t unused;
  logic [31:0] dropped;
  int stream;
  bit taken;
  take_where = $sformatf(
      "pass %0d, start beat %0d cycles after the last flow response, reads phase %0d",
      pass,
      offset,
      phase
  );
  take_begin_pass(pass, 1'b0, unused);

  take_place(phase, release_at);
  take_flow_seen = 0;
  stream = -1;
  fork
    take_release(int'(DOF_AXI_ID_FLOW), release_at);
    begin
      while (cycle < release_at + 64'(offset)) @(negedge clk);
      stream =
          drop_queue(test_case, TAKE_STARTING, 0, line_period - test_case.width, test_case.height);
    end
  join
  while (take_flow_seen == 0 || !u_stream.first_accept.exists(stream)) @(posedge clk);
  response = take_flow_seen;
  accepted = u_stream.first_accept[stream];
  if (longint'(accepted) - longint'(response) != longint'(offset)) begin
    take_fail($sformatf(
              "start beat at cycle %0d and last flow response at cycle %0d, not %0d cycles apart",
              accepted,
              response,
              offset
              ));
  end
  take_wait_status(DOF_STATUS_NEXT_FRAME_MASK | DOF_STATUS_BUSY_MASK, field(
                   TAKE_STARTING + 1, DOF_STATUS_NEXT_FRAME_SHIFT), "last frame ended");
  repeat (24) @(posedge clk);
  take_stop_poll();

  $display("%s: last flow response at cycle %0d, start beat at %0d", take_where, response,
           accepted);
  reg_read(DOF_FRAMES_DROPPED_OFFSET, dropped);
  if (dropped == 0) take_writers = '{TAKE_ENDING, TAKE_PENDING, TAKE_STARTING};
  else take_writers = '{TAKE_ENDING, TAKE_STARTING};
  taken = take_check_reads(TAKE_PENDING, dropped == 0, 1'b0);
  if (dropped == 0) begin
    take_expect_counters(3, 2, 0, 0, 1);
    take_expect(DOF_LAST_FRAME_OFFSET, record(TAKE_STARTING, DOF_OUTCOME_COMPLETE), "LAST_FRAME");
    take_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK, "INT_STATUS",
                DOF_INT_FRAME_MASK | DOF_INT_ERROR_MASK);
    if (!taken) take_fail($sformatf("frame %0d ran, but no read showed its take", TAKE_PENDING));
  end else begin
    take_expect_counters(3, 0, 0, 1, 2);
    take_expect(DOF_LAST_FRAME_OFFSET, record(TAKE_STARTING, DOF_OUTCOME_NO_REFERENCE),
                "LAST_FRAME");
    take_expect(DOF_INT_STATUS_OFFSET, DOF_INT_FRAME_MASK | DOF_INT_DROPPED_MASK, "INT_STATUS",
                DOF_INT_FRAME_MASK | DOF_INT_ERROR_MASK);
  end
  take_expect(DOF_STATUS_OFFSET, field(TAKE_STARTING + 1, DOF_STATUS_NEXT_FRAME_SHIFT
              ) | DOF_STATUS_REF_VALID_MASK, "STATUS");
  take_expect(DOF_ROW_PROGRESS_OFFSET, field(TAKE_STARTING, DOF_ROW_PROGRESS_FRAME_SHIFT
              ) | test_case.height, "ROW_PROGRESS after the last frame");
  $display("%s: frame %0d %s", take_where, TAKE_PENDING, (dropped == 0) ? "taken" : "dropped");
endtask

// Frames 0 to 44 run, frame 45 ends with its last flow write response at edge N while frame 46
// is pending behind it, and an ABORT write completes at edge N+3. After one idle APB cycle
// ROW_PROGRESS is read twice back to back, and then in turn with STATUS until the drain has
// ended. Frame 46 is never taken, so every read shows frame 45 with all of its rows.
task automatic take_pending_abort();
  logic [31:0] first_read;
  logic [31:0] second_read;
  logic [31:0] expected;
  logic [31:0] unused;
  logic error;
  longint unsigned setup;
  longint unsigned response;
  longint unsigned first_done;
  addr_t error_address;
  int ending;
  int pending;
  int ending_stream;
  int pending_stream;
  ending = TAKE_CASE_FRAMES;
  pending = ending + 1;
  take_where = $sformatf(
      "frame %0d ending, frame %0d pending, ABORT 3 cycles after the last flow response",
      ending,
      pending
  );
  events_begin_pass(0);
  rows_paused = 1'b1;

  // the frames ahead, at a blanking that lets each one end before the next start
  for (int number = 0; number < ending; number++) begin
    void'(queue_case_frame(number % test_case.frames, 8));
  end
  wait_stream_done();
  wait_idle();
  take_expect_counters(ending, ending - 1, 0, 0, 1);
  take_flow_cycles.delete();
  take_writers = '{ending};

  ending_stream = queue_case_frame(ending % test_case.frames, 2);
  pending_stream = drop_queue(
      test_case,
      pending % test_case.frames,
      TAKE_GAP,
      line_period - test_case.width,
      test_case.height
  );
  take_start_poll();
  take_hold(ending_stream, pending_stream, pending, 1'b0, error_address);
  take_stop_poll();

  // the ABORT and the two reads, each from its own falling edge
  @(negedge clk);
  setup = cycle + 8;
  take_flow_seen = 0;
  fork
    take_release(int'(DOF_AXI_ID_FLOW), setup - 3);
  join_none
  while (cycle < setup) @(negedge clk);
  u_apb.access(DOF_CMD_OFFSET[11:0], 1'b1, DOF_CMD_ABORT_MASK, 4'hf, 1'b1, unused, error);
  take_write_done = u_apb.done_cycle;
  @(negedge clk);
  u_apb.access(DOF_ROW_PROGRESS_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, first_read, error);
  first_done = u_apb.done_cycle;
  u_apb.access(DOF_ROW_PROGRESS_OFFSET[11:0], 1'b0, '0, 4'h0, 1'b1, second_read, error);
  response = take_flow_seen;
  $display(
      "last flow response at cycle %0d, ABORT at %0d, ROW_PROGRESS 0x%08h at %0d and 0x%08h at %0d",
      response, take_write_done, first_read, first_done, second_read, u_apb.done_cycle);
  if (response == 0 || take_write_done != response + 3 || first_done != response + 6 ||
      u_apb.done_cycle != response + 8) begin
    take_fail(
        $sformatf(
        "the ABORT and the reads missed their cycles after the response at cycle %0d", response));
  end

  // expected from the interface: frame 45 complete with every row, frame 46 never taken
  expected = field(ending, DOF_ROW_PROGRESS_FRAME_SHIFT) | test_case.height;
  take_start_poll();
  take_wait_status(DOF_STATUS_BUSY_MASK | DOF_STATUS_DRAINING_MASK, 32'h0, "drain ended");
  repeat (24) @(posedge clk);
  take_stop_poll();
  foreach (events_reads[index]) begin
    if (events_reads[index].offset != DOF_ROW_PROGRESS_OFFSET[11:0]) continue;
    if (events_reads[index].cycle <= response) continue;
    if (events_reads[index].data !== expected) begin
      take_fail($sformatf(
                "ROW_PROGRESS read at edge N+%0d returned 0x%08h, expected 0x%08h",
                events_reads[index].cycle - response,
                events_reads[index].data,
                expected
                ));
    end
  end
  void'(take_check_reads(pending, 1'b1, 1'b1));
  take_expect(DOF_ROW_PROGRESS_OFFSET, expected, "ROW_PROGRESS after the drain");
  take_expect(DOF_STATUS_OFFSET, field(pending + 1, DOF_STATUS_NEXT_FRAME_SHIFT), "STATUS");
  take_expect_counters(pending + 1, ending, 1, 0, 1);
  take_expect(DOF_LAST_FRAME_OFFSET, record(pending, DOF_OUTCOME_ABORTED), "LAST_FRAME");
endtask

// Each offset from the last flow response runs one pass per read phase. The error response
// cannot share that response's cycle, so the error sweeps skip offset 0. The drain check of the
// error sweep is a part of its own, sweep_error_drain, which runs every other check as well.
task automatic test_status_take();
  int phases;
  int pass;
  int only;
  int first_offset;
  int last_offset;
  void'($value$plusargs("part=%s", take_part));
  only = -1;
  void'($value$plusargs("pass=%d", only));
  events_trace = $test$plusargs("events_trace");
  void'($value$plusargs("events_print=%d", events_print));
  phases = TAKE_PHASES;
  void'($value$plusargs("phases=%d", phases));
  first_offset = (take_part == "sweep_abort" || take_part == "sweep_start") ? -4 : -6;
  last_offset  = (take_part == "sweep_abort" || take_part == "sweep_start") ? 7 : 6;
  void'($value$plusargs("first_offset=%d", first_offset));
  void'($value$plusargs("last_offset=%d", last_offset));
  row_irq = 4;
  setup_case();
  line_period = test_case.width + 32;
  if (take_part == "pending_abort") begin
    take_pending_abort();
    return;
  end
  pass = 0;
  for (int offset = first_offset; offset <= last_offset; offset++) begin
    if (take_part != "sweep_abort" && take_part != "sweep_start" && offset == 0) continue;
    for (int phase = 0; phase < phases; phase++) begin
      if (only >= 0 && pass != only) begin
        pass++;
        continue;
      end
      case (take_part)
        "sweep_abort": take_abort_pass(pass, offset, phase);
        "sweep_error", "sweep_error_drain": take_error_pass(pass, offset, phase);
        "sweep_start": take_start_pass(pass, offset, phase);
        default: begin
          fail($sformatf("status_take has no part %s", take_part));
          return;
        end
      endcase
      pass++;
    end
  end
endtask
