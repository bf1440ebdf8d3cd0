module dof_sched
  import dof_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // only the geometry, window and iteration fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // only ENABLE is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_cmd_t                          cmd,
    input  dof_cfg_t                          cfg_front,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              start_request,
    input  logic                              start_accept,
    input  logic                              start_reject,
    output logic                              front_busy,
    output dof_frame_t                        front_tag,
    output logic            [FRAME_CNT_W-1:0] next_frame,
    output logic                              ref_valid,
    input  logic                              front_valid,
    output logic                              front_ready,
    input  dof_front_t                        front,
    input  logic                              front_rows_valid,
    input  logic            [   HEIGHT_W-1:0] front_rows,
    input  dof_outcome_e                      front_outcome,
    input  logic                              frame_abort,
    output logic                              frame_drop,
    output logic                              report_valid,
    output dof_outcome_e                      report_outcome,
    output logic            [FRAME_CNT_W-1:0] report_frame,
    output logic                              report_prior,
    output logic                              prior_valid,
    output logic                              back_start,
    output logic                              back_end,
    output logic                              back_aborted,
    output logic                              back_flushed,
    output logic                              back_written,
    output logic                              back_busy,
    output logic                              back_pending,
    output dof_frame_t                        back_frame,
    output logic            [   HEIGHT_W-1:0] back_rows,
    input  dof_ring_ptr_t                     i_write_ptr,
    input  dof_ring_ptr_t                     i_saved_ptr,
    input  dof_ring_ptr_t                     j_resident_ptr,
    output dof_ring_ptr_t                     i_release_ptr,
    output dof_ring_ptr_t                     grad_release_ptr,
    output dof_ring_ptr_t                     j_release_ptr,
    output logic                              fill_allowed,
    output logic                              band_frame_valid,
    input  logic                              band_frame_ready,
    output dof_front_t                        band_frame,
    output logic                              prior_start,
    output logic                              prior_buffer,
    output logic                              prior_release,
    input  logic                              prior_beat_valid,
    input  dof_prior_beat_t                   prior_beat,
    output logic                              group_valid,
    input  logic                              group_ready,
    output dof_group_t                        group,
    input  logic            [ (1<<CTX_W)-1:0] context_ready,
    output logic                              issue_valid,
    output logic                              issue_first,
    output dof_issue_t                        issue,
    input  logic                              update_valid,
    input  dof_update_t                       update,
    output logic                              result_valid,
    output dof_result_t                       result,
    output logic                              prior_result_valid,
    output dof_result_t                       prior_result,
    input  logic                              flow_credit,
    input  logic                              prior_credit,
    input  logic                              flow_row_done,
    input  logic                              prior_row_done,
    input  logic                              stats_done,
    output logic            [           23:0] line_cycles
);

  // Warp latency counts from the last cycle of a slot and solve latency from
  // the mismatch. The issue register and the context write add one cycle each.
  localparam int unsigned WARP_LATENCY = 21;
  localparam int unsigned SOLVE_B_LATENCY = 12;
  localparam int unsigned SCHED_STAGES = 2;
  localparam int unsigned LOOP_CYCLES = WARP_LATENCY + SOLVE_B_LATENCY + SCHED_STAGES - 1;

  localparam int unsigned TABLE_ROWS = SLOT_MAX * WARP_ROWS + 1;
  localparam int unsigned GRAD_SLOT_W = $clog2(GRAD_ROWS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_MAX + 1);
  localparam int unsigned LOOP_SLOTS_W = 6;
  localparam int unsigned CONFIG_WAIT = 2;
  localparam int unsigned MOD_STEPS = RING_W;
  localparam int unsigned STEP_W = $clog2(MOD_STEPS + 1);

  localparam int unsigned WINDOW_SELECTS = 4;

  typedef logic [WINDOW_SELECTS-1:0][SLOT_COUNT_W-1:0] slot_table_t;
  typedef logic [WINDOW_SELECTS-1:0][LOOP_SLOTS_W-1:0] loop_table_t;

  // slot length, loop slots and pass length per window select, fixed at elaboration
  function automatic slot_table_t slot_table();
    slot_table_t table_out;
    for (int unsigned select = 0; select < WINDOW_SELECTS; select++) begin
      table_out[select] = SLOT_COUNT_W'(slot_cycles(2'(select)));
    end
    return table_out;
  endfunction

  function automatic loop_table_t loop_table();
    loop_table_t table_out;
    for (int unsigned select = 0; select < WINDOW_SELECTS; select++) begin
      int unsigned cycles;
      cycles = slot_cycles(2'(select));
      table_out[select] = LOOP_SLOTS_W'((cycles + LOOP_CYCLES + cycles - 1) / cycles);
    end
    return table_out;
  endfunction

  // pass length P of every pass but a group's last, at least a full group
  function automatic loop_table_t pass_table();
    loop_table_t loops;
    loop_table_t table_out;
    loops = loop_table();
    for (int unsigned select = 0; select < WINDOW_SELECTS; select++) begin
      table_out[select] = (loops[select] > LOOP_SLOTS_W'(GROUP_PIX)) ? loops[select] :
          LOOP_SLOTS_W'(GROUP_PIX);
    end
    return table_out;
  endfunction

  localparam slot_table_t SLOT_LENGTHS = slot_table();
  localparam loop_table_t LOOP_SLOTS = loop_table();
  localparam loop_table_t PASS_SLOTS = pass_table();

  // back frame and one pending frame, each with a flag for its final row count
  // and one for a cut reported by the front end
  dof_front_t                     head;
  dof_front_t                     tail;
  logic                           head_final;
  logic                           tail_final;
  logic                           head_cut;
  logic                           tail_cut;
  logic                           head_prior;
  logic                           tail_prior;
  logic                           front_cut;
  logic         [            1:0] queued;
  dof_outcome_e                   back_outcome;
  logic                           push;
  logic                           pop;
  logic                           pending;
  logic                           drop_newest;
  logic                           drop_now;
  logic         [FRAME_CNT_W-1:0] newest_frame;
  logic                           newest_final;
  logic                           newest_prior;
  dof_front_t                     entry;
  dof_front_t                     next_head;
  dof_front_t                     next_tail;
  logic                           next_head_final;
  logic                           next_tail_final;
  logic                           next_head_cut;
  logic                           next_tail_cut;
  logic                           next_head_prior;
  logic                           next_tail_prior;
  logic         [            1:0] next_queued;

  typedef enum logic [2:0] {
    BACK_IDLE,
    BACK_CONFIG,
    BACK_SETUP,
    BACK_RUN,
    BACK_ABORT,
    BACK_END
  } back_state_e;

  back_state_e state;

  // the back frame's last flow row was written by the time an abort came
  logic committed;
  logic written_now;

  // nothing is taken while in reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // tag of the frame on the front end
  logic                front_prior;
  logic                back_prior;
  logic [HEIGHT_W-1:0] prior_rows;

  dof_sched_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cmd.enable),
      .start_accept (start_accept),
      .start_reject (start_reject),
      .cfg_front    (cfg_front),
      .front_end    (front_rows_valid),
      .front_outcome(front_outcome),
      .drop         (drop_now),
      .abort        (frame_abort),
      .front_busy   (front_busy),
      .front_tag    (front_tag),
      .next_frame   (next_frame),
      .ref_valid    (ref_valid),
      .front_prior  (front_prior),
      .prior_valid  (prior_valid)
  );

  // A frame stays pending until back_start, when csr copies its configuration
  // into the back copy. A start accepted before that drops it, so the front
  // copy that csr takes is always the configuration of the frame taken.
  assign pop = state == BACK_END;
  assign pending = queued == 2'd2 || queued == 2'd1 && state == BACK_IDLE;
  assign newest_frame = (queued == 2'd2) ? tail.frame.frame : head.frame.frame;
  assign newest_final = (queued == 2'd2) ? tail_final : head_final;
  assign newest_prior = (queued == 2'd2) ? tail_prior : head_prior;
  assign drop_now = start_accept && pending && !frame_abort;
  assign front_ready = running && queued != 2'd2;
  assign push = front_valid && front_ready;
  assign drop_newest = drop_now || frame_abort && queued == 2'd2;

  // The back end takes no frame in the cycle of a start request, because the
  // drop is decided at the answer one cycle later and a frame pending at the
  // start must still be pending there.
  logic take_held;

  assign take_held = start_request || drop_now;

  // a frame that reaches the queue during an abort is aborted at once
  logic abort_push;
  assign abort_push = push && frame_abort;

  // The queue drops a frame in the cycle of its accept, and the band and the
  // record see the drop one cycle later, from registers, so that no path runs
  // from start_accept or frame_abort to them. A drop whose record meets a
  // frame end is recorded one cycle later again, after the older frame.
  // Starts are at least three cycles apart, so one drop is held at most.
  logic                   drop_held;
  logic [FRAME_CNT_W-1:0] drop_held_frame;
  logic                   drop_held_prior;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_drop      <= 1'b0;
      drop_held       <= 1'b0;
      drop_held_frame <= '0;
      drop_held_prior <= 1'b0;
    end else begin
      frame_drop <= drop_now;
      drop_held  <= drop_now || drop_held && back_end;
      if (drop_now) begin
        drop_held_frame <= newest_frame;
        drop_held_prior <= newest_prior;
      end
    end
  end

  // A pending frame dropped before its front end finished still reports its
  // row count later. That report is skipped so that it cannot land on the
  // next frame.
  logic skip_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_rows <= 1'b0;
    end else if (abort_push || drop_newest && !newest_final && !(front_rows_valid && !skip_rows)) begin
      skip_rows <= 1'b1;
    end else if (front_rows_valid) begin
      skip_rows <= 1'b0;
    end
  end

  // A frame aborted on the front end before its first pixel reached the
  // pyramid never enters the queue. Its row count is not applied to a queued
  // frame, and it is recorded like a frame that an abort took off the queue.
  logic front_queued;
  logic rows_queued;
  logic front_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_queued <= 1'b0;
    end else if (start_accept) begin
      front_queued <= 1'b0;
    end else if (push) begin
      front_queued <= 1'b1;
    end
  end

  assign rows_queued = front_rows_valid && !skip_rows && (front_queued || push);
  assign front_lost  = front_rows_valid && !skip_rows && !front_queued && !push;

  // A frame taken off the queue by an abort is recorded as aborted once the
  // aborted head ahead of it has ended, so that records stay in frame order.
  localparam int unsigned ABORT_RECORDS = 2;

  logic                     abort_tail;
  logic                     abort_release;
  logic                     head_ahead;
  logic                     abort_after_head;
  logic [  FRAME_CNT_W-1:0] abort_age_next;
  logic [              1:0] abort_count;
  logic [              1:0] abort_count_next;
  logic [  FRAME_CNT_W-1:0] abort_frames      [ABORT_RECORDS];
  logic [  FRAME_CNT_W-1:0] abort_frames_next [ABORT_RECORDS];
  logic [ABORT_RECORDS-1:0] abort_priors;
  logic [ABORT_RECORDS-1:0] abort_priors_next;

  assign abort_tail = drop_newest && !drop_now;
  // A record made at an abort is seen one cycle later, when its head is
  // already in BACK_ABORT or committed, so the abort itself is not needed here.
  assign head_ahead = queued != '0 && (state == BACK_ABORT || committed) && abort_after_head;
  assign abort_release = abort_count != '0 && !back_end && !drop_held && !head_ahead;

  always_comb begin
    abort_count_next  = abort_count;
    abort_frames_next = abort_frames;
    abort_priors_next = abort_priors;
    if (abort_release) begin
      abort_frames_next[0] = abort_frames[1];
      abort_priors_next[0] = abort_priors[1];
      abort_count_next     = abort_count - 1'b1;
    end
    if (abort_tail) begin
      abort_frames_next[1'(abort_count_next)] = newest_frame;
      abort_priors_next[1'(abort_count_next)] = newest_prior;
      abort_count_next                        = abort_count_next + 1'b1;
    end else if (abort_push) begin
      abort_frames_next[1'(abort_count_next)] = front.frame.frame;
      abort_priors_next[1'(abort_count_next)] = front_prior;
      abort_count_next                        = abort_count_next + 1'b1;
    end else if (front_lost) begin
      abort_frames_next[1'(abort_count_next)] = front_tag.frame;
      abort_priors_next[1'(abort_count_next)] = front_prior;
      abort_count_next                        = abort_count_next + 1'b1;
    end
  end

  // The order of the first record against the head is taken from their next
  // values and registered, which keeps the subtraction off the path to
  // report_valid.
  assign abort_age_next = abort_frames_next[0] - next_head.frame.frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_count      <= '0;
      abort_frames     <= '{default: '0};
      abort_priors     <= '0;
      abort_after_head <= 1'b0;
    end else begin
      abort_count      <= abort_count_next;
      abort_frames     <= abort_frames_next;
      abort_priors     <= abort_priors_next;
      abort_after_head <= !abort_age_next[FRAME_CNT_W-1] && abort_age_next != '0;
    end
  end

  always_comb begin
    if (back_end) begin
      report_outcome = back_outcome;
      report_frame   = head.frame.frame;
      report_prior   = head_prior;
    end else if (drop_held) begin
      report_outcome = OUTCOME_DROPPED;
      report_frame   = drop_held_frame;
      report_prior   = drop_held_prior;
    end else begin
      report_outcome = OUTCOME_ABORTED;
      report_frame   = abort_frames[0];
      report_prior   = abort_priors[0];
    end
  end

  assign report_valid = back_end || drop_held || abort_release;

  always_comb begin
    entry = front;
    if (rows_queued) begin
      entry.rows = front_rows;
    end
  end

  always_comb begin
    next_head       = head;
    next_tail       = tail;
    next_head_final = head_final;
    next_tail_final = tail_final;
    next_head_cut   = head_cut;
    next_tail_cut   = tail_cut;
    next_head_prior = head_prior;
    next_tail_prior = tail_prior;
    next_queued     = queued;

    // final row count of the newest frame
    if (rows_queued && !push) begin
      if (queued == 2'd2) begin
        next_tail.rows  = front_rows;
        next_tail_final = 1'b1;
        next_tail_cut   = front_cut;
      end else begin
        next_head.rows  = front_rows;
        next_head_final = 1'b1;
        next_head_cut   = front_cut;
      end
    end

    if (drop_newest) begin
      next_queued = queued - 1'b1;
    end

    if (pop) begin
      next_head       = next_tail;
      next_head_final = next_tail_final;
      next_head_cut   = next_tail_cut;
      next_head_prior = next_tail_prior;
      next_queued     = next_queued - 1'b1;
    end

    if (push && !frame_abort) begin
      if (next_queued == '0) begin
        next_head       = entry;
        next_head_final = rows_queued;
        next_head_cut   = rows_queued && front_cut;
        next_head_prior = front_prior;
      end else begin
        next_tail       = entry;
        next_tail_final = rows_queued;
        next_tail_cut   = rows_queued && front_cut;
        next_tail_prior = front_prior;
      end
      next_queued = next_queued + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      head_final <= 1'b0;
      tail_final <= 1'b0;
      head_cut   <= 1'b0;
      tail_cut   <= 1'b0;
      head_prior <= 1'b0;
      tail_prior <= 1'b0;
      queued     <= '0;
    end else begin
      head       <= next_head;
      tail       <= next_tail;
      head_final <= next_head_final;
      tail_final <= next_tail_final;
      head_cut   <= next_head_cut;
      tail_cut   <= next_tail_cut;
      head_prior <= next_head_prior;
      tail_prior <= next_tail_prior;
      queued     <= next_queued;
    end
  end

  // Frames go to the band in front order, as they start. A frame still on
  // offer when it is dropped or aborted is withdrawn after that cycle, and
  // the band drops it there without taking it, so that its ready need not
  // follow the drop or the abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_frame_valid <= 1'b0;
      band_frame       <= '0;
    end else if (push && !frame_abort) begin
      band_frame_valid <= 1'b1;
      band_frame       <= front;
    end else if (band_frame_ready || frame_drop || frame_abort) begin
      band_frame_valid <= 1'b0;
    end
  end

  // back frame sequence
  logic [         1:0] wait_count;
  logic [  STEP_W-1:0] mod_step;
  logic                frame_start;
  logic                rate_start;
  logic                frame_done;
  logic                busy;
  logic                flush;
  logic [HEIGHT_W-1:0] flow_rows;
  logic [HEIGHT_W-1:0] prior_written_rows;
  logic                prior_enable;
  logic                prior_written;
  logic [ LEVEL_W-1:0] coarsest;
  logic [HEIGHT_W-1:0] prior_height;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= BACK_IDLE;
      wait_count   <= '0;
      mod_step     <= '0;
      back_start   <= 1'b0;
      back_aborted <= 1'b0;
      frame_start  <= 1'b0;
      rate_start   <= 1'b0;
    end else begin
      back_start  <= 1'b0;
      frame_start <= 1'b0;
      rate_start  <= 1'b0;
      case (state)
        BACK_IDLE: begin
          if (queued != '0 && frame_abort) begin
            state        <= BACK_ABORT;
            back_aborted <= 1'b1;
          end else if (queued != '0 && !take_held) begin
            state        <= BACK_CONFIG;
            back_start   <= 1'b1;
            back_aborted <= 1'b0;
            wait_count   <= 2'(CONFIG_WAIT);
          end
        end
        BACK_CONFIG: begin
          if (frame_abort) begin
            state        <= BACK_ABORT;
            back_aborted <= 1'b1;
          end else if (wait_count != '0) begin
            wait_count <= wait_count - 1'b1;
          end else begin
            state      <= BACK_SETUP;
            mod_step   <= '0;
            rate_start <= 1'b1;
          end
        end
        BACK_SETUP: begin
          mod_step <= mod_step + 1'b1;
          if (frame_abort) begin
            state        <= BACK_ABORT;
            back_aborted <= 1'b1;
          end else if (mod_step == STEP_W'(MOD_STEPS)) begin
            state       <= BACK_RUN;
            frame_start <= 1'b1;
          end
        end
        BACK_RUN: begin
          if (frame_abort && !written_now) begin
            state        <= BACK_ABORT;
            back_aborted <= 1'b1;
          end else if (frame_done && !busy && head_final && !frame_start
              && flow_rows == head.rows && prior_written && stats_done) begin
            state <= BACK_END;
          end
        end
        BACK_ABORT: begin
          if (!busy && head_final) begin
            state <= BACK_END;
          end
        end
        BACK_END: begin
          state <= BACK_IDLE;
        end
        default: state <= BACK_IDLE;
      endcase
    end
  end

  // the frame ends once the write responses of its last flow row are back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_rows <= '0;
    end else if (back_start) begin
      flow_rows <= '0;
    end else if (flow_row_done) begin
      flow_rows <= flow_rows + 1'b1;
    end
  end

  // and, with prior_enable set, once those of every prior map row are back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_written_rows <= '0;
    end else if (back_start) begin
      prior_written_rows <= '0;
    end else if (prior_row_done) begin
      prior_written_rows <= prior_written_rows + 1'b1;
    end
  end

  assign prior_written = !prior_enable || prior_written_rows == prior_height;

  // An abort that reaches the back end in or after the cycle of the frame's
  // last flow row write response leaves the frame to end complete. Its band
  // entry is still dropped at the abort, and its statistics are kept. The
  // prior map rows count among the flow writes here. Post takes the flag one
  // cycle late, from a register, and keeps its statistics through the first
  // cycle of an abort to match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_written <= 1'b0;
    end else begin
      back_written <= written_now;
    end
  end

  assign written_now = state == BACK_RUN && head_final
      && (flow_rows == head.rows || flow_row_done && flow_rows + 1'b1 == head.rows)
      && (prior_written || prior_row_done && prior_written_rows + 1'b1 == prior_height);
  assign back_flushed = back_aborted || committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= 1'b0;
    end else if (state == BACK_END) begin
      committed <= 1'b0;
    end else if (frame_abort && written_now) begin
      committed <= 1'b1;
    end
  end

  // A head aborted before it ran has no rows in flight, credits or release
  // offsets of its own, so it leaves them to the next frame.
  logic launched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched <= 1'b0;
    end else if (frame_start) begin
      launched <= 1'b1;
    end else if (back_end) begin
      launched <= 1'b0;
    end
  end

  logic release_running;
  logic release_end;

  assign release_running = state == BACK_RUN || (state == BACK_ABORT || state == BACK_END) && launched;
  assign release_end = state == BACK_END && launched;

  assign flush = state == BACK_ABORT || (state == BACK_RUN && frame_abort && !written_now);
  assign back_busy = state != BACK_IDLE;

  // back_end is taken while the frame is still at the head of the queue
  assign back_end = state == BACK_END;
  assign back_pending = queued == 2'd2 || (queued == 2'd1 && state == BACK_IDLE);

  // A cut in the last pixel of the last row leaves every row in place, so the
  // truncation is taken from the front end's outcome rather than the row count.
  assign front_cut = front_outcome == OUTCOME_TRUNCATED;

  // Outcome reported with back_end, registered in the cycle before it, so
  // that the record does not follow cfg. Every term is settled by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_outcome <= OUTCOME_NONE;
    end else if (back_aborted) begin
      back_outcome <= OUTCOME_ABORTED;
    end else if (head_cut || head.rows != cfg.height) begin
      back_outcome <= OUTCOME_TRUNCATED;
    end else if (!head.frame.reference_ok) begin
      back_outcome <= OUTCOME_NO_REFERENCE;
    end else begin
      back_outcome <= OUTCOME_COMPLETE;
    end
  end
  assign back_frame = head.frame;

  // geometry of the back frame
  logic          [    LEVELS_W-1:0]               levels;
  logic          [             2:0]               half;
  logic          [SLOT_COUNT_W-1:0]               slot_count;
  logic          [LOOP_SLOTS_W-1:0]               loop_slots;
  logic          [LOOP_SLOTS_W-1:0]               pass_slots;
  logic          [      ITER_W-1:0]               iterations;
  logic          [    HEIGHT_W-1:0]               height;
  logic          [  MAX_LEVELS-1:0][ WIDTH_W-1:0] level_widths;
  logic          [  MAX_LEVELS-1:0][HEIGHT_W-1:0] level_heights;
  dof_ring_ptr_t                                  i_base;
  dof_ring_ptr_t                                  j_base;
  logic          [  MAX_LEVELS-1:0][  SLOT_W-1:0] i_base_slot;
  logic          [  MAX_LEVELS-1:0][    RING_W:0] remainder;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      levels       <= LEVELS_W'(1);
      half         <= 3'd2;
      slot_count   <= SLOT_COUNT_W'(2);
      loop_slots   <= '0;
      pass_slots   <= '0;
      iterations   <= ITER_W'(1);
      level_widths <= '0;
      i_base       <= '0;
      prior_enable <= 1'b0;
    end else if (state == BACK_CONFIG && wait_count == '0) begin
      levels       <= cfg.levels;
      prior_enable <= cfg.prior_enable;
      half         <= 3'(window_size(cfg.window_sel) >> 1);
      slot_count   <= SLOT_LENGTHS[cfg.window_sel];
      loop_slots   <= LOOP_SLOTS[cfg.window_sel];
      pass_slots   <= PASS_SLOTS[cfg.window_sel];
      iterations   <= cfg.iterations;
      i_base       <= head.base;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        level_widths[level] <= WIDTH_W'(level_size(32'(cfg.width), level));
      end
    end
  end

  // level heights follow the final row count of a truncated frame
  assign height       = head.rows;
  assign back_rows    = height;
  assign coarsest     = LEVEL_W'(levels - 1'b1);
  assign prior_height = level_heights[coarsest];

  // The band reads the map of the frame before, from the other buffer, once
  // the back end has taken a frame that uses it.
  logic prior_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_due    <= 1'b0;
      prior_buffer <= 1'b0;
    end else begin
      prior_due <= back_start && head_prior && !frame_abort;
      if (back_start) begin
        prior_buffer <= !head.frame.buffer;
      end
    end
  end

  // a start in the first cycle of an abort is dropped by the band's flush
  assign prior_start = prior_due;
  assign back_prior  = head_prior;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_heights <= '0;
    end else begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        level_heights[level] <= HEIGHT_W'(level_size(32'(height), level));
      end
    end
  end

  // Ring slots are carried beside the counters: the slot of the last base plus
  // the rows since, reduced by restoring subtraction. The counters wrap at
  // 2^RING_W, which no ring depth divides, so the base modulo the depth would
  // move the slots after the wrap.
  dof_ring_ptr_t                              last_base;
  logic          [MAX_LEVELS-1:0][SLOT_W-1:0] last_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder   <= '0;
      i_base_slot <= '0;
      last_base   <= '0;
      last_slot   <= '0;
    end else if (state == BACK_CONFIG) begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        remainder[level] <= (RING_W + 1)'(last_slot[level])
            + (RING_W + 1)'(RING_W'(head.base[level] - last_base[level]));
      end
    end else if (state == BACK_SETUP && mod_step < STEP_W'(MOD_STEPS)) begin
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        logic [RING_W+SLOT_W-1:0] divisor;
        divisor = (RING_W + SLOT_W)'(i_rows(level)) << (STEP_W'(MOD_STEPS - 1) - mod_step);
        if ((RING_W + SLOT_W)'(remainder[level]) >= divisor) begin
          remainder[level] <= remainder[level] - (RING_W + 1)'(divisor);
        end
      end
    end else if (state == BACK_SETUP) begin
      last_base <= head.base;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        i_base_slot[level] <= SLOT_W'(remainder[level]);
        last_slot[level]   <= SLOT_W'(remainder[level]);
      end
    end
  end

  // search rows share the ring counters of the frame
  assign j_base = i_base;

  // units of the wavefront
  logic                                          row_valid;
  logic                                          row_ready;
  logic       [    LEVEL_W-1:0]                  row_level;
  logic       [        Y_W-1:0]                  row_index;
  logic       [ MAX_LEVELS-1:0][   HEIGHT_W-1:0] done_rows;
  logic       [ MAX_LEVELS-1:0]                  row_done;
  logic       [ MAX_LEVELS-1:0]                  coarse_row_done;
  logic                                          level0_row_done;
  logic                                          generated_valid;
  dof_group_t                                    generated;
  logic       [ TABLE_ROWS-1:0][     SLOT_W-1:0] table_i_slot;
  logic       [ TABLE_ROWS-1:0][GRAD_SLOT_W-1:0] table_grad_slot;
  logic                                          next_free;
  logic                                          queue_short;
  logic                                          group_accept;
  logic                                          prepare_valid;
  logic       [            1:0]                  prepare_buffer;
  dof_group_t                                    prepare_group;
  logic                                          prepare_ready;
  logic       [            3:0]                  guess_ready;
  logic       [            1:0]                  guess_buffer;
  logic       [GROUP_IDX_W-1:0]                  guess_index;
  dof_flow_t                                     guess_flow;
  logic                                          coarse_valid;
  logic       [    LEVEL_W-1:0]                  coarse_level;
  logic       [            1:0]                  coarse_row_mod;
  logic       [        X_W-1:0]                  coarse_x;
  logic                                          coarse_row_last;
  dof_flow_t                                     coarse_flow;

  assign row_done = coarse_row_done | MAX_LEVELS'(level0_row_done);

  // flow row buffers, taken as the first group of a level-0 row starts
  localparam int unsigned BUFFER_W = $clog2(POST_ROW_BUFFERS + 1);

  logic [BUFFER_W-1:0] row_buffers;
  logic [HEIGHT_W-1:0] started_rows;
  logic                buffer_take;
  logic                buffer_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_buffers  <= BUFFER_W'(POST_ROW_BUFFERS);
      started_rows <= '0;
    end else begin
      logic [BUFFER_W-1:0] returned;
      returned = (state == BACK_END && back_aborted && launched) ?
          BUFFER_W'(started_rows - done_rows[0]) : '0;
      row_buffers <= row_buffers + returned + BUFFER_W'(flow_credit) - BUFFER_W'(buffer_take);
      if (frame_start) begin
        started_rows <= '0;
      end else if (buffer_take) begin
        started_rows <= started_rows + 1'b1;
      end
    end
  end

  assign buffer_free = row_buffers != '0;

  dof_sched_ready u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (frame_start),
      .hold          (state != BACK_RUN || flush),
      .credit_restore(state == BACK_END && back_aborted && launched),
      .prior_enable  (prior_enable),
      .prior_use     (back_prior),
      .prior_rows    (prior_rows),
      .prior_credit  (prior_credit),
      .prior_row_sent(prior_result_valid && prior_result.line_end),
      .levels        (levels),
      .half          (half),
      .level_heights (level_heights),
      .i_base        (i_base),
      .j_base        (j_base),
      .i_write_ptr   (i_write_ptr),
      .j_resident_ptr(j_resident_ptr),
      .row_done      (row_done),
      .flow_credit   (flow_credit),
      .early_allowed (queue_short),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row_level     (row_level),
      .row_index     (row_index),
      .done_rows     (done_rows),
      .frame_done    (frame_done)
  );

  dof_sched_group u_group (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .flush          (flush),
      .half           (half),
      .level_widths   (level_widths),
      .level_heights  (level_heights),
      .i_base         (i_base),
      .i_base_slot    (i_base_slot),
      .frame          (head.frame),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_level      (row_level),
      .row_index      (row_index),
      .group_valid    (generated_valid),
      .group_ready    (group_accept),
      .group          (generated),
      .group_i_slot   (table_i_slot),
      .group_grad_slot(table_grad_slot)
  );

  // a group is announced to grad once the issue side has room for it, up to
  // three groups ahead of the one issuing
  assign group_valid  = generated_valid && next_free;
  assign group_accept = group_valid && group_ready && !flush;

  // A frame cut can lower the level heights while a group waits for grad, so
  // a waiting group keeps the height it was announced with. Its rows were
  // granted below the rows received, so the cut never reaches its window.
  logic                waiting;
  logic [HEIGHT_W-1:0] waiting_height;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting        <= 1'b0;
      waiting_height <= '0;
    end else begin
      waiting        <= group_valid && !group_ready && !flush;
      waiting_height <= group.height;
    end
  end

  always_comb begin
    group        = generated;
    group.height = waiting ? waiting_height : level_heights[generated.level];
    group.i_slot = table_i_slot[half];
  end

  dof_sched_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_start       (frame_start),
      .flush             (flush),
      .abort             (frame_abort),
      .slot_length       (slot_count),
      .loop_slots        (loop_slots),
      .pass_slots        (pass_slots),
      .iterations        (iterations),
      .level_widths      (level_widths),
      .height            (height),
      .prior_enable      (prior_enable),
      .prior_level       (coarsest),
      .prior_height      (prior_height),
      .group_accept      (group_accept),
      .group_in          (generated),
      .group_i_slot      (table_i_slot),
      .group_grad_slot   (table_grad_slot),
      .next_free         (next_free),
      .queue_short       (queue_short),
      .prepare_valid     (prepare_valid),
      .prepare_buffer    (prepare_buffer),
      .prepare_group     (prepare_group),
      .prepare_ready     (prepare_ready),
      .coarsest          (coarsest),
      .level_heights     (level_heights),
      .done_rows         (done_rows),
      .guess_ready       (guess_ready),
      .guess_buffer      (guess_buffer),
      .guess_index       (guess_index),
      .guess_flow        (guess_flow),
      .context_ready     (context_ready),
      .buffer_free       (buffer_free),
      .buffer_take       (buffer_take),
      .issue_valid       (issue_valid),
      .issue_first       (issue_first),
      .issue             (issue),
      .update_valid      (update_valid),
      .update            (update),
      .result_valid      (result_valid),
      .result            (result),
      .prior_result_valid(prior_result_valid),
      .prior_result      (prior_result),
      .coarse_valid      (coarse_valid),
      .coarse_level      (coarse_level),
      .coarse_row_mod    (coarse_row_mod),
      .coarse_x          (coarse_x),
      .coarse_row_last   (coarse_row_last),
      .coarse_flow       (coarse_flow),
      .row_done          (level0_row_done),
      .busy              (busy),
      .fill_allowed      (fill_allowed)
  );

  dof_sched_coarse u_coarse (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .flush           (flush),
      .frame_end       (back_end),
      .frame_cut       (head_cut || head.rows != cfg.height),
      .levels          (levels),
      .level_widths    (level_widths),
      .level_heights   (level_heights),
      .write_valid     (coarse_valid),
      .write_level     (coarse_level),
      .write_row_mod   (coarse_row_mod),
      .write_x         (coarse_x),
      .write_row_last  (coarse_row_last),
      .write_flow      (coarse_flow),
      .prepare_valid   (prepare_valid),
      .prepare_buffer  (prepare_buffer),
      .prepare_group   (prepare_group),
      .prepare_ready   (prepare_ready),
      .guess_ready     (guess_ready),
      .read_buffer     (guess_buffer),
      .read_index      (guess_index),
      .read_flow       (guess_flow),
      .row_done        (coarse_row_done),
      .prior_use       (back_prior),
      .prior_beat_valid(prior_beat_valid),
      .prior_beat      (prior_beat),
      .prior_rows      (prior_rows),
      .prior_release   (prior_release)
  );

  dof_sched_rate u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (rate_start),
      .levels      (cfg.levels),
      .iterations  (cfg.iterations),
      .slot_length (SLOT_LENGTHS[cfg.window_sel]),
      .pass_slots  (PASS_SLOTS[cfg.window_sel]),
      .level_widths(level_widths),
      .line_cycles (line_cycles)
  );

  // oldest frame queued for the back end and not yet launched
  logic          next_valid;
  dof_ring_ptr_t next_base;

  assign next_valid = release_running ? queued == 2'd2 : queued != '0;
  assign next_base  = release_running ? tail.base : head.base;

  dof_sched_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .running         (release_running),
      .frame_end       (release_end),
      .levels          (levels),
      .half            (half),
      .level_heights   (level_heights),
      .done_rows       (done_rows),
      .i_base          (i_base),
      .j_base          (j_base),
      .i_saved_ptr     (i_saved_ptr),
      .next_valid      (next_valid),
      .next_base       (next_base),
      .i_release_ptr   (i_release_ptr),
      .grad_release_ptr(grad_release_ptr),
      .j_release_ptr   (j_release_ptr)
  );

`ifndef SYNTHESIS
  a_front_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queued != 2'd2);

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_now |-> queued == 2'd2 || queued == 2'd1 && state == BACK_IDLE && !back_start);

  a_drop_then_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |=> queued != 2'd2 && !back_start);

  a_drop_registered :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |=> frame_drop && drop_held);

  a_drop_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_held && !back_end |-> report_valid && report_outcome == OUTCOME_DROPPED);

  a_drop_report_held :
  assert property (@(posedge clk) disable iff (!rst_n) drop_held && back_end |=> drop_held);

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_now && drop_held && back_end));

  a_drop_not_reference :
  assert property (@(posedge clk) disable iff (!rst_n) drop_now |=> ##1 !front_tag.reference_ok);

  a_request_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) start_request |=> !back_start);

  a_request_pending_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_request && pending && !frame_abort ##1 start_accept && !frame_abort |-> drop_now);

  a_abort_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_tail || abort_push || front_lost |-> 32'(abort_count) < ABORT_RECORDS || abort_release);

  a_abort_record_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {abort_tail, abort_push, front_lost}
  ));

  a_abort_push_skip_free :
  assert property (@(posedge clk) disable iff (!rst_n) abort_push |-> !skip_rows && !rows_queued);

  a_front_lost_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_lost |-> front_outcome == OUTCOME_ABORTED && !abort_tail);

  a_abort_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_release |-> report_valid && report_outcome == OUTCOME_ABORTED && !head_ahead);

  logic [FRAME_CNT_W-1:0] abort_age;
  assign abort_age = abort_frames[0] - head.frame.frame;

  a_abort_after_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_after_head == (!abort_age[FRAME_CNT_W-1] && abort_age != '0));

  a_abort_ends_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_abort && queued != '0 && state != BACK_END && !written_now && !committed
      |=> back_aborted && (state == BACK_ABORT || state == BACK_END));

  a_written_head_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_abort && written_now |=> committed && !back_aborted
      && (state == BACK_RUN || state == BACK_END));

  a_abort_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) frame_abort |=> !back_start);

  a_unlaunched_end_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) back_end && !launched |-> back_aborted);

  a_truncated_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_end && !back_aborted && head.rows != cfg.height |-> report_outcome == OUTCOME_TRUNCATED);

  a_cut_truncated :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_end && !back_aborted && head_cut |-> report_outcome == OUTCOME_TRUNCATED);

  a_cut_final :
  assert property (@(posedge clk) disable iff (!rst_n) queued != '0 && head_cut |-> head_final);

  a_report_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {back_end, drop_held && !back_end, abort_release}
  ));

  a_front_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      front_valid && !front_ready |=> front_valid && $stable(
      front
  ));

  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid && !group_ready && !flush |=> flush || group_valid && $stable(
      group
  ));

  a_band_took_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !band_frame_valid || band_frame_ready || frame_drop);

  a_band_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_frame_valid && !band_frame_ready && !frame_drop && !frame_abort |=> band_frame_valid
      && $stable(
      band_frame
  ));

  a_rows_for_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rows_queued |-> queued != '0 || push);

  a_start_end_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(back_start && back_end));

  a_run_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) state != BACK_IDLE |-> queued != '0);

  a_issue_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_first |-> issue.y < Y_W'(level_heights[issue.level]) &&
      WIDTH_W'(issue.x) < level_widths[issue.level]);

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_ring_checks
    a_base_slot_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_start |-> 32'(i_base_slot[level]) < i_rows(
        level
    ));

    a_last_slot_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(last_slot[level]) < i_rows(level));
  end

  a_result_only_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> state == BACK_RUN || state == BACK_ABORT);
`endif

  // readiness, iterations and order
`ifndef SYNTHESIS
  localparam int unsigned CONTEXTS = 1 << CTX_W;
  localparam int unsigned PIXELS_W = WIDTH_W + HEIGHT_W;

  function automatic int unsigned past_base(logic [RING_W-1:0] pointer, logic [RING_W-1:0] base);
    logic [RING_W-1:0] difference;
    difference = pointer - base;
    return difference[RING_W-1] ? 0 : int'(difference);
  endfunction

  function automatic int unsigned smaller(int unsigned first, int unsigned second);
    return (first < second) ? first : second;
  endfunction

  logic                                       check_start;
  logic        [   LEVEL_W-1:0]               check_level;
  int unsigned                                check_row;
  int unsigned                                check_height;
  int unsigned                                check_reach;
  logic        [MAX_LEVELS-1:0][     X_W-1:0] check_next_x;
  logic        [MAX_LEVELS-1:0][     Y_W-1:0] check_next_y;
  logic        [MAX_LEVELS-1:0][PIXELS_W-1:0] check_solved;
  logic        [  CONTEXTS-1:0][ LEVEL_W-1:0] check_ctx_level;
  logic        [  CONTEXTS-1:0][     X_W-1:0] check_ctx_x;
  logic        [  CONTEXTS-1:0][     Y_W-1:0] check_ctx_y;
  logic        [  CONTEXTS-1:0][  ITER_W-1:0] check_ctx_iteration;
  logic        [  CONTEXTS-1:0]               check_ctx_final;
  logic        [  CONTEXTS-1:0]               check_ctx_open;
  logic                                       check_first_pass;
  logic                                       check_final;
  logic        [   LEVEL_W-1:0]               check_final_level;
  logic                                       check_result;
  logic        [       X_W-1:0]               check_result_x;
  logic        [       Y_W-1:0]               check_result_y;
  logic        [       X_W-1:0]               check_raster_x;
  logic        [       Y_W-1:0]               check_raster_y;
  logic                                       check_all_solved;

  assign check_start = issue_valid && issue_first;
  assign check_level = issue.level;
  assign check_row = int'(issue.y);
  assign check_height = int'(level_heights[check_level]);
  assign check_reach = int'(half) + v_rows(int'(check_level));
  assign check_first_pass = check_start && issue.iteration == ITER_W'(1);
  assign check_final = update_valid && check_ctx_final[update.ctx] && !flush;
  assign check_final_level = check_ctx_level[update.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_next_x <= '0;
      check_next_y <= '0;
      check_solved <= '0;
      check_ctx_open <= '0;
      check_ctx_final <= '0;
      check_result <= 1'b0;
      check_raster_x <= '0;
      check_raster_y <= '0;
    end else if (frame_start) begin
      check_next_x   <= '0;
      check_next_y   <= '0;
      check_solved   <= '0;
      check_ctx_open <= '0;
      check_result   <= 1'b0;
      check_raster_x <= '0;
      check_raster_y <= '0;
    end else begin
      check_result   <= check_final && check_final_level == '0;
      check_result_x <= check_ctx_x[update.ctx];
      check_result_y <= check_ctx_y[update.ctx];
      if (update_valid) begin
        check_ctx_open[update.ctx] <= 1'b0;
      end
      if (check_final) begin
        check_solved[check_final_level] <= check_solved[check_final_level] + 1'b1;
      end
      if (check_start) begin
        check_ctx_open[issue.ctx]      <= 1'b1;
        check_ctx_level[issue.ctx]     <= issue.level;
        check_ctx_x[issue.ctx]         <= issue.x;
        check_ctx_y[issue.ctx]         <= issue.y;
        check_ctx_iteration[issue.ctx] <= issue.iteration;
        check_ctx_final[issue.ctx]     <= issue.last_iteration;
      end
      if (check_first_pass) begin
        if (WIDTH_W'(issue.x) == level_widths[check_level] - 1'b1) begin
          check_next_x[check_level] <= '0;
          check_next_y[check_level] <= issue.y + 1'b1;
        end else begin
          check_next_x[check_level] <= issue.x + 1'b1;
        end
      end
      if (result_valid) begin
        if (WIDTH_W'(check_raster_x) == level_widths[0] - 1'b1) begin
          check_raster_x <= '0;
          check_raster_y <= check_raster_y + 1'b1;
        end else begin
          check_raster_x <= check_raster_x + 1'b1;
        end
      end
    end
  end

  always_comb begin
    check_all_solved = 1'b1;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      if (level < int'(levels) && check_solved[level] !=
          PIXELS_W'(level_widths[level]) * PIXELS_W'(level_heights[level])) begin
        check_all_solved = 1'b0;
      end
    end
  end

  a_issue_i_present :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> past_base(
      i_write_ptr[check_level], i_base[check_level]
  ) >= smaller(
      check_row + int'(half) + 2, check_height
  ));

  a_issue_j_present :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> past_base(
      j_resident_ptr[check_level], j_base[check_level]
  ) >= smaller(
      check_row + check_reach + 2, check_height
  ));

  a_issue_coarse_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_start && int'(check_level) + 1 < int'(levels) |-> int'(done_rows[check_level+1'b1]) >=
      smaller(
      (check_row + 1) / 2 + 1, int'(level_heights[check_level+1'b1])
  ));

  a_issue_i_held :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> past_base(
      i_release_ptr[check_level], i_base[check_level]
  ) <= ((check_row > int'(half)) ? check_row - int'(half) : 0));

  a_issue_j_held :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> past_base(
      j_release_ptr[check_level], j_base[check_level]
  ) <= ((check_row > check_reach) ? check_row - check_reach : 0));

  a_first_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_first_pass |-> issue.x == check_next_x[check_level] &&
      issue.y == check_next_y[check_level]);

  a_first_context_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_first_pass |-> !check_ctx_open[issue.ctx]);

  a_next_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_start && !check_first_pass |-> !check_ctx_open[issue.ctx] &&
      !check_ctx_final[issue.ctx] && check_ctx_level[issue.ctx] == issue.level &&
      check_ctx_x[issue.ctx] == issue.x && check_ctx_y[issue.ctx] == issue.y &&
      check_ctx_iteration[issue.ctx] + 1'b1 == issue.iteration);

  a_last_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_start |-> issue.last_iteration == (issue.iteration == iterations));

  a_result_after_final :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == check_result);

  a_result_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> check_result_x == check_raster_x && check_result_y == check_raster_y);

  a_result_line_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result.line_end == (WIDTH_W'(check_raster_x) == level_widths[0] - 1'b1));

  a_frame_solved :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_end && !back_aborted && launched |-> check_all_solved);

  a_result_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result.frame_end == (result.line_end
      && HEIGHT_W'(check_raster_y) == level_heights[0] - 1'b1))
  else $error("frame end flag wrong on result row %0d", check_raster_y);

  // Level-0 rows started and not yet freed by post are counted only up to
  // the first abort, because post drops the partial rows of an aborted frame
  // without returning their credits.
  localparam int unsigned CHECK_BUFFERS_W = 8;

  logic                       check_row_started;
  logic                       check_buffers_counted;
  logic [CHECK_BUFFERS_W-1:0] check_buffers;

  assign check_row_started = check_first_pass && issue.level == '0 && issue.x == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_buffers_counted <= 1'b1;
      check_buffers         <= '0;
    end else begin
      if (flush || state == BACK_END && back_aborted && launched) begin
        check_buffers_counted <= 1'b0;
      end
      check_buffers <= check_buffers + CHECK_BUFFERS_W'(check_row_started) -
          CHECK_BUFFERS_W'(flow_credit);
    end
  end

  a_buffers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) row_buffers <= BUFFER_W'(POST_ROW_BUFFERS));

  a_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_buffers_counted |-> check_buffers <= CHECK_BUFFERS_W'(POST_ROW_BUFFERS))
  else $error("%0d level-0 rows started and not freed by post", check_buffers);

  // Prior rows started and not yet freed by post, counted up to the first
  // abort for the same reason.
  logic                       check_prior_started;
  logic                       check_prior_counted;
  logic [CHECK_BUFFERS_W-1:0] check_prior_buffers;

  assign check_prior_started = check_first_pass && prior_enable && issue.level == coarsest &&
      issue.x == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prior_counted <= 1'b1;
      check_prior_buffers <= '0;
    end else begin
      if (flush || state == BACK_END && back_aborted && launched) begin
        check_prior_counted <= 1'b0;
      end
      check_prior_buffers <= check_prior_buffers + CHECK_BUFFERS_W'(check_prior_started) -
          CHECK_BUFFERS_W'(prior_credit);
    end
  end

  a_prior_row_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_prior_counted |-> check_prior_buffers <= CHECK_BUFFERS_W'(PRIOR_ROW_BUFFERS))
  else $error("%0d prior rows started and not freed by post", check_prior_buffers);

  // coarsest-level results to post in raster order
  logic [X_W-1:0] check_prior_x;
  logic [Y_W-1:0] check_prior_y;
  logic           check_prior_result;
  logic [X_W-1:0] check_prior_result_x;
  logic [Y_W-1:0] check_prior_result_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prior_x      <= '0;
      check_prior_y      <= '0;
      check_prior_result <= 1'b0;
    end else if (frame_start) begin
      check_prior_x      <= '0;
      check_prior_y      <= '0;
      check_prior_result <= 1'b0;
    end else begin
      check_prior_result   <= check_final && prior_enable && check_final_level == coarsest;
      check_prior_result_x <= check_ctx_x[update.ctx];
      check_prior_result_y <= check_ctx_y[update.ctx];
      if (prior_result_valid) begin
        if (WIDTH_W'(check_prior_x) == level_widths[coarsest] - 1'b1) begin
          check_prior_x <= '0;
          check_prior_y <= check_prior_y + 1'b1;
        end else begin
          check_prior_x <= check_prior_x + 1'b1;
        end
      end
    end
  end

  a_prior_result_after_final :
  assert property (@(posedge clk) disable iff (!rst_n) prior_result_valid == check_prior_result);

  a_prior_result_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_result_valid |-> check_prior_result_x == check_prior_x &&
      check_prior_result_y == check_prior_y);

  a_prior_result_line_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_result_valid |-> prior_result.line_end ==
      (WIDTH_W'(check_prior_x) == level_widths[coarsest] - 1'b1));

  a_prior_result_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_result_valid |-> prior_result.frame_end == (prior_result.line_end
      && HEIGHT_W'(check_prior_y) == prior_height - 1'b1));

  a_prior_frame_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_end && !back_aborted && launched && prior_enable |->
      HEIGHT_W'(check_prior_y) == prior_height && check_prior_x == '0 &&
      prior_written_rows == prior_height);

  a_prior_written_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == BACK_RUN && prior_enable |-> prior_written_rows <= prior_height);

  a_prior_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) prior_start |-> $past(
      back_start
  ) && head_prior && state != BACK_IDLE);

  a_prior_start_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_start |-> prior_buffer == !head.frame.buffer);

  a_prior_use_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start && back_prior |-> prior_enable);

  a_prior_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != BACK_IDLE && state != BACK_END |=> $stable(
      head_prior
  ));

  // prior beats and releases only between the prior start of the back frame
  // and its end or abort
  logic check_prior_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prior_open <= 1'b0;
    end else if (frame_abort || back_end) begin
      check_prior_open <= 1'b0;
    end else if (prior_start) begin
      check_prior_open <= 1'b1;
    end
  end

  a_prior_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_beat_valid && !frame_abort |-> check_prior_open);

  a_prior_release_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_release |-> check_prior_open && back_prior);

  // rows taken by the group unit
  localparam int unsigned CHECK_FRONT_WAIT = 10;
  localparam int unsigned CHECK_WAIT_W = 8;

  logic                                  check_row_take;
  logic [  MAX_LEVELS-1:0][HEIGHT_W-1:0] check_taken;
  logic                                  check_front_hold;
  logic                                  check_front_busy;
  logic [CHECK_WAIT_W-1:0]               check_front_wait;

  assign check_row_take = row_valid && row_ready && !flush && !frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_taken <= '0;
    end else if (frame_start) begin
      check_taken <= '0;
    end else if (check_row_take) begin
      check_taken[row_level] <= check_taken[row_level] + 1'b1;
    end
  end

  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_row_take |-> HEIGHT_W'(row_index) == check_taken[row_level]
      && LEVELS_W'(row_level) < levels)
  else $error("level %0d row %0d taken out of order", row_level, row_index);

  // The wait counts from a frame start too, when the hold-off and the
  // readiness pipeline start again, so it is 10 cycles instead of the 8 of a
  // running frame.
  assign check_front_hold = state != BACK_RUN || flush;
  assign check_front_busy = u_ready.check_open != '0 || row_valid ||
      u_group.row_active && u_group.settle != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_front_wait <= '0;
    end else if (check_front_busy && !generated_valid && !check_front_hold && !frame_start) begin
      check_front_wait <= check_front_wait + 1'b1;
    end else begin
      check_front_wait <= '0;
    end
  end

  a_front_wait :
  assert property (@(posedge clk) disable iff (!rst_n) check_front_wait <= CHECK_WAIT_W'(CHECK_FRONT_WAIT))
  else $error("no group offered for %0d cycles with a row open", check_front_wait);

  // gradient rows held, and every row released two cycles after a frame ends
  localparam int unsigned CHECK_END_W = 2;

  logic                            check_ended;
  logic          [CHECK_END_W-1:0] check_since_end;
  dof_ring_ptr_t                   check_end_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ended     <= 1'b0;
      check_since_end <= '0;
      check_end_ptr   <= '0;
    end else if (frame_start) begin
      check_ended     <= 1'b0;
      check_since_end <= '0;
    end else if (release_end && !check_ended) begin
      check_ended     <= 1'b1;
      check_since_end <= '0;
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        check_end_ptr[level] <= i_base[level] +
            ((level < int'(levels)) ? RING_W'(round_up8(int'(level_heights[level]))) : '0);
      end
    end else if (check_ended && check_since_end != '1) begin
      check_since_end <= check_since_end + 1'b1;
    end
  end

  // No I row of a frame still queued is released, and with the back end idle
  // and nothing queued every I row that the pyramid had finished with two
  // cycles before is released.
  localparam int unsigned CHECK_EMPTY_CYCLES = 3;

  logic          [CHECK_EMPTY_CYCLES-1:0] check_empty;
  dof_ring_ptr_t [                   1:0] check_saved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_empty <= '0;
      check_saved <= '0;
    end else begin
      check_empty <= {check_empty[CHECK_EMPTY_CYCLES-2:0], state == BACK_IDLE && queued == '0};
      check_saved <= {check_saved[0], i_saved_ptr};
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_release_checks
    logic        [RING_W-1:0] check_grad_lead;
    logic        [RING_W-1:0] check_i_lead;
    logic        [RING_W-1:0] check_i_next;
    logic        [RING_W-1:0] check_i_saved;
    int unsigned              check_done;

    assign check_done = int'(done_rows[level]);
    assign check_grad_lead = i_base[level] + RING_W'((done_rows[level] == level_heights[level]) ?
        round_up8(
        check_done
    ) : (check_done > int'(half)) ? check_done - int'(half) : 0) - grad_release_ptr[level];
    assign check_i_lead = i_release_ptr[level] - check_end_ptr[level];
    assign check_i_next = next_base[level] - i_release_ptr[level];
    assign check_i_saved = i_release_ptr[level] - check_saved[1][level];

    a_grad_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        state == BACK_RUN && !flush && !frame_start && level < int'(levels) |-> !check_grad_lead[RING_W-1])
    else $error("level %0d gradient rows released past the oldest row in use", level);

    a_release_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_ended && check_since_end >= CHECK_END_W'(2) |->
        grad_release_ptr[level] == check_end_ptr[level]
        && j_release_ptr[level] == check_end_ptr[level]
        && (!check_i_lead[RING_W-1] || !check_i_saved[RING_W-1]))
    else $error("level %0d rows still held two cycles after the frame end", level);

    a_queued_held :
    assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> !check_i_next[RING_W-1])
    else $error("level %0d I rows of a queued frame released", level);

    a_idle_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        &check_empty && state == BACK_IDLE && queued == '0 |-> !check_i_saved[RING_W-1])
    else $error("level %0d I rows finished by the pyramid held with nothing queued", level);
  end

  // internal cover points, counted by the testbench
  logic [3:0] cover_interlock;
  logic       cover_coarse_full;
  logic       cover_short_slot;
  logic       cover_ring_wrap;
  logic       cover_prior_rows;
  logic       cover_prior_buffer;

  always_comb begin
    cover_interlock    = '0;
    cover_coarse_full  = 1'b0;
    cover_ring_wrap    = 1'b0;
    cover_prior_rows   = 1'b0;
    cover_prior_buffer = 1'b0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      logic i_ok;
      logic j_ok;
      logic coarse_ok;
      logic free_ok;
      int unsigned height_rows;
      height_rows = int'(level_heights[level]);
      i_ok = int'(u_ready.i_have[level]) >= smaller(int'(u_ready.i_sum[level]), height_rows);
      j_ok = int'(u_ready.j_have[level]) >= smaller(int'(u_ready.j_sum[level]), height_rows);
      coarse_ok = 1'b1;
      if (level + 1 < int'(levels)) begin
        coarse_ok = int'(done_rows[level+1]) >=
            smaller(int'(u_ready.coarse_sum[level]), int'(level_heights[level+1]));
      end
      free_ok = 1'b1;
      if (level == 0) begin
        free_ok = u_ready.credit != '0;
      end else begin
        free_ok = int'(done_rows[level-1]) >=
            smaller(int'(u_ready.free_sum[level]), int'(level_heights[level-1]));
      end
      if (state == BACK_RUN && u_ready.pending[level]) begin
        if (!i_ok) cover_interlock[0] = 1'b1;
        if (!j_ok) cover_interlock[1] = 1'b1;
        if (!coarse_ok) cover_interlock[2] = 1'b1;
        if (level == 0 && !free_ok) cover_interlock[3] = 1'b1;
        if (level != 0 && i_ok && j_ok && coarse_ok && !free_ok) cover_coarse_full = 1'b1;
        if (LEVEL_W'(level) == coarsest && i_ok && j_ok && coarse_ok && free_ok) begin
          if (u_ready.prior_missing[level]) cover_prior_rows = 1'b1;
          if (prior_enable && u_ready.prior_credits == '0) cover_prior_buffer = 1'b1;
        end
      end
      if (state == BACK_RUN && level < int'(levels) && i_write_ptr[level] < i_base[level]) begin
        cover_ring_wrap = 1'b1;
      end
    end
  end

  assign cover_short_slot = u_issue.selected_valid && !u_issue.do_issue &&
      slot_count == SLOT_COUNT_W'(2) && iterations != ITER_W'(1);

  cp_interlock_i_rows :
  cover property (@(posedge clk) disable iff (!rst_n) cover_interlock[0]);
  cp_interlock_j_rows :
  cover property (@(posedge clk) disable iff (!rst_n) cover_interlock[1]);
  cp_interlock_coarse_rows :
  cover property (@(posedge clk) disable iff (!rst_n) cover_interlock[2]);
  cp_interlock_row_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) cover_interlock[3]);
  cp_coarse_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_coarse_full);
  cp_short_slot_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cover_short_slot);
  cp_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cover_ring_wrap);
  cp_interlock_prior_rows :
  cover property (@(posedge clk) disable iff (!rst_n) cover_prior_rows);
  cp_interlock_prior_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) cover_prior_buffer);
`endif

  // row bound
`ifndef SYNTHESIS
  // Each count below is an implementation offset that the schedule leaves
  // open: the grant and group pipeline with the tensor latency of a row's
  // first group, the coarse guess preparation of one group, and the h
  // preload passes of dof_grad, at two cycles a pixel, before row 0 of a
  // level.
  localparam int unsigned BOUND_ROW_CYCLES = 160;
  localparam int unsigned BOUND_GROUP_CYCLES = 32;
  localparam int unsigned BOUND_PRELOAD_CYCLES = 2;

  // rows of level 1 and of every level above that may issue before the next
  // level-0 row ends
  localparam int unsigned BOUND_FIRST_ROWS = 3;
  localparam int unsigned BOUND_ROWS = 6;

  function automatic int unsigned bound_groups(int unsigned width);
    return (width + GROUP_PIX - 1) / GROUP_PIX;
  endfunction

  int unsigned                bound_cycles;
  logic                       bound_inputs;
  logic                       bound_prior_wait;
  logic        [HEIGHT_W-1:0] bound_row;
  int unsigned                bound_count;

  always_comb begin
    int unsigned pass;
    int unsigned slots;
    int unsigned rows;
    int unsigned groups;
    int unsigned needed;
    int unsigned preload;
    int unsigned count;
    int unsigned width;
    int unsigned rows_of_level;
    pass = int'(pass_slots);
    slots = 0;
    rows = 0;
    groups = 0;
    preload = 0;
    needed = int'(bound_row);
    bound_inputs = buffer_free || started_rows > bound_row;
    bound_prior_wait = 1'b0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      count = (level == 0) ? 1 : (level == 1) ? BOUND_FIRST_ROWS : BOUND_ROWS;
      width = int'(level_widths[level]);
      rows_of_level = int'(level_heights[level]);
      if (level != 0) begin
        needed = (needed + 1) / 2;
        if (needed + 1 > rows_of_level) needed = rows_of_level - 1;
      end
      if (level < int'(levels)) begin
        slots += count * (bound_groups(width) * (int'(iterations) - 1) * pass + width);
        groups += count * bound_groups(width);
        rows += count;
        if (needed == 0) preload += int'(half) * width * BOUND_PRELOAD_CYCLES;
        if (LEVEL_W'(level) == coarsest && prior_enable && int'(u_ready.next_row[level]) <= needed &&
            (u_ready.prior_credits == '0 || back_prior && prior_rows <= u_ready.next_row[level])) begin
          bound_prior_wait = 1'b1;
        end
        if (past_base(
                i_write_ptr[level], i_base[level]
            ) < smaller(
                needed + int'(half) + 2, rows_of_level
            )) begin
          bound_inputs = 1'b0;
        end
        if (past_base(
                j_resident_ptr[level], j_base[level]
            ) < smaller(
                needed + int'(half) + v_rows(level) + 2, rows_of_level
            )) begin
          bound_inputs = 1'b0;
        end
      end
    end
    bound_cycles = slots * int'(slot_count) + slots / GROUP_PIX + 1 + LOOP_CYCLES + 1 +
        rows * BOUND_ROW_CYCLES + groups * BOUND_GROUP_CYCLES + preload;
  end

  // cycles from the inputs of the next level-0 row to its last result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_row   <= '0;
      bound_count <= 0;
    end else if (frame_start || state != BACK_RUN || flush) begin
      bound_row   <= '0;
      bound_count <= 0;
    end else begin
      if (result_valid && result.line_end) begin
        bound_row   <= bound_row + 1'b1;
        bound_count <= 0;
      end else if (bound_prior_wait) begin
        bound_count <= 0;
      end else if (bound_count != 0 || bound_inputs && bound_row < height) begin
        bound_count <= bound_count + 1;
      end
    end
  end

  a_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_count <= bound_cycles);
`endif

  // no result between the frame end flag and the next frame
`ifndef SYNTHESIS
  logic check_frame_emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_frame_emitted <= 1'b0;
    end else if (back_start) begin
      check_frame_emitted <= 1'b0;
    end else if (result_valid && result.frame_end) begin
      check_frame_emitted <= 1'b1;
    end
  end

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !check_frame_emitted);
`endif

endmodule
