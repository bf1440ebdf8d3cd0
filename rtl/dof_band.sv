module dof_band
  import dof_pkg::*;
  import dof_band_pkg::*;
#(
    parameter type read_req_t = dof_read_req_t,
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type row_done_t = dof_row_done_t,
    parameter type window_req_t = dof_window_req_t,
    parameter type frame_t = dof_front_t,
    parameter type prior_beat_t = dof_prior_beat_t
) (
    input logic clk,
    input logic rst_n,

    // geometry, levels and the pyramid layout are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // frames in back-end order, the oldest retired by frame_done
    input  logic   frame_valid,
    output logic   frame_ready,
    input  frame_t frame,
    input  logic   frame_done,
    input  logic   frame_aborted,
    input  logic   frame_abort,
    input  logic   frame_drop,
    input  logic   axi_drained,

    // final row count of the newest frame
    input logic                front_rows_valid,
    input logic [HEIGHT_W-1:0] front_rows,

    // ring pointers
    input  dof_ring_ptr_t                              j_release_ptr,
    output dof_ring_ptr_t                              j_resident_ptr,
    output logic          [MAX_LEVELS-1:0][SLOT_W-1:0] j_base_slot,

    // rows received, for the pyramid writes of the frame after next
    output logic          [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] received_frame,
    output dof_ring_ptr_t                                   received_rows,

    // pyramid rows written
    input logic                        pyr_start,
    input logic      [FRAME_CNT_W-1:0] pyr_frame,
    input logic                        pyr_done_valid,
    input row_done_t                   pyr_done,
    input logic      [FRAME_CNT_W-1:0] pyr_done_frame,

    // band reads
    output logic      band_req_valid,
    input  logic      band_req_ready,
    output read_req_t band_req,
    input  logic      band_rsp_valid,
    output logic      band_rsp_ready,
    input  read_rsp_t band_rsp,
    input  row_done_t band_rsp_tag,

    // prior map of the back-end frame, read from the other buffer
    input  logic        prior_start,
    input  logic        prior_buffer,
    input  logic        prior_release,
    output logic        prior_beat_valid,
    output prior_beat_t prior_beat,

    // J window port of the warp
    input  logic                                                       j_window_valid,
    input  window_req_t                                                j_window_req,
    output logic                                                       j_window_rsp_valid,
    output logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] j_window_rsp
);

  localparam int unsigned ENTRIES = BAND_ENTRIES;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned WORD_BYTES = WORD_PIX * 2;
  localparam int unsigned PIX_SHIFT = $clog2(WORD_PIX);
  localparam int unsigned BLOCK_WORDS = ROW_ALIGN / WORD_BYTES;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_WORDS);
  localparam int unsigned PENDING_W = $clog2(BAND_OUTSTANDING + FILL_DEPTH + 2);

  typedef dof_band_seq_t seq_t;
  typedef dof_band_row_t row_t;

  function automatic logic [SLOT_W:0] ring_depth(int unsigned level);
    return (SLOT_W + 1)'(store_rows(STORE_J, level));
  endfunction

  // frame entries
  dof_band_entry_t [ENTRIES-1:0] entry;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_ready;
  logic [ENTRIES-1:0][MAX_LEVELS-1:0][SLOT_W-1:0] entry_slot;
  logic [ENTRIES-1:0] entry_release;
  seq_t alloc_seq;
  seq_t retire_seq;
  seq_t newest_seq;
  logic newest_index;
  logic drop_entry;
  row_t [MAX_LEVELS-1:0] issued_rows;

  // The master holds the abort until every outstanding read has drained, and
  // discards their beats, so the band flushes for exactly that long.
  logic flushing;

  assign flushing = frame_abort;
  assign newest_index = newest_seq[0];

  dof_band_entries #(
      .frame_t(frame_t)
  ) u_entries (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .frame_drop      (frame_drop),
      .frame_valid     (frame_valid),
      .frame_ready     (frame_ready),
      .frame           (frame),
      .frame_done      (frame_done),
      .frame_aborted   (frame_aborted),
      .front_rows_valid(front_rows_valid),
      .front_rows      (front_rows),
      .issued_rows     (issued_rows),
      .entry           (entry),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry_slot      (entry_slot),
      .entry_release   (entry_release),
      .alloc_seq       (alloc_seq),
      .retire_seq      (retire_seq),
      .newest_seq      (newest_seq),
      .drop_entry      (drop_entry)
  );

  function automatic logic present(seq_t seq);
    return entry_valid[seq[0]] && entry_ready[seq[0]] && entry[seq[0]].seq == seq;
  endfunction

  // rows of the frame at a level
  function automatic row_t level_rows(logic index, int unsigned level);
    if (32'(level) >= 32'(cfg.levels)) begin
      return '0;
    end
    return entry[index].height[level];
  endfunction

  // rows the cursors step through, which keep rows requested before a
  // truncation was known
  function automatic row_t level_span(logic index, int unsigned level);
    if (32'(level) >= 32'(cfg.levels)) begin
      return '0;
    end
    return entry[index].span[level];
  endfunction

  // cursors per level: next row to request, to receive and to make resident
  seq_t [MAX_LEVELS-1:0] request_seq;
  row_t [MAX_LEVELS-1:0] request_row;
  row_t [MAX_LEVELS-1:0] request_row_next;
  logic [MAX_LEVELS-1:0] request_loaded;
  logic [MAX_LEVELS-1:0][SLOT_W-1:0] request_slot;
  logic [MAX_LEVELS-1:0][AXI_ADDR_W-1:0] request_addr;
  seq_t [MAX_LEVELS-1:0] receive_seq;
  row_t [MAX_LEVELS-1:0] receive_row;
  seq_t [MAX_LEVELS-1:0] resident_seq;
  row_t [MAX_LEVELS-1:0] resident_row;
  logic [MAX_LEVELS-1:0][PENDING_W-1:0] pending;
  logic [MAX_LEVELS-1:0] start_pending;
  logic [MAX_LEVELS-1:0] address_carry;

  // row eligibility
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] query_frame;
  logic [MAX_LEVELS-1:0][Y_W-1:0] query_row;
  logic [MAX_LEVELS-1:0] row_written;
  logic [MAX_LEVELS-1:0] row_open;
  logic [MAX_LEVELS-1:0] read_wanted;
  logic [MAX_LEVELS-1:0] mark_row;

  dof_band_written #(
      .row_done_t(row_done_t)
  ) u_written (
      .clk           (clk),
      .rst_n         (rst_n),
      .pyr_start     (pyr_start),
      .pyr_frame     (pyr_frame),
      .pyr_done_valid(pyr_done_valid),
      .pyr_done      (pyr_done),
      .pyr_done_frame(pyr_done_frame),
      .query_frame   (query_frame),
      .query_row     (query_row),
      .query_written (row_written)
  );

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      query_frame[level] = entry[request_seq[level][0]].frame_number - 1'b1;
      query_row[level]   = Y_W'(request_row[level]);
    end
  end

  // Eligibility of the next row is registered and used a cycle later. It
  // only grows while the row stays the same (the release pointer and the
  // written rows only advance), so it is dropped for the cycle after a level
  // steps to its next row or a frame is cut short, and a flush gates it at
  // once.
  logic [MAX_LEVELS-1:0] request_step;
  logic [MAX_LEVELS-1:0] open_next;
  logic [MAX_LEVELS-1:0] wanted_next;
  logic [MAX_LEVELS-1:0] row_open_q;
  logic [MAX_LEVELS-1:0] wanted_q;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      logic [RING_W-1:0] ahead;
      ahead = entry[request_seq[level][0]].base[level] + RING_W'(request_row[level])
          - j_release_ptr[level];
      open_next[level] = present(request_seq[level]) && request_loaded[level] &&
          !start_pending[level] && !address_carry[level] && request_row[level] <
          level_rows(request_seq[level][0], level) && (RING_W + 1)'(ahead) < (RING_W + 1)
          '(ring_depth(level)) && !request_step[level] && !front_rows_valid && !frame_drop;
      wanted_next[level] = open_next[level] && entry[request_seq[level][0]].reference_ok
          && row_written[level];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= '0;
      wanted_q   <= '0;
    end else if (frame_abort) begin
      row_open_q <= '0;
      wanted_q   <= '0;
    end else begin
      row_open_q <= open_next;
      wanted_q   <= wanted_next;
    end
  end

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      row_open[level] = row_open_q[level] && !flushing && !frame_drop;
      read_wanted[level] = wanted_q[level] && !flushing && !frame_drop;

      // rows of a frame without a reference are resident at once
      mark_row[level] = row_open[level] && !entry[request_seq[level][0]].reference_ok
          && pending[level] == '0
          && receive_seq[level] == request_seq[level] && receive_row[level] == request_row[level]
          && resident_seq[level] == request_seq[level] && resident_row[level] == request_row[level];
    end
  end

  // one read a cycle, levels in rotation
  logic [LEVEL_W-1:0] rotate;
  logic j_wanted;
  logic j_eligible;
  logic request_free;
  logic load_request;
  logic [LEVEL_W-1:0] chosen;
  logic flight_full;
  logic [$clog2(BAND_OUTSTANDING+1)-1:0] flight_count;
  logic request_valid;

  assign flight_full = 32'(flight_count) >= BAND_OUTSTANDING;

  always_comb begin
    j_wanted = 1'b0;
    chosen   = '0;
    for (int offset = MAX_LEVELS - 1; offset >= 0; offset--) begin
      int unsigned level;
      level = 32'(rotate) + 32'(offset);
      if (level >= MAX_LEVELS) begin
        level -= MAX_LEVELS;
      end
      if (level < MAX_LEVELS && read_wanted[level]) begin
        j_wanted = 1'b1;
        chosen   = LEVEL_W'(level);
      end
    end
  end

  // J rows and prior rows take turns when both wait, so neither waits for
  // more than one read of the other
  logic prior_wanted;
  logic prior_grant;
  logic prior_turn;
  read_req_t prior_request;

  assign j_eligible   = j_wanted && !flight_full;
  assign request_free = !request_valid || band_req_ready;
  assign load_request = j_eligible && request_free && !(prior_wanted && prior_turn);
  assign prior_grant  = prior_wanted && request_free && !(j_eligible && !prior_turn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_turn <= 1'b0;
    end else if (prior_grant) begin
      prior_turn <= 1'b0;
    end else if (load_request) begin
      prior_turn <= 1'b1;
    end
  end

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      request_step[level] = mark_row[level] || (load_request && 32'(chosen) == level);
    end
  end

  // rows of the newest frame already requested, kept if it is cut short
  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      issued_rows[level] = '0;
      if (request_seq[level] == newest_seq && request_loaded[level]) begin
        issued_rows[level] = request_step[level] ? request_row_next[level] : request_row[level];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      rotate <= '0;
    end else if (frame_abort) begin
      request_valid <= 1'b0;
    end else begin
      if (load_request) begin
        request_valid <= 1'b1;
        rotate <= (32'(chosen) + 1 == MAX_LEVELS) ? '0 : chosen + 1'b1;
      end else if (prior_grant) begin
        request_valid <= 1'b1;
      end else if (band_req_ready) begin
        request_valid <= 1'b0;
      end
    end
  end

  // A row taken in the cycle of the abort command reaches the port in the
  // first cycle of the halt and is withdrawn after it. The master takes and
  // drops it in that cycle, even when the drain ends there.
  assign band_req_valid = request_valid;

  // Row length of every level, from the static configuration. A read covers
  // whole 64-byte blocks, so a row of an odd number of words is followed by
  // one word of padding that is dropped.
  logic [MAX_LEVELS-1:0][ROW_BYTES_W-1:0] level_bytes;
  logic [MAX_LEVELS-1:0][ WORD_IDX_W-1:0] level_last_word;
  logic [MAX_LEVELS-1:0][ WORD_IDX_W-1:0] level_end_word;

  always_ff @(posedge clk) begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      logic [WIDTH_W-1:0] width;
      logic [WIDTH_W-1:0] words;
      width = WIDTH_W'(level_size(32'(cfg.width), level));
      words = WIDTH_W'((32'(width) + WORD_PIX - 1) >> PIX_SHIFT);
      level_bytes[level] <= ROW_BYTES_W'(32'(words) * WORD_BYTES);
      level_last_word[level] <= WORD_IDX_W'(32'(words) - 1);
      level_end_word[level] <= WORD_IDX_W'((((32'(words) + BLOCK_WORDS - 1) >> BLOCK_SHIFT)
          << BLOCK_SHIFT) - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (load_request) begin
      band_req.addr  <= request_addr[chosen];
      band_req.bytes <= level_bytes[chosen];
      band_req.prior <= 1'b0;
      band_req.level <= chosen;
      band_req.row   <= Y_W'(request_row[chosen]);
    end else if (prior_grant) begin
      band_req <= prior_request;
    end
  end

  // rows in flight, beats to store words
  dof_band_flight_t flight_in;
  logic received_valid;
  logic discarded_valid;
  logic [LEVEL_W-1:0] received_level;
  seq_t received_seq;
  logic [1:0] landed_valid;
  logic [1:0] landed_live;
  logic [1:0][LEVEL_W-1:0] landed_level;
  seq_t [1:0] landed_seq;

  always_comb begin
    flight_in.seq = request_seq[chosen];
    flight_in.level = chosen;
    flight_in.slot = request_slot[chosen];
    flight_in.row = Y_W'(request_row[chosen]);
    flight_in.last_word = level_last_word[chosen];
    flight_in.end_word = level_end_word[chosen];
  end

  // Prior beats bypass the store but wait with the J beats for room in the
  // fill buffer, so that the ready does not depend on the tag of the beat.
  logic store_rsp_valid;
  logic store_rsp_ready;
  logic prior_rsp_valid;

  assign prior_rsp_valid = band_rsp_valid && band_rsp_tag.prior && store_rsp_ready;
  assign store_rsp_valid = band_rsp_valid && !band_rsp_tag.prior;
  assign band_rsp_ready  = store_rsp_ready;

  // prior map of the back-end frame, whose entry is the oldest at its start
  seq_t prior_seq;
  logic prior_present;
  row_t prior_rows;
  logic front_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_seq    <= '0;
      front_rows_q <= 1'b0;
    end else begin
      if (prior_start) begin
        prior_seq <= retire_seq;
      end
      front_rows_q <= front_rows_valid;
    end
  end

  always_comb begin
    prior_present = present(prior_seq);
    prior_rows = '0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (level + 1 == int'(cfg.levels)) begin
        prior_rows = entry[prior_seq[0]].height[level];
      end
    end
  end

  dof_band_prior #(
      .read_req_t  (read_req_t),
      .read_rsp_t  (read_rsp_t),
      .prior_beat_t(prior_beat_t)
  ) u_prior (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .flush           (flushing),
      .frame_done      (frame_done),
      .prior_start     (prior_start),
      .prior_buffer    (prior_buffer),
      .prior_release   (prior_release),
      .frame_present   (prior_present),
      .frame_rows      (prior_rows),
      .rows_changing   (front_rows_valid || front_rows_q),
      .request_valid   (prior_wanted),
      .request_grant   (prior_grant),
      .request         (prior_request),
      .rsp_valid       (prior_rsp_valid),
      .rsp             (band_rsp),
      .prior_beat_valid(prior_beat_valid),
      .prior_beat      (prior_beat)
  );

  dof_band_store #(
      .read_rsp_t  (read_rsp_t),
      .row_done_t  (row_done_t),
      .window_req_t(window_req_t)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flushing),
      .entry_release   (entry_release),
      .flight_push     (load_request),
      .flight_in       (flight_in),
      .flight_count    (flight_count),
      .rsp_valid       (store_rsp_valid),
      .rsp_ready       (store_rsp_ready),
      .rsp             (band_rsp),
      .rsp_tag         (band_rsp_tag),
      .received_valid  (received_valid),
      .discarded_valid (discarded_valid),
      .received_level  (received_level),
      .received_seq    (received_seq),
      .landed_valid    (landed_valid),
      .landed_live     (landed_live),
      .landed_level    (landed_level),
      .landed_seq      (landed_seq),
      .window_valid    (j_window_valid),
      .window_req      (j_window_req),
      .window_rsp_valid(j_window_rsp_valid),
      .window_rsp      (j_window_rsp)
  );

  // Row events per level. A row requested before its frame was cut short
  // can land after the frame has retired, and then counts for no cursor. The
  // first row of the next frame can land in the cycle in which a cursor moves
  // on to it, and then counts there.
  logic [MAX_LEVELS-1:0] received_event;
  logic [MAX_LEVELS-1:0] resident_event;
  logic [MAX_LEVELS-1:0] received_next;
  logic [MAX_LEVELS-1:0] resident_next;
  logic [MAX_LEVELS-1:0][1:0] landed_here;
  logic [MAX_LEVELS-1:0][1:0] live_here;
  logic [MAX_LEVELS-1:0] received_here;
  logic [MAX_LEVELS-1:0] discarded_here;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      for (int port = 0; port < 2; port++) begin
        landed_here[level][port] = landed_valid[port] && 32'(landed_level[port]) == level;
        live_here[level][port]   = landed_here[level][port] && landed_live[port];
      end
      received_here[level] = received_valid && 32'(received_level) == level;
      discarded_here[level] = discarded_valid && 32'(received_level) == level;
      received_event[level] = mark_row[level]
          || (received_here[level] && received_seq == receive_seq[level]);
      resident_event[level] = mark_row[level]
          || (live_here[level][0] && landed_seq[0] == resident_seq[level])
          || (live_here[level][1] && landed_seq[1] == resident_seq[level]);
      received_next[level] = received_here[level] && received_seq == receive_seq[level] + 1'b1;
      resident_next[level] = (live_here[level][0] && landed_seq[0] == resident_seq[level] + 1'b1)
          || (live_here[level][1] && landed_seq[1] == resident_seq[level] + 1'b1);
    end
  end

  logic [MAX_LEVELS-1:0] receive_move;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      receive_move[level] = !drop_entry && !received_event[level] &&
          (!present(receive_seq[level]) || receive_row[level] >=
           level_span(receive_seq[level][0], level)) && present(receive_seq[level] + 1'b1);
    end
  end

  // The row after the request cursor is kept beside it, so that a step and
  // the rows issued ahead of a truncation need no incrementer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_row_next <= '{default: row_t'(1)};
    end else if (frame_abort) begin
      request_row_next <= '{default: row_t'(1)};
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (drop_entry && request_seq[level] == newest_seq) begin
          request_row_next[level] <= row_t'(1);
        end else if (!request_loaded[level]) begin
          if (present(request_seq[level])) begin
            request_row_next[level] <= row_t'(1);
          end
        end else if (request_step[level]) begin
          request_row_next[level] <= request_row_next[level] + 1'b1;
        end
      end
    end
  end

  // cursor stepping
  // A frame can retire before the next one arrives, so a cursor also moves on
  // from an entry that is no longer present.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seq <= '0;
      request_row <= '0;
      request_loaded <= '0;
      receive_seq <= '0;
      receive_row <= '0;
      resident_seq <= '0;
      resident_row <= '0;
      pending <= '0;
    end else if (frame_abort) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        request_seq[level]  <= alloc_seq;
        receive_seq[level]  <= alloc_seq;
        resident_seq[level] <= alloc_seq;
      end
      request_row <= '0;
      request_loaded <= '0;
      receive_row <= '0;
      resident_row <= '0;
      pending <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        // A drop rewinds every cursor on the dropped entry to its first row,
        // and no cursor moves on to it in that cycle.
        if (drop_entry && request_seq[level] == newest_seq) begin
          request_row[level] <= '0;
          request_loaded[level] <= 1'b0;
        end else if (!request_loaded[level]) begin
          if (present(request_seq[level])) begin
            request_loaded[level] <= 1'b1;
            request_row[level] <= '0;
          end
        end else if (request_step[level]) begin
          request_row[level] <= request_row_next[level];
        end else if ((request_row[level] >= level_span(
                request_seq[level][0], level
            ) || !present(
                request_seq[level]
            )) && present(
                request_seq[level] + 1'b1
            ) && !drop_entry) begin
          request_seq[level] <= request_seq[level] + 1'b1;
          request_loaded[level] <= 1'b0;
        end

        if (drop_entry && receive_seq[level] == newest_seq) begin
          receive_row[level] <= '0;
        end else if (received_event[level]) begin
          receive_row[level] <= receive_row[level] + 1'b1;
        end else if (receive_move[level]) begin
          receive_seq[level] <= receive_seq[level] + 1'b1;
          receive_row[level] <= row_t'(received_next[level]);
        end

        if (drop_entry && resident_seq[level] == newest_seq) begin
          resident_row[level] <= '0;
        end else if (resident_event[level]) begin
          resident_row[level] <= resident_row[level] + 1'b1;
        end else if ((!present(
                resident_seq[level]
            ) || resident_row[level] >= level_span(
                resident_seq[level][0], level
            )) && present(
                resident_seq[level] + 1'b1
            ) && !drop_entry) begin
          resident_seq[level] <= resident_seq[level] + 1'b1;
          resident_row[level] <= row_t'(resident_next[level]);
        end

        pending[level] <= pending[level] + PENDING_W'(load_request && 32'(chosen) == level)
            - PENDING_W'(landed_here[level][0]) - PENDING_W'(landed_here[level][1])
            - PENDING_W'(discarded_here[level]);
      end
    end
  end

  // Read address and slot of the next row. The level start in each buffer is
  // summed from the configuration in two halves on successive cycles and
  // picked for each entry a cycle later. The layout cannot change while a
  // frame that reads J is in flight, so the sums are settled long before a
  // row is read. The upper address bits of a new frame are picked a cycle
  // before they are taken and take the carry of the lower 32 a cycle after
  // that. A level opens no row while either is pending, which costs a cycle
  // per row and two per frame.
  localparam int unsigned HALF_W = OFFSET_W / 2;

  logic [MAX_LEVELS-1:0][AXI_ADDR_W-OFFSET_W-1:0] start_high;
  logic [1:0][MAX_LEVELS-1:0][HALF_W:0] level_start_low;
  logic [1:0][MAX_LEVELS-1:0][OFFSET_W:0] level_start;
  logic [ENTRIES-1:0][MAX_LEVELS-1:0][OFFSET_W:0] entry_start;
  logic [MAX_LEVELS-1:0][OFFSET_W:0] step_low;
  logic [MAX_LEVELS-1:0][OFFSET_W:0] low_sum;

  always_ff @(posedge clk) begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        level_start_low[buffer][level] <= {1'b0, cfg.pyr_base[buffer][HALF_W-1:0]}
            + {1'b0, cfg.pyr_level_offset[level][HALF_W-1:0]};
        level_start[buffer][level] <= {
          ({1'b0, cfg.pyr_base[buffer][OFFSET_W-1:HALF_W]}
              + {1'b0, cfg.pyr_level_offset[level][OFFSET_W-1:HALF_W]}
              + (OFFSET_W - HALF_W + 1)'(level_start_low[buffer][level][HALF_W])),
          level_start_low[buffer][level][HALF_W-1:0]
        };
      end
      for (int index = 0; index < ENTRIES; index++) begin
        entry_start[index][level] <= level_start[!entry[index].buffer][level];
      end
    end
  end

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      step_low[level] = {1'b0, request_addr[level][OFFSET_W-1:0]}
          + (OFFSET_W + 1)'(cfg.pyr_pitch[level]);
      low_sum[level] = start_pending[level] ? entry_start[request_seq[level][0]][level]
          : step_low[level];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending <= '0;
      address_carry <= '0;
    end else begin
      start_pending <= ~request_loaded;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        address_carry[level] <= (start_pending[level] || request_step[level])
            && low_sum[level][OFFSET_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      start_high[level] <= cfg.pyr_base[!entry[request_seq[level][0]].buffer][AXI_ADDR_W-1:OFFSET_W];
      if (!request_loaded[level]) begin
        request_slot[level] <= entry_slot[request_seq[level][0]][level];
      end
      if (start_pending[level]) begin
        request_addr[level] <= {start_high[level], low_sum[level][OFFSET_W-1:0]};
      end else if (request_step[level]) begin
        request_slot[level] <= (32'(request_slot[level]) + 1 == 32'(ring_depth(
            level
        ))) ? '0 : request_slot[level] + 1'b1;
        request_addr[level][OFFSET_W-1:0] <= low_sum[level][OFFSET_W-1:0];
      end else if (address_carry[level]) begin
        request_addr[level][AXI_ADDR_W-1:OFFSET_W] <= request_addr[level][AXI_ADDR_W-1:OFFSET_W]
            + (AXI_ADDR_W - OFFSET_W)'(1);
      end
    end
  end

  // newest pyramid started
  logic [FRAME_CNT_W-1:0] newest_pyramid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_pyramid <= '0;
    end else if (pyr_start) begin
      newest_pyramid <= pyr_frame;
    end
  end

  // Newest frame dropped since a frame was last taken. Nothing reads the
  // pyramids from the receive cursor's frame up to it, so a level that has
  // received its frame and holds no later one names the dropped frame to the
  // interlock. The cursor may never have stood on the dropped entry, which
  // can leave before it is ready, and the pyramid writes of the dropped
  // frames would otherwise wait for a frame that cannot start.
  logic dropped_valid;
  logic [FRAME_CNT_W-1:0] dropped_frame;
  logic frame_taken;
  logic [MAX_LEVELS-1:0] receive_done;
  logic [MAX_LEVELS-1:0] later_held;
  logic [MAX_LEVELS-1:0] skipped;

  assign frame_taken = frame_valid && frame_ready && !flushing && !frame_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid <= 1'b0;
      dropped_frame <= '0;
    end else if (frame_abort) begin
      dropped_valid <= 1'b0;
    end else if (drop_entry) begin
      dropped_valid <= 1'b1;
      dropped_frame <= entry[newest_index].frame_number;
    end else if (frame_drop && frame_valid) begin
      dropped_valid <= 1'b1;
      dropped_frame <= frame.frame.frame;
    end else if (frame_taken) begin
      dropped_valid <= 1'b0;
    end
  end

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      seq_t later;
      later = receive_seq[level] + 1'b1;
      later_held[level] = entry_valid[later[0]] && entry[later[0]].seq == later;
      receive_done[level] = !present(receive_seq[level]) || receive_row[level] >=
          level_rows(receive_seq[level][0], level) || !entry[receive_seq[level][0]].reference_ok;
    end
  end

  // Resident pointer of each entry, taken by the cursor's entry after the
  // adds and the end compare rather than ahead of them.
  logic [MAX_LEVELS-1:0][ENTRIES-1:0][RING_W-1:0] resident_row_ptr;
  logic [MAX_LEVELS-1:0][ENTRIES-1:0][RING_W-1:0] resident_end_ptr;
  logic [MAX_LEVELS-1:0][ENTRIES-1:0] resident_past_end;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      for (int index = 0; index < ENTRIES; index++) begin
        resident_row_ptr[level][index] = entry[index].base[level] + RING_W'(resident_row[level]);
        resident_end_ptr[level][index] = entry[index].base[level] +
            RING_W'(level_rows(1'(index), level));
        resident_past_end[level][index] = resident_row[level] > level_rows(1'(index), level);
      end
    end
  end

  // Reported pointers hold while their frame is gone. An abort leaves no
  // frame that reads J, so the interlock then names the newest pyramid as
  // read in full, and no pyramid write waits on the band.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_resident_ptr <= '0;
      received_frame <= '0;
      received_rows <= '0;
      j_base_slot <= '0;
      skipped <= '0;
    end else if (frame_abort) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        received_frame[level] <= pyr_start ? pyr_frame : newest_pyramid;
        received_rows[level]  <= '0;
      end
      skipped <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (present(resident_seq[level])) begin
          if (resident_past_end[level][resident_seq[level][0]]) begin
            j_resident_ptr[level] <= resident_end_ptr[level][resident_seq[level][0]];
          end else begin
            j_resident_ptr[level] <= resident_row_ptr[level][resident_seq[level][0]];
          end
        end
        // the cursor's next frame is newer than every frame dropped before it
        if (receive_move[level] || frame_taken && alloc_seq == receive_seq[level]) begin
          skipped[level] <= 1'b0;
        end
        if (drop_entry && receive_seq[level] == newest_seq) begin
          // nothing reads the dropped frame's reference any more
          received_frame[level] <= entry[newest_index].frame_number;
          received_rows[level]  <= '0;
        end else if (dropped_valid && receive_done[level] && !later_held[level]) begin
          received_frame[level] <= dropped_frame;
          received_rows[level] <= '0;
          // a frame taken at the cursor in this cycle is newer than the drop
          skipped[level] <= !(frame_taken && alloc_seq == receive_seq[level]);
        end else if (present(receive_seq[level]) && !(skipped[level] && receive_done[level])) begin
          // a frame without a reference reads nothing, so it holds no writer
          if (receive_row[level] >= level_rows(
                  receive_seq[level][0], level
              ) || !entry[receive_seq[level][0]].reference_ok) begin
            received_frame[level] <= entry[receive_seq[level][0]].frame_number;
            received_rows[level]  <= '0;
          end else begin
            received_frame[level] <= entry[receive_seq[level][0]].frame_number - 1'b1;
            received_rows[level]  <= RING_W'(receive_row[level]);
          end
        end
      end
      if (present(retire_seq)) begin
        j_base_slot <= entry_slot[retire_seq[0]];
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      load_request |-> !start_pending[chosen] && !address_carry[chosen])
  else $error("row read issued before its address was complete");

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_req_valid && !band_req_ready && !frame_abort |=> frame_abort || band_req_valid && $stable(
      band_req
  ))
  else $error("band read request changed before acceptance");

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_request |-> !flight_full)
  else $error("band rows in flight overflow");

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level_check
    a_request_row_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_row_next[level] == request_row[level] + 1'b1)
    else $error("band request row successor out of step");

    a_read_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_request && chosen == LEVEL_W'(level) |-> row_written[level])
    else $error("band read of a pyramid row not yet written");

    a_row_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        (load_request && chosen == LEVEL_W'(level)) || mark_row[level]
        |-> (RING_W + 1)'(RING_W'(entry[request_seq[level][0]].base[level]
        + RING_W'(request_row[level]) - j_release_ptr[level])) < (RING_W + 1)'(ring_depth(
        level
    )))
    else $error("row placed in a slot not yet released");

    a_retire_finished :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_done && !frame_aborted |-> resident_seq[level] != retire_seq
        || resident_row[level] >= level_rows(
        retire_seq[0], level
    ))
    else $error("frame retired before its rows were resident");

    for (genvar index = 0; index < ENTRIES; index++) begin : g_entry_check
      a_span_covers_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[index] && entry_ready[index]
          |-> level_span(
          index, level
      ) >= level_rows(
          index, level
      ))
      else $error("band cursor span shorter than the frame");
    end

    a_resident_behind_received :
    assert property (@(posedge clk) disable iff (!rst_n)
        resident_seq[level] == receive_seq[level] && present(
        resident_seq[level]
    ) |-> resident_row[level] <= receive_row[level])
    else $error("band row resident before it was received");

    a_next_row_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        resident_next[level] |-> !resident_event[level] && (!present(
        resident_seq[level]
    ) || resident_row[level] >= level_span(
        resident_seq[level][0], level
    )) && present(
        resident_seq[level] + 1'b1
    ))
    else $error("band row of the next frame landed before its cursor could move on");

    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(pending[level]) <= BAND_OUTSTANDING + FILL_DEPTH)
    else $error("band rows in flight miscounted");
  end

  // the interlock only moves forward between aborts
  logic check_abort_q;
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] check_received_frame;
  dof_ring_ptr_t check_received_rows;

  always_ff @(posedge clk) begin
    check_abort_q <= frame_abort;
    check_received_frame <= received_frame;
    check_received_rows <= received_rows;
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_received_check
    logic [FRAME_CNT_W-1:0] received_lead;

    assign received_lead = received_frame[level] - check_received_frame[level];

    a_received_forward :
    assert property (@(posedge clk) disable iff (!rst_n) !check_abort_q && !$isunknown(
        check_received_frame
    ) |-> !received_lead[FRAME_CNT_W-1] &&
        (received_lead != '0 || received_rows[level] >= check_received_rows[level]))
    else $error("level %0d interlock moved back to frame %0d", level, received_frame[level]);

    a_skip_done :
    assert property (@(posedge clk) disable iff (!rst_n) skipped[level] |-> receive_done[level])
    else $error("level %0d interlock past a frame still to be read", level);

    a_skip_ends_at_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_taken && alloc_seq == receive_seq[level] |=> !skipped[level])
    else $error("level %0d interlock held on a dropped frame behind a taken one", level);
  end

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && !frame_aborted |-> entry_valid[retire_seq[0]])
  else $error("frame retired with none in the band");

  a_drained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_drained |-> frame_abort && !band_rsp_valid && (!band_req_valid || !check_abort_q))
  else $error("band traffic after the master drained");

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_cursor_check
    a_cursor_clear_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        (request_seq[level] != alloc_seq || request_row[level] == '0 && !request_loaded[level])
        && (receive_seq[level] != alloc_seq || receive_row[level] == '0)
        && (resident_seq[level] != alloc_seq || resident_row[level] == '0))
    else $error("level %0d cursor holds rows of a frame not in the band", level);
  end

  // Rows of a level are requested in order from row 0 of each frame. A frame
  // cut short or dropped may end on any row, so every such frame lets the
  // next one of each level start early once. The end of a level is the height
  // of the frame that last read it, because the next frame may change the
  // geometry. The frame count of the proof form is not checked.
  localparam int unsigned CHECK_CUT_W = 4;

  logic                                   check_held;
  logic                                   check_fresh;
  logic                                   check_cut_frame;
  logic                                   check_early;
  logic [MAX_LEVELS-1:0][        Y_W-1:0] check_next;
  logic [MAX_LEVELS-1:0][CHECK_CUT_W-1:0] check_cuts;
  logic [  HEIGHT_W-1:0]                  check_height;
  logic [MAX_LEVELS-1:0][   HEIGHT_W-1:0] check_end;

  assign check_fresh = band_req_valid && !check_held && !band_req.prior;
  assign check_height = HEIGHT_W'(level_size(32'(cfg.height), 32'(band_req.level)));
  assign check_cut_frame = front_rows_valid && front_rows != cfg.height || frame_drop;
  assign check_early = check_fresh && band_req.row == '0 && check_next[band_req.level] != '0
      && check_next[band_req.level] != Y_W'(check_end[band_req.level]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_held <= 1'b0;
      check_next <= '0;
      check_cuts <= '0;
      check_end  <= '0;
    end else if (frame_abort) begin
      check_held <= 1'b0;
      check_next <= '0;
      check_cuts <= '0;
      check_end  <= '0;
    end else begin
      check_held <= band_req_valid && !band_req_ready;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        logic [CHECK_CUT_W-1:0] cuts;
        cuts = check_cuts[level];
        if (check_cut_frame && cuts != '1) begin
          cuts = cuts + 1'b1;
        end
        if (check_early && band_req.level == LEVEL_W'(level) && cuts != '0) begin
          cuts = cuts - 1'b1;
        end
        check_cuts[level] <= cuts;
      end
      if (check_fresh) begin
        check_next[band_req.level] <= band_req.row + 1'b1;
        check_end[band_req.level]  <= check_height;
      end
    end
  end

  a_request_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fresh |-> 32'(band_req.level) < 32'(cfg.levels) && band_req.row < Y_W'(check_height)
      && (band_req.row == check_next[band_req.level] || band_req.row == '0
      && (!check_early || check_cuts[band_req.level] != '0)))
  else $error("band read of level %0d row %0d out of order", band_req.level, band_req.row);

  a_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_request |-> entry[request_seq[chosen][0]].reference_ok)
  else $error("band read for a frame without a reference");

  // Prior reads go from row 0 in order, at the address of the map, only in a
  // frame that had a prior_start and within its rows.
  logic check_prior_open;
  logic check_prior_buffer;
  logic check_prior_source;
  logic check_prior_fresh;
  logic [Y_W:0] check_prior_next;
  logic [AXI_ADDR_W-1:0] check_prior_addr;
  int unsigned check_prior_bytes;

  assign check_prior_fresh = band_req_valid && !check_held && band_req.prior;
  assign check_prior_addr = AXI_ADDR_W'(64'(cfg.pyr_base[check_prior_buffer]) + 64'(cfg.prior_offset)
      + 64'(band_req.row) * 64'(cfg.prior_pitch));
  assign check_prior_bytes = (level_size(32'(cfg.width), 32'(cfg.levels) - 1) + 3) / 4 * 16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prior_open   <= 1'b0;
      check_prior_next   <= '0;
      check_prior_buffer <= 1'b0;
      check_prior_source <= 1'b0;
    end else begin
      if (load_request) begin
        check_prior_source <= 1'b0;
      end else if (prior_grant) begin
        check_prior_source <= 1'b1;
      end
      if (frame_abort) begin
        check_prior_open <= 1'b0;
      end else if (prior_start) begin
        check_prior_open   <= 1'b1;
        check_prior_next   <= '0;
        check_prior_buffer <= prior_buffer;
      end else begin
        if (frame_done) begin
          check_prior_open <= 1'b0;
        end
        if (check_prior_fresh) begin
          check_prior_next <= check_prior_next + 1'b1;
        end
      end
    end
  end

  a_prior_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_req_valid |-> band_req.prior == check_prior_source)
  else $error("band read with the prior flag of the other kind of row");

  a_prior_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_prior_fresh |-> check_prior_open && (Y_W + 1)'(band_req.row) == check_prior_next
      && (Y_W + 1)'(band_req.row) < prior_rows)
  else $error("prior read of row %0d out of order or outside its frame", band_req.row);

  a_prior_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_prior_fresh |-> band_req.addr == check_prior_addr
      && 32'(band_req.bytes) == check_prior_bytes)
  else
    $error("prior read of row %0d at %h, %0d bytes", band_req.row, band_req.addr, band_req.bytes);

  // A read that waits is taken before a second read of the other kind.
  logic [1:0] check_j_ahead;
  logic [1:0] check_prior_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_j_ahead     <= '0;
      check_prior_ahead <= '0;
    end else begin
      if (!prior_wanted || prior_grant) begin
        check_j_ahead <= '0;
      end else if (load_request && check_j_ahead != '1) begin
        check_j_ahead <= check_j_ahead + 1'b1;
      end
      if (!j_eligible || load_request) begin
        check_prior_ahead <= '0;
      end else if (prior_grant && check_prior_ahead != '1) begin
        check_prior_ahead <= check_prior_ahead + 1'b1;
      end
    end
  end

  a_prior_wait :
  assert property (@(posedge clk) disable iff (!rst_n) check_j_ahead <= 2'd1)
  else $error("prior read passed over by two J reads");

  a_j_wait :
  assert property (@(posedge clk) disable iff (!rst_n) check_prior_ahead <= 2'd1)
  else $error("J read passed over by two prior reads");

  a_prior_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(prior_grant && load_request))
  else $error("J and prior reads granted in one cycle");
`endif

  // ownership of J slots
`ifndef SYNTHESIS
  localparam int unsigned OWN_SLOTS = 1 << SLOT_W;

  logic [RING_W-1:0] own_placed;
  logic [MAX_LEVELS-1:0][OWN_SLOTS-1:0] own_valid;
  logic [RING_W-1:0] own_counter[MAX_LEVELS][OWN_SLOTS];
  logic [RING_W-1:0] own_previous;
  logic [RING_W-1:0] own_behind;

  assign own_placed   = entry[request_seq[chosen][0]].base[chosen] + RING_W'(request_row[chosen]);
  assign own_previous = own_counter[chosen][request_slot[chosen]];
  assign own_behind   = j_release_ptr[chosen] - own_previous;

  // an abort leaves no frame that reads J, so every slot is free after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid <= '0;
    end else if (frame_abort) begin
      own_valid <= '0;
    end else if (load_request) begin
      own_valid[chosen][request_slot[chosen]]   <= 1'b1;
      own_counter[chosen][request_slot[chosen]] <= own_placed;
    end
  end

  a_slot_owner_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_request && own_valid[chosen][request_slot[chosen]] |-> own_previous == own_placed
      || own_behind != '0 && !own_behind[RING_W-1])
  else $error("band row placed over a J row that sched has not released");

  // A pointer at the base of a frame with no row resident yet also counts the
  // rows that round the previous frame up to that base, which hold no slot.
  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_own_check
    logic [RING_W-1:0] resident_span;

    assign resident_span = j_resident_ptr[level] - j_release_ptr[level];

    a_resident_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        level < int'(cfg.levels) |-> resident_span[RING_W-1]
        || 32'(resident_span) <= 32'(ring_depth(
        level
    )) || resident_row[level] == '0)
    else
      $error(
          "level %0d: J rows resident to %0d, released to %0d, more than the ring holds",
          level,
          j_resident_ptr[level],
          j_release_ptr[level]
      );
  end
`endif

endmodule
