module dof_grad_fetch
  import dof_pkg::*;
  import dof_grad_pkg::*;
#(
    parameter type word_req_t = dof_word_req_t,
    parameter int unsigned MID_DEPTH = 4,
    parameter int unsigned SIDE_DEPTH = 3,
    localparam int unsigned MID_COUNT_W = $clog2(MID_DEPTH + 1),
    localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    output logic holding,

    // each fetcher reads only the job fields of its own rows
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          i_job_valid,
    output logic          i_job_ready,
    input  dof_grad_job_t i_job,
    input  logic          leave_job_valid,
    output logic          leave_job_ready,
    input  dof_grad_job_t leave_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dof_ring_ptr_t write_ptr,

    output logic                       i_word_valid,
    input  logic                       i_word_ready,
    output word_req_t                  i_word_req,
    input  logic                       i_word_rsp_valid,
    input  logic      [  I_WORD_W-1:0] i_word_rdata,
    output logic                       leave_word_valid,
    input  logic                       leave_word_ready,
    output word_req_t                  leave_word_req,
    input  logic                       leave_word_rsp_valid,
    input  logic      [IXY_WORD_W-1:0] leave_word_rdata,

    input  logic                    mid_pop,
    output logic [    I_WORD_W-1:0] mid_head,
    output logic [    I_WORD_W-1:0] mid_next,
    output logic [ MID_COUNT_W-1:0] mid_count,
    input  logic                    up_pop,
    output logic [    I_WORD_W-1:0] up_head,
    output logic [SIDE_COUNT_W-1:0] up_count,
    input  logic                    down_pop,
    output logic [    I_WORD_W-1:0] down_head,
    output logic [SIDE_COUNT_W-1:0] down_count,
    input  logic                    leave_pop,
    output logic [  IXY_WORD_W-1:0] leave_head,
    output logic [SIDE_COUNT_W-1:0] leave_count
);

  localparam int unsigned WORDS_W = WORD_IDX_W + 1;
  localparam int unsigned LATENCY = STORE_READ_LATENCY;
  localparam int unsigned PENDING_W = $clog2((MID_DEPTH > SIDE_DEPTH ? MID_DEPTH : SIDE_DEPTH) + 1);

  typedef enum logic [1:0] {
    STREAM_MID  = 2'd0,
    STREAM_UP   = 2'd1,
    STREAM_DOWN = 2'd2
  } stream_e;

  localparam int unsigned WORD_SHIFT = $clog2(WORD_PIX);

  if (WORD_PIX != 1 << WORD_SHIFT) begin : g_word_check
    $error("dof_grad_fetch needs a power-of-two WORD_PIX");
  end

  function automatic logic [WORDS_W-1:0] words_of(logic [WIDTH_W-1:0] width);
    return WORDS_W'((32'(width) + WORD_PIX - 1) >> WORD_SHIFT);
  endfunction

  // I words: mid, up and down rows of every word in turn
  stream_e stream;
  logic [WORDS_W-1:0] i_word;
  logic i_accept;
  logic [2:0] stream_credit;
  logic i_word_credit;
  logic i_waiting;
  word_req_t i_waiting_req;
  word_req_t i_job_req;
  stream_e request_stream;
  stream_e waiting_stream;
  stream_e response_stream;
  logic [2:0][PENDING_W-1:0] pending;

  always_comb begin
    stream_credit[STREAM_MID]  = 32'(mid_count) + 32'(pending[STREAM_MID]) < MID_DEPTH;
    stream_credit[STREAM_UP]   = 32'(up_count) + 32'(pending[STREAM_UP]) < SIDE_DEPTH;
    stream_credit[STREAM_DOWN] = 32'(down_count) + 32'(pending[STREAM_DOWN]) < SIDE_DEPTH;
  end

  // the fourth stream code is never reached, and the guard gives it a defined read
  assign i_word_credit = (stream <= STREAM_DOWN) ? stream_credit[stream] : 1'b0;
  // A clear keeps presenting a request that was already waiting, because the
  // store's port must see it held until accepted. Its response is dropped.
  assign i_word_valid = clear ? i_waiting : i_job_valid && i_word_credit;
  assign i_word_req = clear ? i_waiting_req : i_job_req;
  assign request_stream = clear ? waiting_stream : stream;
  assign i_accept = i_word_valid && i_word_ready;
  assign i_job_ready = !clear && i_accept && stream == STREAM_DOWN && i_word == words_of(
      i_job.width
  ) - WORDS_W'(1);

  always_comb begin
    i_job_req = '0;
    i_job_req.write = 1'b0;
    i_job_req.level = i_job.level;
    i_job_req.word = WORD_IDX_W'(i_word);
    case (stream)
      STREAM_UP: i_job_req.slot = i_job.slot_up;
      STREAM_DOWN: i_job_req.slot = i_job.slot_down;
      default: i_job_req.slot = i_job.slot_mid;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_waiting <= 1'b0;
      i_waiting_req <= '0;
      waiting_stream <= STREAM_MID;
    end else begin
      i_waiting <= i_word_valid && !i_word_ready;
      i_waiting_req <= i_word_req;
      waiting_stream <= request_stream;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream <= STREAM_MID;
      i_word <= '0;
    end else begin
      if (clear) begin
        stream <= STREAM_MID;
        i_word <= '0;
      end else if (i_accept) begin
        if (stream == STREAM_DOWN) begin
          stream <= STREAM_MID;
          i_word <= i_job_ready ? '0 : i_word + 1'b1;
        end else begin
          stream <= stream_e'(stream + 2'd1);
        end
      end
    end
  end

  // The pyramid queues accepted requests ahead of its store, so a response
  // comes an unknown number of cycles after its request, in request order.
  // Requests run through mid, up and down in turn, and so do the responses. A
  // clear lasts until every request has been answered, and the responses that
  // arrive during it are dropped. The turn restarts once nothing is pending.
  logic i_word_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_stream <= STREAM_MID;
      pending <= '0;
    end else begin
      if (i_word_rsp_valid) begin
        response_stream <= (response_stream == STREAM_DOWN) ? STREAM_MID :
            stream_e'(response_stream + 2'd1);
      end else if (clear && pending == '0) begin
        response_stream <= STREAM_MID;
      end
      for (int index = 0; index < 3; index++) begin
        pending[index] <= pending[index]
            + PENDING_W'(i_accept && request_stream == stream_e'(index))
            - PENDING_W'(i_word_rsp_valid && response_stream == stream_e'(index));
      end
    end
  end

  assign i_word_push = i_word_rsp_valid && !clear;

  dof_grad_stream #(
      .DEPTH(MID_DEPTH),
      .WIDTH(I_WORD_W)
  ) u_mid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (i_word_push && response_stream == STREAM_MID),
      .push_data(i_word_rdata),
      .pop      (mid_pop),
      .head     (mid_head),
      .next     (mid_next),
      .count    (mid_count)
  );

  // the next word is needed only on the mid row
  /* verilator lint_off PINCONNECTEMPTY */
  dof_grad_stream #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(I_WORD_W)
  ) u_up (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (i_word_push && response_stream == STREAM_UP),
      .push_data(i_word_rdata),
      .pop      (up_pop),
      .head     (up_head),
      .next     (),
      .count    (up_count)
  );

  dof_grad_stream #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(I_WORD_W)
  ) u_down (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (i_word_push && response_stream == STREAM_DOWN),
      .push_data(i_word_rdata),
      .pop      (down_pop),
      .head     (down_head),
      .next     (),
      .count    (down_count)
  );

  // leaving row words from the Ix/Iy store
  logic [WORDS_W-1:0] leave_word;
  logic [LATENCY-1:0] leave_inflight;
  logic [LATENCY-1:0] leave_drop;
  logic leave_waiting;
  word_req_t leave_waiting_req;
  word_req_t leave_job_req;
  logic leave_job_word_valid;
  logic leave_present;
  logic leave_credit;
  logic leave_accept;
  logic [RING_W-1:0] leave_distance;

  // a row is in the store once the write pointer has passed its counter
  assign leave_distance = write_ptr[leave_job.level] - leave_job.leave_counter;
  assign leave_present = leave_distance != '0 && !leave_distance[RING_W-1];
  assign leave_credit = 32'(leave_count) + 32'($countones(leave_inflight)) < SIDE_DEPTH;

  assign leave_job_word_valid = leave_job_valid && leave_job.leave && leave_present && leave_credit;
  assign leave_word_valid = clear ? leave_waiting : leave_job_word_valid;
  assign leave_word_req = clear ? leave_waiting_req : leave_job_req;
  assign leave_accept = leave_word_valid && leave_word_ready;
  assign leave_job_ready = !clear && leave_job_valid && (!leave_job.leave ||
      (leave_accept && leave_word == words_of(
      leave_job.width
  ) - WORDS_W'(1)));

  always_comb begin
    leave_job_req = '0;
    leave_job_req.write = 1'b0;
    leave_job_req.level = leave_job.level;
    leave_job_req.slot = SLOT_W'(leave_job.leave_counter % GRAD_ROWS);
    leave_job_req.word = WORD_IDX_W'(leave_word);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_waiting <= 1'b0;
      leave_waiting_req <= '0;
    end else begin
      leave_waiting <= leave_word_valid && !leave_word_ready;
      leave_waiting_req <= leave_word_req;
    end
  end

  assign holding = i_waiting || leave_waiting || pending != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_word <= '0;
      leave_inflight <= '0;
      leave_drop <= '0;
    end else begin
      leave_inflight <= {leave_inflight[LATENCY-2:0], leave_accept};
      leave_drop <= {leave_drop[LATENCY-2:0], clear};
      if (clear) begin
        leave_word <= '0;
      end else if (leave_job_ready) begin
        leave_word <= '0;
      end else if (leave_accept) begin
        leave_word <= leave_word + 1'b1;
      end
    end
  end

  dof_grad_stream #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(IXY_WORD_W)
  ) u_leave (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (leave_word_rsp_valid && !leave_drop[LATENCY-1] && !clear),
      .push_data(leave_word_rdata),
      .pop      (leave_pop),
      .head     (leave_head),
      .next     (),
      .count    (leave_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_i_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_word_valid && !i_word_ready |=> i_word_valid && $stable(
      i_word_req
  ));

  a_leave_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_word_valid && !leave_word_ready |=> leave_word_valid && $stable(
      leave_word_req
  ));

  a_i_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_word_rsp_valid |-> pending[response_stream] != '0);

  a_i_pending_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending[STREAM_MID]) <= MID_DEPTH && 32'(pending[STREAM_UP]) <= SIDE_DEPTH
      && 32'(pending[STREAM_DOWN]) <= SIDE_DEPTH);

  a_stream_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) stream <= STREAM_DOWN);

  a_leave_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) leave_word_rsp_valid == leave_inflight[LATENCY-1]);

  a_no_push_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !i_word_push && !i_job_ready && !leave_job_ready);

  a_clear_holds_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> (!i_word_valid || i_waiting) && (!leave_word_valid || leave_waiting));

  a_grad_rows_power_of_two :
  assert property (@(posedge clk) (GRAD_ROWS & (GRAD_ROWS - 1)) == 0);
`endif

endmodule
