module dof_ingest
  import dof_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = MAX_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input dof_cmd_t cmd,
    input logic     drain,

    input  logic            s_axis_tvalid,
    output logic            s_axis_tready,
    // the bits above the 12 significant ones are never stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [IN_W-1:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            s_axis_tuser,
    input  logic            s_axis_tlast,

    output logic     frame_start,
    input  logic     frame_accept,
    input  logic     frame_reject,
    // only the geometry, the sample width and the source fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cfg_t cfg_front,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     pending,
    output logic     start_taken,

    output logic          source_req_valid,
    input  logic          source_req_ready,
    output dof_read_req_t source_req,
    input  logic          source_rsp_valid,
    output logic          source_rsp_ready,
    input  dof_read_rsp_t source_rsp,

    output logic       pixel_valid,
    input  logic       pixel_ready,
    output dof_pixel_t pixel,

    output logic                              frame_end,
    output dof_outcome_e                      frame_outcome,
    output logic               [HEIGHT_W-1:0] frame_rows,
    output dof_stream_events_t                events,
    output logic               [        31:0] bp_cycles,
    output logic                              dropping
);

  typedef struct packed {
    logic [PIX_W-1:0] data;
    logic             user;
    logic             last;
  } beat_t;

  typedef enum logic [2:0] {
    SEEK,
    DROP,
    START,
    ACTIVE,
    PAD,
    MARK,
    TAIL,
    FETCH
  } state_e;

  localparam int unsigned LINE_COUNT_W = $clog2(LINE_DEPTH + 1);

  state_e                        state;
  logic                          stream_open;
  logic                          source_mode;
  logic                          source_frame;
  logic                          overrun;
  logic                          row_open;
  logic                          truncating;
  logic                          aborting;
  logic       [     WIDTH_W-1:0] x;
  logic       [    HEIGHT_W-1:0] y;
  logic       [     WIDTH_W-1:0] width;
  logic       [    HEIGHT_W-1:0] height;
  logic                          input_12bit;
  logic       [       PIX_W-1:0] pad_pixel;

  beat_t                         in_beat;
  beat_t                         head;
  logic                          head_valid;
  logic                          head_pop;
  logic                          line_in_valid;
  logic                          line_in_ready;
  beat_t                         line_in;
  logic       [LINE_COUNT_W-1:0] line_count;

  logic                          memory_start;
  logic                          source_answer;
  logic                          source_go;
  logic                          source_busy;
  logic                          source_valid;
  beat_t                         source_beat;

  logic                          stage_ready;
  logic                          emit;
  dof_pixel_t                    emit_pixel;
  logic                          abort_request;
  logic                          start_allowed;
  logic                          head_start;
  logic                          start_late;
  logic                          start_early;
  logic                          early_wait;
  logic                          early_answered;
  logic                          start_abort_held;
  logic                          start_aborted;
  logic                          own_start_aborted;
  logic                          early_accept;
  logic                          answer;
  logic                          answer_accept;
  logic       [     WIDTH_W-1:0] early_width;
  logic       [    HEIGHT_W-1:0] early_height;
  logic                          early_12bit;
  logic       [       PIX_W-1:0] head_pixel;
  logic                          last_column;
  logic                          last_row;
  logic                          idle;
  logic                          frame_done;
  logic                          blank_marker;
  logic                          cut_beat;
  logic                          active_beat;
  logic                          line_beat;
  logic                          pad_abort;
  logic                          pad_cut;
  logic                          stray_pop;
  logic                          extra_row;

  logic                          port_user;
  logic                          port_start_fire;
  logic                          port_stall;
  logic                          frame_open;
  logic       [            31:0] bp_running;
  logic       [            31:0] bp_saved;
  logic                          bp_saved_valid;
  logic       [LINE_COUNT_W-1:0] users_queued;
  logic       [LINE_COUNT_W-1:0] users_next;
  logic       [LINE_COUNT_W-1:0] stale_users;

  // stream side
  // A start beat accepted from the cycle of an ABORT write to the end of the
  // drain enters the line buffer as a plain beat, so it is dropped as stray
  // input even when a short drain has ended before it reaches the head.
  assign port_user = s_axis_tuser && !cmd.abort_write && !abort_request;
  assign in_beat.data = s_axis_tdata[PIX_W-1:0];
  assign in_beat.user = port_user;
  assign in_beat.last = s_axis_tlast;
  // port_enable falls with the reset pin
  assign s_axis_tready = port_enable && stream_open && line_in_ready;

  // memory-source rows enter the same line buffer while the port is closed
  assign line_in_valid = source_mode ? source_valid : s_axis_tvalid && port_enable && stream_open;
  assign line_in = source_mode ? source_beat : in_beat;

  dof_fifo #(
      .DEPTH    (LINE_DEPTH),
      .payload_t(beat_t)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_in_valid),
      .in_ready (line_in_ready),
      .in_data  (line_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (line_count)
  );

  // The port opens one cycle after reset and only while the front end is idle
  // in stream mode, so a source switch never cuts a frame in half.
  assign idle = (state == SEEK || state == DROP || state == TAIL) && !head_valid
      && line_count == '0 && !source_busy;

  // A start beat that finds the front end idle is started as it is accepted,
  // so the configuration is taken in that cycle. Otherwise it is started when
  // it reaches the head of the line buffer. A start beat in the cycle of an
  // ABORT command is stray, like the beats after it.
  assign start_early = s_axis_tvalid && s_axis_tready && port_user && start_allowed
      && !cmd.abort_frame && !cmd.source_memory && idle && !early_wait && !early_answered;

  // The request leaves through a register, so that no path runs from the
  // port or the commands to it. The register file takes the configuration of
  // the start cycle and answers one cycle after the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start <= 1'b0;
      start_taken <= 1'b0;
    end else begin
      frame_start <= start_early || start_late || memory_start;
      start_taken <= memory_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_wait       <= 1'b0;
      early_answered   <= 1'b0;
      start_abort_held <= 1'b0;
      early_accept     <= 1'b0;
      early_width      <= '0;
      early_height     <= '0;
      early_12bit      <= 1'b0;
    end else begin
      if (early_wait && (frame_accept || frame_reject)) begin
        early_wait     <= 1'b0;
        early_answered <= 1'b1;
        early_accept   <= frame_accept;
        early_width    <= cfg_front.width;
        early_height   <= cfg_front.height;
        early_12bit    <= cfg_front.input_12bit;
      end else if (start_early) begin
        early_wait <= 1'b1;
      end
      if (state == START && answer) begin
        early_answered   <= 1'b0;
        start_abort_held <= 1'b0;
      end else if (abort_request && (early_wait || early_answered || state == START)) begin
        start_abort_held <= 1'b1;
      end
    end
  end

  // An early start's beat can reach the head only after a short drain has
  // ended, and the answer to any start comes two cycles after it, so an abort
  // in between is kept for the start. Its frame then ends aborted and its
  // start beat is dropped, so that the beat cannot start a frame again.
  assign start_aborted = abort_request || start_abort_held;

  assign answer = early_answered || (!early_wait && (frame_accept || frame_reject));
  assign answer_accept = early_answered ? early_accept : frame_accept;

  // Leftover source beats in the line buffer after an abort never start a
  // frame, because the source select only changes once the buffer is empty.
  // Stream start beats that were accepted before an abort are stray as well,
  // even when a short drain has ended before they reach the head.
  assign head_start = head.user && !source_mode && (start_allowed && !cmd.abort_frame
      && !cmd.source_memory && stale_users == '0 || early_wait || early_answered);

  // The select waits for a cycle without a beat at the port, so every beat in
  // the line buffer comes from the selected source.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
      source_mode <= 1'b0;
    end else if (idle && !(s_axis_tvalid && s_axis_tready)) begin
      stream_open <= !cmd.source_memory;
      source_mode <= cmd.source_memory;
    end
  end

  // A held START is not taken in the cycle of an ABORT write, which discards
  // it, as a start beat accepted then is dropped.
  assign memory_start = idle && source_mode && cmd.source_memory && cmd.start && start_allowed
      && !abort_request && !cmd.abort_write && !pending;
  assign source_answer = state == FETCH && (frame_accept || frame_reject);
  assign source_go = source_answer && frame_accept && !abort_request;

  // The reader stops on the drain of the AXI master rather than on the abort
  // command, so a request on offer stays valid until the master has halted.
  dof_ingest_source #(
      .read_req_t(dof_read_req_t),
      .read_rsp_t(dof_read_rsp_t),
      .beat_t    (beat_t)
  ) u_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (source_go),
      .stop     (drain),
      .base     (cfg_front.src_base),
      .pitch    (cfg_front.src_pitch),
      .width    (cfg_front.width),
      .height   (cfg_front.height),
      .req_valid(source_req_valid),
      .req_ready(source_req_ready),
      .req      (source_req),
      .rsp_valid(source_rsp_valid),
      .rsp_ready(source_rsp_ready),
      .rsp      (source_rsp),
      .out_valid(source_valid),
      .out_ready(line_in_ready && source_mode),
      .out_beat (source_beat),
      .busy     (source_busy)
  );

  // normalization
  assign head_pixel = input_12bit ? head.data[PIX_W-1:0] : {head.data[7:0], 4'b0000};
  assign last_column = x == width - WIDTH_W'(1);
  assign last_row = y == height - HEIGHT_W'(1);
  // An early start means that nothing ahead of its beat is held, and a start
  // beat at the head ends the discarded input. The flag is registered, so that
  // the commands and the drain reach the status register through a flop. An
  // early start that is rejected drops its input from the registered answer,
  // before its beat reaches the head, so that the flag rises in the same
  // cycle after the reject as for a start taken at the head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping <= 1'b0;
    end else begin
      dropping <= state == DROP && !idle && !early_wait && !early_answered
          && !(head_valid && head_start) || early_answered && !early_accept;
    end
  end
  assign abort_request = cmd.abort_frame || drain;
  assign start_allowed = cmd.enable && !drain;

  assign stage_ready = !pixel_valid || pixel_ready;

  // An abort in the padding or at the end marker is taken there, because the
  // drain can end before the padding does. A start beat that cut the frame is
  // then dropped as stray input.
  assign pad_abort = aborting || abort_request && (state == PAD || state == MARK);
  assign pad_cut = truncating || pad_abort;

  // An abort that comes before the first pixel has left the head finds the
  // frame's own start beat still there. The beat is dropped with the frame,
  // because in DROP it would start a second frame once the drain has ended.
  assign own_start_aborted = state == ACTIVE && abort_request && x == '0 && y == '0
      && head_valid && head.user;

  // A start beat inside a frame cuts it. The frame's own start beat is the
  // first pixel of row 0, so its tlast and the line length count like those of
  // any other pixel (a one-pixel first line is short).
  assign cut_beat = head.user && (x != '0 || y != '0);
  assign active_beat = state == ACTIVE && head_valid && stage_ready && !abort_request;
  assign line_beat = active_beat && !cut_beat && !overrun;

  // beat processing
  always_comb begin
    emit = 1'b0;
    emit_pixel = '0;
    head_pop = 1'b0;
    case (state)
      SEEK, DROP, TAIL: begin
        head_pop = head_valid && !head_start;
      end
      START: begin
        head_pop = head_valid && answer && (!answer_accept || start_aborted);
      end
      ACTIVE: begin
        if (own_start_aborted) begin
          head_pop = 1'b1;
        end else if (head_valid && stage_ready && !abort_request) begin
          if (cut_beat) begin
            head_pop = 1'b0;
          end else if (overrun) begin
            head_pop = 1'b1;
          end else begin
            head_pop = 1'b1;
            emit = 1'b1;
            emit_pixel.pixel = head_pixel;
            emit_pixel.first = head.user;
            emit_pixel.line_end = last_column;
            emit_pixel.frame_end = last_column && last_row;
          end
        end
      end
      PAD: begin
        if (stage_ready) begin
          emit = 1'b1;
          emit_pixel.pixel = pad_pixel;
          emit_pixel.line_end = last_column;
          emit_pixel.frame_end = last_column && (pad_cut || last_row);
          emit_pixel.truncated = last_column && pad_cut;
        end
      end
      MARK: begin
        if (stage_ready) begin
          emit = 1'b1;
          emit_pixel.frame_end = 1'b1;
          emit_pixel.truncated = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= SEEK;
      source_frame <= 1'b0;
      start_late   <= 1'b0;
      overrun      <= 1'b0;
      row_open     <= 1'b0;
      truncating   <= 1'b0;
      aborting     <= 1'b0;
      x            <= '0;
      y            <= '0;
      width        <= WIDTH_W'(1);
      height       <= HEIGHT_W'(1);
      input_12bit  <= 1'b1;
      pad_pixel    <= '0;
    end else begin
      start_late <= 1'b0;
      case (state)
        SEEK, DROP: begin
          if (head_valid && head_start) begin
            state      <= START;
            start_late <= !early_wait && !early_answered;
          end
        end

        FETCH: ;

        TAIL: begin
          if (head_valid && head_start) begin
            state      <= START;
            start_late <= !early_wait && !early_answered;
            overrun    <= 1'b0;
            row_open   <= 1'b0;
          end else if (head_pop) begin
            if (overrun) begin
              overrun <= !head.last;
            end else begin
              row_open <= !head.last;
            end
          end
          if (abort_request) begin
            state <= DROP;
          end
        end

        START: begin
          if (answer && answer_accept) begin
            state        <= start_aborted ? MARK : ACTIVE;
            source_frame <= 1'b0;
            width        <= early_answered ? early_width : cfg_front.width;
            height       <= early_answered ? early_height : cfg_front.height;
            input_12bit  <= early_answered ? early_12bit : cfg_front.input_12bit;
            x            <= '0;
            y            <= '0;
            overrun      <= 1'b0;
            truncating   <= start_aborted;
            aborting     <= start_aborted;
          end else if (answer) begin
            state <= DROP;
          end
        end

        ACTIVE: begin
          if (abort_request) begin
            aborting   <= 1'b1;
            truncating <= 1'b1;
            state      <= (x == '0) ? MARK : PAD;
          end else if (head_valid && stage_ready) begin
            if (cut_beat) begin
              truncating <= 1'b1;
              state      <= (x == '0) ? MARK : PAD;
            end else if (overrun) begin
              overrun <= !head.last;
            end else begin
              pad_pixel <= head_pixel;
              if (last_column) begin
                x       <= '0;
                y       <= y + HEIGHT_W'(1);
                overrun <= !head.last;
                if (last_row) begin
                  state    <= TAIL;
                  row_open <= 1'b0;
                end
              end else begin
                x <= x + WIDTH_W'(1);
                if (head.last) begin
                  state <= PAD;
                end
              end
            end
          end
        end

        PAD: begin
          if (abort_request) begin
            aborting   <= 1'b1;
            truncating <= 1'b1;
          end
          if (stage_ready) begin
            if (last_column) begin
              x <= '0;
              y <= y + HEIGHT_W'(1);
              if (pad_cut) begin
                state <= pad_abort ? DROP : START;
                start_late <= !pad_abort;
              end else if (last_row) begin
                state    <= TAIL;
                row_open <= 1'b0;
              end else begin
                state <= ACTIVE;
              end
            end else begin
              x <= x + WIDTH_W'(1);
            end
          end
        end

        MARK: begin
          if (abort_request) begin
            aborting <= 1'b1;
          end
          if (stage_ready) begin
            state <= pad_abort ? DROP : START;
            start_late <= !pad_abort;
          end
        end

        default: state <= SEEK;
      endcase

      // memory-source start and its answer
      if (memory_start || state == FETCH) begin
        if (source_answer && frame_accept) begin
          state        <= abort_request ? MARK : ACTIVE;
          source_frame <= 1'b1;
          width        <= cfg_front.width;
          height       <= cfg_front.height;
          input_12bit  <= cfg_front.input_12bit;
          x            <= '0;
          y            <= '0;
          overrun      <= 1'b0;
          truncating   <= abort_request;
          aborting     <= abort_request;
        end else if (source_answer) begin
          state <= DROP;
        end else begin
          state <= FETCH;
        end
      end
    end
  end

  // An aborted frame that sent no pixel still ends with its frame end event, but
  // its marker stays off the pixel port because pyr opens a frame only on a
  // first pixel.
  assign blank_marker = state == MARK && x == '0 && y == '0;

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid <= 1'b0;
      pixel       <= '0;
    end else if (stage_ready) begin
      pixel_valid <= emit && !blank_marker;
      if (emit) begin
        pixel <= emit_pixel;
      end
    end
  end

  // Every beat popped while an abort is in effect is counted as stray, in any
  // state. The state leaves TAIL only at the edge after the abort arrives, and
  // a start beat accepted in the write cycle can be at the head by then as a
  // plain beat.
  assign stray_pop = head_pop && !source_mode && (abort_request || state == SEEK
      || state == DROP || state == START || own_start_aborted);
  assign extra_row = state == TAIL && head_pop && !overrun && !row_open && !head.user
      && !abort_request;

  // frame and stream events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end     <= 1'b0;
      frame_outcome <= OUTCOME_NONE;
      frame_rows    <= '0;
      events        <= '0;
    end else begin
      frame_end <= frame_done;
      if (frame_done) begin
        frame_outcome <= pad_abort ? OUTCOME_ABORTED :
            emit_pixel.truncated ? OUTCOME_TRUNCATED : OUTCOME_COMPLETE;
        frame_rows <= emit_pixel.line_end ? y + HEIGHT_W'(1) : y;
      end
      events <= '0;
      events.short_line <= line_beat && head.last && !last_column;
      events.long_line <= line_beat && last_column && !head.last;
      events.truncated <= active_beat && cut_beat;
      events.extra_rows <= cmd.enable && extra_row;
      events.early_pixels <= cmd.enable && stray_pop;
    end
  end

  // stream backpressure per frame
  // A stall on a start beat belongs to the next frame and is not counted. The
  // port can run ahead of the line buffer's head, so the count of the older
  // frame is saved when the next start beat is accepted. One saved count makes
  // the figure exact while at most one later start beat waits in the buffer.
  assign frame_done = emit && emit_pixel.frame_end;
  assign frame_open = state == START || state == ACTIVE || state == PAD || state == MARK;
  assign port_start_fire = s_axis_tvalid && s_axis_tready && port_user;
  assign port_stall = s_axis_tvalid && !s_axis_tready && !s_axis_tuser;

  assign users_next = users_queued + LINE_COUNT_W'(port_start_fire)
      - LINE_COUNT_W'(head_pop && head.user && !source_mode);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_queued <= '0;
    end else begin
      users_queued <= users_next;
    end
  end

  // start beats buffered at an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_users <= '0;
    end else if (abort_request) begin
      stale_users <= users_next;
    end else if (head_pop && head.user && !source_mode && stale_users != '0) begin
      stale_users <= stale_users - LINE_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_running     <= '0;
      bp_saved       <= '0;
      bp_saved_valid <= 1'b0;
      bp_cycles      <= '0;
    end else begin
      if (idle) begin
        bp_saved_valid <= 1'b0;
      end
      if (state == START && answer && !(answer_accept && !start_aborted)) begin
        bp_saved_valid <= 1'b0;
      end
      if (frame_done) begin
        bp_cycles      <= source_frame ? '0 : bp_saved_valid ? bp_saved : bp_running;
        bp_saved_valid <= 1'b0;
      end
      if (port_start_fire) begin
        bp_running <= '0;
        if ((users_queued != '0 || frame_open && !frame_done) && (!bp_saved_valid || frame_done))
        begin
          bp_saved       <= bp_running;
          bp_saved_valid <= 1'b1;
        end
      end else if (port_stall && bp_running != '1) begin
        bp_running <= bp_running + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // an early start that is rejected drops its input from the answer on
  a_drop_from_early_reject :
  assert property (@(posedge clk) disable iff (!rst_n) early_answered && !early_accept |=> dropping);

  // stream port closed in reset
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("tready high in reset");

  assert property (@(posedge clk) !port_enable |-> !s_axis_tready)
  else $error("tready high while the port is closed");

  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_valid && !pixel_ready |=> pixel_valid && $stable(
      pixel
  ))
  else $error("pixel dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !frame_start)
  else $error("frame start longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(start_early && start_late))
  else $error("two frame starts in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) early_wait || early_answered |-> !start_late)
  else $error("frame start repeated for a started beat");

  assert property (@(posedge clk) disable iff (!rst_n) start_abort_held |-> early_wait || early_answered || state == START)
  else $error("abort kept without an early start");

  assert property (@(posedge clk) disable iff (!rst_n)
      state == START && answer && answer_accept && start_aborted |=> state == MARK && aborting)
  else $error("frame accepted before an abort not aborted");

  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACTIVE && !source_frame && x == '0 && y == '0 |-> head_valid && head.user)
  else $error("start beat gone from the head before the first pixel");

  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACTIVE && !source_frame && abort_request && x == '0 && y == '0 |-> head_pop)
  else $error("start beat of an aborted frame left at the head");

  assert property (@(posedge clk) disable iff (!rst_n) port_start_fire |-> !abort_request)
  else $error("start beat taken from the port during an abort");

  assert property (@(posedge clk) disable iff (!rst_n) !(frame_accept && frame_reject))
  else $error("frame accepted and rejected at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_accept || frame_reject) |-> state == START && !early_answered && !start_late
      || early_wait || state == FETCH)
  else $error("frame answer without a frame start");

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> !(frame_accept || frame_reject) ##1 (frame_accept || frame_reject))
  else $error("frame start not answered in the cycle after its request");

  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_valid && pixel.line_end |-> !pixel.first || width == WIDTH_W'(1))
  else $error("line end on a first pixel of a wide frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_valid && pixel.frame_end && !pixel.line_end |-> pixel.truncated)
  else $error("end marker without truncation");

  assert property (@(posedge clk) disable iff (!rst_n) x < width)
  else $error("column beyond the frame width");

  assert property (@(posedge clk) disable iff (!rst_n) state == ACTIVE || state == PAD |-> y < height)
  else $error("row beyond the frame height");

  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("line buffer popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) source_mode |-> !s_axis_tready)
  else $error("tready high in memory-source mode");

  assert property (@(posedge clk) disable iff (!rst_n) !source_mode |-> !source_valid)
  else $error("source pixel while the stream is selected");

  assert property (@(posedge clk) disable iff (!rst_n) memory_start |-> !drain && !pending)
  else $error("memory-source start during a drain or with a frame pending");

  assert property (@(posedge clk) disable iff (!rst_n) state == FETCH |-> !source_busy)
  else $error("source reads running before the start is answered");

  assert property (@(posedge clk) disable iff (!rst_n)
      source_mode && state == ACTIVE && head_valid && head.user |-> x == '0 && y == '0)
  else $error("start beat inside a memory-source frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(users_queued) <= 32'(line_count) + 32'(head_valid))
  else $error("more start beats counted than buffered");

  assert property (@(posedge clk) disable iff (!rst_n) stale_users <= users_queued)
  else $error("more stale start beats than buffered ones");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_start && !early_wait && !early_answered |-> stale_users == '0)
  else $error("start beat accepted before an abort taken as a start");

  assert property (@(posedge clk) disable iff (!rst_n) cmd.abort_frame |-> !start_early)
  else $error("frame start taken in the abort cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.abort_write |-> !start_early && !memory_start)
  else $error("frame start taken in the cycle of an abort write");

  assert property (@(posedge clk) disable iff (!rst_n)
      (state == START && answer && answer_accept || state == FETCH && source_answer
      && frame_accept) && abort_request |=> state == MARK && aborting)
  else $error("accepted frame aborted before its first pixel without a frame end");

  assert property (@(posedge clk) disable iff (!rst_n)
      line_beat && head.last && !last_column |=> state == PAD && events.short_line)
  else $error("short line not padded or not counted");

  assert property (@(posedge clk) disable iff (!rst_n)
      active_beat && cut_beat |=> truncating && (state == PAD || state == MARK))
  else $error("cut frame not truncated");

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && truncating && !aborting |-> emit_pixel.truncated)
  else $error("cut frame ended without its truncation");

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end && frame_outcome == OUTCOME_COMPLETE |-> frame_rows == height)
  else $error("complete frame short of its rows");

  // beats popped during an abort
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_request |=> !events.extra_rows && !events.short_line && !events.long_line
      && !events.truncated)
  else $error("extra row or line event counted during an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.enable && abort_request && head_pop && !source_mode |=> events.early_pixels)
  else $error("beat popped during an abort not counted as stray");

  assert property (@(posedge clk) disable iff (!rst_n)
      abort_request && head_pop |-> state != ACTIVE || own_start_aborted)
  else $error("frame pixel taken from the head during an abort");

  // an abort while a frame holds the front end ends that frame aborted
  logic check_abort_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_abort_held <= 1'b0;
    end else if (frame_end) begin
      check_abort_held <= 1'b0;
    end else if ((state == ACTIVE || state == PAD || state == MARK) && abort_request && !frame_done)
    begin
      check_abort_held <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end && check_abort_held |-> frame_outcome == OUTCOME_ABORTED)
  else $error("frame ended without its abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      blank_marker && stage_ready |=> frame_end && frame_outcome == OUTCOME_ABORTED && !pixel_valid)
  else $error("aborted frame without pixels ended wrongly");
`endif

endmodule
