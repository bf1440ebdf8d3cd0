module dof_band
  import dof_pkg::*;
#(
    parameter type read_req_t = dof_read_req_t,
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type row_done_t = dof_row_done_t,
    parameter type window_req_t = dof_window_req_t,
    parameter type frame_t = dof_frame_t
) (
    input logic clk,
    input logic rst_n,

    // geometry, levels and the pyramid layout are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // frames in back-end order, the oldest retired by frame_done
    input  logic                         frame_valid,
    output logic                         frame_ready,
    input  frame_t                       frame,
    input  dof_ring_ptr_t                frame_base,
    input  logic          [HEIGHT_W-1:0] frame_rows,
    input  logic                         frame_done,
    input  logic                         frame_aborted,
    input  logic                         frame_abort,
    input  logic                         axi_drained,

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
    input logic      [   LEVELS_W-1:0] pyr_levels,
    input logic                        pyr_done_valid,
    input row_done_t                   pyr_done,

    // band reads
    output logic      band_req_valid,
    input  logic      band_req_ready,
    output read_req_t band_req,
    input  logic      band_rsp_valid,
    output logic      band_rsp_ready,
    input  read_rsp_t band_rsp,
    input  row_done_t band_rsp_tag,

    // J window port of the warp
    input  logic                                                       j_window_valid,
    input  window_req_t                                                j_window_req,
    output logic                                                       j_window_rsp_valid,
    output logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] j_window_rsp
);

  localparam int unsigned SEQ_W = 2;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned ROW_W = Y_W + 1;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_PORTS = 2;
  localparam int unsigned WORD_W = WORD_PIX * PIX_W;
  localparam int unsigned BEAT_PIX = AXI_DATA_W / 16;
  localparam int unsigned WORD_BYTES = WORD_PIX * 2;
  localparam int unsigned PIX_SHIFT = $clog2(WORD_PIX);
  localparam int unsigned BLOCK_WORDS = ROW_ALIGN / WORD_BYTES;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_WORDS);
  localparam int unsigned PENDING_W = $clog2(BAND_OUTSTANDING + FILL_DEPTH + 2);
  localparam int unsigned MOD_W = RING_W + SLOT_W;
  localparam int unsigned STEP_W = $clog2(RING_W + 2);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    logic [FRAME_CNT_W-1:0] frame_number;
    logic                   reference_ok;
    logic                   buffer;
    dof_ring_ptr_t          base;
    row_t [MAX_LEVELS-1:0]  height;
    row_t [MAX_LEVELS-1:0]  span;
    seq_t                   seq;
  } entry_t;

  typedef struct packed {
    seq_t                  seq;
    logic [LEVEL_W-1:0]    level;
    logic [SLOT_W-1:0]     slot;
    logic [Y_W-1:0]        row;
    logic [WORD_IDX_W-1:0] last_word;
    logic [WORD_IDX_W-1:0] end_word;
  } flight_t;

  typedef struct packed {
    seq_t                  seq;
    logic [LEVEL_W-1:0]    level;
    logic [SLOT_W-1:0]     slot;
    logic [WORD_IDX_W-1:0] word;
    logic                  row_end;
    logic [WORD_W-1:0]     data;
  } fill_t;

  function automatic logic [SLOT_W:0] ring_depth(int unsigned level);
    return (SLOT_W + 1)'(store_rows(STORE_J, level));
  endfunction

  // frame entries, placed by sequence parity
  entry_t [ENTRIES-1:0] entry;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_ready;
  logic [ENTRIES-1:0][MAX_LEVELS-1:0][SLOT_W-1:0] entry_slot;
  seq_t alloc_seq;
  seq_t retire_seq;

  // The master holds the abort until every outstanding read has drained, and
  // discards their beats, so the band flushes for exactly that long.
  logic flushing;

  assign flushing = frame_abort;

  function automatic logic present(seq_t seq);
    return entry_valid[seq[0]] && entry_ready[seq[0]] && entry[seq[0]].seq == seq;
  endfunction

  function automatic row_t rows_at(logic [HEIGHT_W-1:0] rows, int unsigned level);
    return row_t'((32'(rows) + (1 << level) - 1) >> level);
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

  // Base slots are kept beside the counters, as the slot of the last base
  // plus the rows since, reduced by restoring subtraction one step a cycle.
  // Ring counters wrap at 2^16, which no ring depth divides, so taking the
  // base counter modulo the depth would move the slots at the wrap.
  logic mod_busy;
  logic [STEP_W-1:0] mod_step;
  logic [MAX_LEVELS-1:0][RING_W:0] remainder;
  dof_ring_ptr_t last_base;
  logic [MAX_LEVELS-1:0][SLOT_W-1:0] last_slot;
  logic accept_frame;

  // A frame offered during an abort is in flight, so it is taken and dropped.
  assign frame_ready  = flushing || (!mod_busy && !entry_valid[alloc_seq[0]]);
  assign accept_frame = frame_valid && frame_ready && !flushing;

  // The final row count of a truncated frame can arrive while the frame still
  // waits to be taken, so it is held until then.
  logic held_valid;
  logic [HEIGHT_W-1:0] held_rows;
  logic [HEIGHT_W-1:0] accept_rows;
  seq_t newest_seq;
  logic newest_index;
  logic rows_update;
  row_t [MAX_LEVELS-1:0] issued_rows;

  assign accept_rows = front_rows_valid ? front_rows : held_valid ? held_rows : frame_rows;
  assign newest_seq = alloc_seq - 1'b1;
  assign newest_index = newest_seq[0];
  assign rows_update = front_rows_valid && !flushing && !frame_valid
      && entry_valid[newest_index] && entry[newest_index].seq == newest_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_rows  <= '0;
    end else if (flushing || accept_frame) begin
      held_valid <= 1'b0;
    end else if (front_rows_valid && frame_valid) begin
      held_valid <= 1'b1;
      held_rows  <= front_rows;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_ready <= '0;
      alloc_seq <= '0;
      retire_seq <= '0;
      mod_busy <= 1'b0;
      mod_step <= '0;
    end else if (frame_abort) begin
      entry_valid <= '0;
      entry_ready <= '0;
      retire_seq <= alloc_seq;
      mod_busy <= 1'b0;
    end else begin
      if (accept_frame) begin
        entry_valid[alloc_seq[0]] <= 1'b1;
        entry_ready[alloc_seq[0]] <= 1'b0;
        alloc_seq <= alloc_seq + 1'b1;
        mod_busy <= 1'b1;
        mod_step <= STEP_W'(RING_W + 1);
      end else if (mod_busy) begin
        if (mod_step == '0) begin
          mod_busy <= 1'b0;
          entry_ready[alloc_seq[0]^1'b1] <= 1'b1;
        end else begin
          mod_step <= mod_step - 1'b1;
        end
      end
      // aborted frames were dropped at the abort
      if (frame_done && !frame_aborted) begin
        entry_valid[retire_seq[0]] <= 1'b0;
        entry_ready[retire_seq[0]] <= 1'b0;
        retire_seq <= retire_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_frame) begin
      entry[alloc_seq[0]].frame_number <= frame.frame;
      entry[alloc_seq[0]].reference_ok <= frame.reference_ok;
      entry[alloc_seq[0]].buffer <= frame.buffer;
      entry[alloc_seq[0]].base <= frame_base;
      entry[alloc_seq[0]].seq <= alloc_seq;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        entry[alloc_seq[0]].height[level] <= rows_at(accept_rows, level);
        entry[alloc_seq[0]].span[level]   <= rows_at(accept_rows, level);
      end
      for (int level = 0; level < MAX_LEVELS; level++) begin
        remainder[level] <= (RING_W + 1)'(last_slot[level]) +
            (RING_W + 1)'(RING_W'(frame_base[level] - last_base[level]));
      end
    end else if (mod_busy) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (mod_step != '0) begin
          logic [MOD_W-1:0] divisor;
          divisor = MOD_W'(ring_depth(level)) << (mod_step - 1'b1);
          if (MOD_W'(remainder[level]) >= divisor) begin
            remainder[level] <= remainder[level] - (RING_W + 1)'(divisor);
          end
        end else begin
          entry_slot[alloc_seq[0]^1'b1][level] <= SLOT_W'(remainder[level]);
        end
      end
    end

    // truncation of the newest frame
    if (rows_update) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        entry[newest_index].height[level] <= rows_at(front_rows, level);
        if (issued_rows[level] > rows_at(front_rows, level)) begin
          entry[newest_index].span[level] <= issued_rows[level];
        end else begin
          entry[newest_index].span[level] <= rows_at(front_rows, level);
        end
      end
    end
  end

  // last base and its slot, taken once the reduction is done so that an abort
  // part way leaves the pair as it was
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_base <= '0;
      last_slot <= '0;
    end else if (!frame_abort && !accept_frame && mod_busy && mod_step == '0) begin
      last_base <= entry[alloc_seq[0]^1'b1].base;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        last_slot[level] <= SLOT_W'(remainder[level]);
      end
    end
  end

  // cursors per level: next row to request, to receive and to make resident
  seq_t [MAX_LEVELS-1:0] request_seq;
  row_t [MAX_LEVELS-1:0] request_row;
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
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_abort     (frame_abort),
      .pyr_start       (pyr_start),
      .pyr_frame       (pyr_frame),
      .pyr_levels      (pyr_levels),
      .front_rows_valid(front_rows_valid),
      .front_rows      (front_rows),
      .pyr_done_valid  (pyr_done_valid),
      .pyr_done        (pyr_done),
      .query_frame     (query_frame),
      .query_row       (query_row),
      .query_written   (row_written)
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
          !start_pending[level] && !address_carry[level] &&
          request_row[level] < level_rows(request_seq[level][0], level) && (RING_W + 1)'(ahead) <
          (RING_W + 1)'(ring_depth(level)) && !request_step[level] && !front_rows_valid;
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
      row_open[level] = row_open_q[level] && !flushing;
      read_wanted[level] = wanted_q[level] && !flushing;

      // rows of a frame without a reference are resident at once
      mark_row[level] = row_open[level] && !entry[request_seq[level][0]].reference_ok
          && pending[level] == '0
          && receive_seq[level] == request_seq[level] && receive_row[level] == request_row[level]
          && resident_seq[level] == request_seq[level] && resident_row[level] == request_row[level];
    end
  end

  // one read a cycle, levels in rotation
  logic [LEVEL_W-1:0] rotate;
  logic load_request;
  logic [LEVEL_W-1:0] chosen;
  logic flight_full;
  logic [$clog2(BAND_OUTSTANDING+1)-1:0] flight_count;

  assign flight_full = 32'(flight_count) >= BAND_OUTSTANDING;

  always_comb begin
    load_request = 1'b0;
    chosen = '0;
    for (int offset = MAX_LEVELS - 1; offset >= 0; offset--) begin
      int unsigned level;
      level = 32'(rotate) + 32'(offset);
      if (level >= MAX_LEVELS) begin
        level -= MAX_LEVELS;
      end
      if (level < MAX_LEVELS && read_wanted[level]) begin
        load_request = 1'b1;
        chosen = LEVEL_W'(level);
      end
    end
    load_request = load_request && !flight_full && (!band_req_valid || band_req_ready);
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
        issued_rows[level] = request_row[level] + row_t'(request_step[level]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_req_valid <= 1'b0;
      rotate <= '0;
    end else if (frame_abort) begin
      band_req_valid <= 1'b0;
    end else begin
      if (load_request) begin
        band_req_valid <= 1'b1;
        rotate <= (32'(chosen) + 1 == MAX_LEVELS) ? '0 : chosen + 1'b1;
      end else if (band_req_ready) begin
        band_req_valid <= 1'b0;
      end
    end
  end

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
      width = WIDTH_W'((32'(cfg.width) + (1 << level) - 1) >> level);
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
      band_req.level <= chosen;
      band_req.row   <= Y_W'(request_row[chosen]);
    end
  end

  // rows in flight, in request order
  flight_t flight_in;
  flight_t flight_head;
  flight_t unused_flight;
  logic flight_pop;

  always_comb begin
    flight_in.seq = request_seq[chosen];
    flight_in.level = chosen;
    flight_in.slot = request_slot[chosen];
    flight_in.row = Y_W'(request_row[chosen]);
    flight_in.last_word = level_last_word[chosen];
    flight_in.end_word = level_end_word[chosen];
  end

  dof_band_fill #(
      .DEPTH    (BAND_OUTSTANDING),
      .payload_t(flight_t)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame_abort),
      .push     (load_request),
      .push_data(flight_in),
      .pop      ({1'b0, flight_pop}),
      .head     (flight_head),
      .second   (unused_flight),
      .count    (flight_count)
  );

  // beats to store words
  logic beat_half;
  logic [WORD_IDX_W-1:0] word_index;
  logic [BEAT_PIX-1:0][PIX_W-1:0] first_half;
  logic [BEAT_PIX-1:0][PIX_W-1:0] second_half;
  logic beat_fire;
  logic fill_push;
  fill_t fill_in;
  fill_t fill_head;
  fill_t fill_second;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic [1:0] fill_pop;

  always_comb begin
    for (int pixel = 0; pixel < BEAT_PIX; pixel++) begin
      second_half[pixel] = band_rsp.data[pixel*16+:PIX_W];
    end
  end

  assign band_rsp_ready = flushing || !beat_half || 32'(fill_count) < FILL_DEPTH;
  assign beat_fire = band_rsp_valid && band_rsp_ready && !flushing;
  assign fill_push = beat_fire && beat_half && word_index <= flight_head.last_word;
  assign flight_pop = beat_fire && beat_half && word_index == flight_head.end_word;

  assign fill_in.seq = flight_head.seq;
  assign fill_in.level = flight_head.level;
  assign fill_in.slot = flight_head.slot;
  assign fill_in.word = word_index;
  assign fill_in.row_end = word_index == flight_head.last_word;
  assign fill_in.data = {second_half, first_half};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_half  <= 1'b0;
      word_index <= '0;
    end else if (frame_abort || flushing) begin
      beat_half  <= 1'b0;
      word_index <= '0;
    end else if (beat_fire) begin
      beat_half <= !beat_half;
      if (beat_half) begin
        word_index <= (word_index == flight_head.end_word) ? '0 : word_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !beat_half) begin
      first_half <= second_half;
    end
  end

  // fill buffer, written to the store only while the warp reads nothing
  dof_band_fill #(
      .DEPTH    (FILL_DEPTH),
      .payload_t(fill_t)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame_abort),
      .push     (fill_push),
      .push_data(fill_in),
      .pop      (fill_pop),
      .head     (fill_head),
      .second   (fill_second),
      .count    (fill_count)
  );

  logic [FILL_PORTS-1:0] word_valid;
  logic [FILL_PORTS-1:0] word_ready;
  dof_word_req_t [FILL_PORTS-1:0] word_req;
  logic [FILL_PORTS-1:0][WORD_W-1:0] word_wdata;
  logic [FILL_PORTS-1:0] unused_rsp_valid;
  logic [FILL_PORTS-1:0][WORD_W-1:0] unused_rdata;
  logic fill_free;

  // A second word goes along only when the first does not end a row. The
  // first port always wins its bank because the window port is idle.
  assign fill_free = !j_window_valid && !flushing && !frame_abort;
  assign word_valid[0] = fill_free && fill_count != '0;
  assign word_valid[1] = fill_free && 32'(fill_count) >= 2 && !fill_head.row_end;

  always_comb begin
    word_req[0].write = 1'b1;
    word_req[0].level = fill_head.level;
    word_req[0].slot = fill_head.slot;
    word_req[0].word = fill_head.word;
    word_wdata[0] = fill_head.data;
    word_req[1].write = 1'b1;
    word_req[1].level = fill_second.level;
    word_req[1].slot = fill_second.slot;
    word_req[1].word = fill_second.word;
    word_wdata[1] = fill_second.data;
  end

  assign fill_pop = (word_valid[0] && word_ready[0]) ?
      2'(1) + 2'(word_valid[1] && word_ready[1]) : 2'(0);

  dof_line_store #(
      .KIND (STORE_J),
      .PIX_W(PIX_W),
      .PORTS(FILL_PORTS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (j_window_valid),
      .window_req      (j_window_req),
      .window_rsp_valid(j_window_rsp_valid),
      .window_rsp      (j_window_rsp),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word_req        (word_req),
      .word_wdata      (word_wdata),
      .word_rsp_valid  (unused_rsp_valid),
      .word_rdata      (unused_rdata)
  );

  // Row events per level. A row requested before its frame was cut short
  // can land after the frame has retired, and then counts for no cursor. The
  // first row of the next frame can land in the cycle in which a cursor moves
  // on to it, and then counts there.
  logic [MAX_LEVELS-1:0] received_event;
  logic [MAX_LEVELS-1:0] resident_event;
  logic [MAX_LEVELS-1:0] received_next;
  logic [MAX_LEVELS-1:0] resident_next;
  logic [MAX_LEVELS-1:0] head_landed;
  logic [MAX_LEVELS-1:0] second_landed;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      head_landed[level] = fill_pop != '0 && fill_head.row_end && 32'(fill_head.level) == level;
      second_landed[level] = fill_pop == 2'd2 && fill_second.row_end
          && 32'(fill_second.level) == level;
      received_event[level] = mark_row[level] || (fill_push && fill_in.row_end
          && 32'(flight_head.level) == level && flight_head.seq == receive_seq[level]);
      resident_event[level] = mark_row[level]
          || (head_landed[level] && fill_head.seq == resident_seq[level])
          || (second_landed[level] && fill_second.seq == resident_seq[level]);
      received_next[level] = fill_push && fill_in.row_end && 32'(flight_head.level) == level
          && flight_head.seq == receive_seq[level] + 1'b1;
      resident_next[level] = (head_landed[level] && fill_head.seq == resident_seq[level] + 1'b1)
          || (second_landed[level] && fill_second.seq == resident_seq[level] + 1'b1);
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
        if (!request_loaded[level]) begin
          if (present(request_seq[level])) begin
            request_loaded[level] <= 1'b1;
            request_row[level] <= '0;
          end
        end else if (request_step[level]) begin
          request_row[level] <= request_row[level] + 1'b1;
        end else if ((request_row[level] >= level_span(
                request_seq[level][0], level
            ) || !present(
                request_seq[level]
            )) && present(
                request_seq[level] + 1'b1
            )) begin
          request_seq[level] <= request_seq[level] + 1'b1;
          request_loaded[level] <= 1'b0;
        end

        if (received_event[level]) begin
          receive_row[level] <= receive_row[level] + 1'b1;
        end else if ((!present(
                receive_seq[level]
            ) || receive_row[level] >= level_span(
                receive_seq[level][0], level
            )) && present(
                receive_seq[level] + 1'b1
            )) begin
          receive_seq[level] <= receive_seq[level] + 1'b1;
          receive_row[level] <= row_t'(received_next[level]);
        end

        if (resident_event[level]) begin
          resident_row[level] <= resident_row[level] + 1'b1;
        end else if ((!present(
                resident_seq[level]
            ) || resident_row[level] >= level_span(
                resident_seq[level][0], level
            )) && present(
                resident_seq[level] + 1'b1
            )) begin
          resident_seq[level] <= resident_seq[level] + 1'b1;
          resident_row[level] <= row_t'(resident_next[level]);
        end

        pending[level] <= pending[level] + PENDING_W'(load_request && 32'(chosen) == level)
            - PENDING_W'(head_landed[level]) - PENDING_W'(second_landed[level]);
      end
    end
  end

  // Read address and slot of the next row. The buffer base of a new frame is
  // picked a cycle before the offset is added, and the upper address bits
  // take the carry of the lower 32 a cycle after that. A level opens no row
  // while either is pending, which costs a cycle per row and two per frame.
  logic [MAX_LEVELS-1:0][AXI_ADDR_W-1:0] start_base;
  logic [MAX_LEVELS-1:0][OFFSET_W:0] low_sum;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (start_pending[level]) begin
        low_sum[level] = {1'b0, start_base[level][OFFSET_W-1:0]}
            + {1'b0, cfg.pyr_level_offset[level]};
      end else begin
        low_sum[level] = {1'b0, request_addr[level][OFFSET_W-1:0]}
            + (OFFSET_W + 1)'(cfg.pyr_pitch[level]);
      end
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
      start_base[level] <= cfg.pyr_base[!entry[request_seq[level][0]].buffer];
      if (!request_loaded[level]) begin
        request_slot[level] <= entry_slot[request_seq[level][0]][level];
      end
      if (start_pending[level]) begin
        request_addr[level] <= {
          start_base[level][AXI_ADDR_W-1:OFFSET_W], low_sum[level][OFFSET_W-1:0]
        };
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

  // Reported pointers hold while their frame is gone. An abort leaves no
  // frame that reads J, so the interlock then names the newest pyramid as
  // read in full, and no pyramid write waits on the band.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_resident_ptr <= '0;
      received_frame <= '0;
      received_rows <= '0;
      j_base_slot <= '0;
    end else if (frame_abort) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        received_frame[level] <= pyr_start ? pyr_frame : newest_pyramid;
        received_rows[level]  <= '0;
      end
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        if (present(resident_seq[level])) begin
          if (resident_row[level] > level_rows(resident_seq[level][0], level)) begin
            j_resident_ptr[level] <= entry[resident_seq[level][0]].base[level] +
                RING_W'(level_rows(resident_seq[level][0], level));
          end else begin
            j_resident_ptr[level] <= entry[resident_seq[level][0]].base[level]
                + RING_W'(resident_row[level]);
          end
        end
        if (present(receive_seq[level])) begin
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
  // bases run forward from the first one after reset
  logic base_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_taken <= 1'b0;
    end else if (accept_frame) begin
      base_taken <= 1'b1;
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_base_check
    assert property (@(posedge clk) disable iff (!rst_n)
        accept_frame && base_taken
        |-> RING_W'(frame_base[level] - last_base[level]) < RING_W'(1 << (RING_W - 1)))
    else $error("level %0d frame base behind the last one", level);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      load_request |-> !start_pending[chosen] && !address_carry[chosen])
  else $error("row read issued before its address was complete");

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_abort)
      band_req_valid && !band_req_ready |=> band_req_valid && $stable(
      band_req
  ))
  else $error("band read request changed before acceptance");

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> flight_count != '0 && band_rsp_tag.level == flight_head.level
      && band_rsp_tag.row == flight_head.row)
  else $error("band response for a row not in flight");

  a_response_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> band_rsp.last == (beat_half && word_index == flight_head.end_word))
  else $error("band response last beat off the row end");

  a_padding_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_request |-> flight_in.end_word >= flight_in.last_word
      && 32'(flight_in.end_word - flight_in.last_word) < BLOCK_WORDS
      && (32'(flight_in.end_word) & (BLOCK_WORDS - 1)) == BLOCK_WORDS - 1)
  else $error("band read padding past the 64-byte block of the row end");

  a_row_end_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_pop |-> flight_head.end_word > flight_head.last_word || fill_in.row_end)
  else $error("band read retired without its row end");

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid != '0 |-> !j_window_valid)
  else $error("fill written while the warp reads J");

  a_fill_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!word_valid[0] || word_ready[0]) && (!word_valid[1] || word_ready[1]))
  else $error("fill word refused in a free cycle");

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_request |-> !flight_full)
  else $error("band rows in flight overflow");

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level_check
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

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_done && !frame_aborted |-> entry_valid[retire_seq[0]])
  else $error("frame retired with none in the band");

  a_drained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_drained |-> frame_abort && !band_rsp_valid && !band_req_valid)
  else $error("band traffic after the master drained");

  a_rows_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_rows_valid && frame_valid |-> !held_valid)
  else $error("final row counts of two frames held at once");

`endif

endmodule
