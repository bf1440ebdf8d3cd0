module dof_pyr_writer
  import dof_pkg::*;
#(
    parameter  int unsigned FRAMES  = 2,
    parameter  int unsigned SEQ_W   = 2,
    localparam int unsigned ENTRY_W = $clog2(FRAMES)
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic          [FRAMES-1:0]                                entry_valid,
    input logic          [FRAMES-1:0]                                entry_aborted,
    input logic          [FRAMES-1:0][      SEQ_W-1:0]               entry_seq,
    input dof_ring_ptr_t [FRAMES-1:0]                                entry_base,
    input logic          [FRAMES-1:0][ MAX_LEVELS-1:0][  SLOT_W-1:0] entry_slot,
    input logic          [FRAMES-1:0][   HEIGHT_W-1:0]               entry_height,
    input logic          [FRAMES-1:0]                                entry_height_known,
    input logic          [FRAMES-1:0][   LEVELS_W-1:0]               entry_levels,
    input logic          [FRAMES-1:0][    WIDTH_W-1:0]               entry_width,
    input logic          [FRAMES-1:0][FRAME_CNT_W-1:0]               entry_frame,
    input logic          [FRAMES-1:0][ AXI_ADDR_W-1:0]               entry_buffer_base,
    input logic          [FRAMES-1:0][ MAX_LEVELS-1:0][OFFSET_W-1:0] entry_offset,
    input logic          [FRAMES-1:0][ MAX_LEVELS-1:0][ PITCH_W-1:0] entry_pitch,

    input logic [MAX_LEVELS-1:0][SEQ_W-1:0] level_seq,
    input logic [MAX_LEVELS-1:0]            level_active,
    input logic [MAX_LEVELS-1:0][  Y_W-1:0] level_row,

    input logic          [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] interlock_frame,
    input dof_ring_ptr_t                                   interlock_rows,

    output logic                               read_valid,
    input  logic                               read_ready,
    output dof_word_req_t                      read_req,
    input  logic                               read_rsp_valid,
    input  logic          [WORD_PIX*PIX_W-1:0] read_rdata,

    output logic                             row_write_valid,
    input  logic                             row_write_ready,
    output dof_row_write_t                   row_write,
    output logic                             beat_valid,
    input  logic                             beat_ready,
    output dof_beat_t                        beat,
    input  logic                             row_done_valid,
    // the row number only serves the order check
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_row_done_t                    row_done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [FRAME_CNT_W-1:0] row_done_frame,

    output logic          [MAX_LEVELS-1:0][SEQ_W-1:0] writer_seq,
    output dof_ring_ptr_t                             sent_ptr,
    output dof_ring_ptr_t                             written_ptr
);

  localparam int unsigned WORDS_W = WORD_IDX_W + 1;
  localparam int unsigned WORD_DEPTH = 5;
  localparam int unsigned CREDIT_W = $clog2(WORD_DEPTH + 1);
  localparam int unsigned BEAT_PIX = AXI_DATA_W / 16;
  localparam int unsigned HIGH_W = AXI_ADDR_W - OFFSET_W;

  typedef struct packed {
    logic [WORD_PIX*PIX_W-1:0] data;
    logic                      single;
    logic                      last;
  } word_t;

  typedef struct packed {
    logic [FRAME_CNT_W-1:0] frame;
    logic [LEVEL_W-1:0]     level;
    logic [RING_W-1:0]      count;
  } track_t;

  typedef logic [SLOT_W-1:0] slot_t;

  function automatic logic ahead(logic [SEQ_W-1:0] later, logic [SEQ_W-1:0] earlier);
    logic [SEQ_W-1:0] distance;
    distance = later - earlier;
    return distance == SEQ_W'(1) || distance == SEQ_W'(2);
  endfunction

  // Frame f overwrites the pyramid of frame f-2. The band names per level the
  // pyramid it reads and the rows received from it, and a pyramid it has
  // moved past is free.
  function automatic logic band_clear(logic [FRAME_CNT_W-1:0] frame, logic [Y_W-1:0] row,
                                      logic [FRAME_CNT_W-1:0] band_frame,
                                      logic [RING_W-1:0] band_rows);
    logic [FRAME_CNT_W-1:0] lead;
    lead = band_frame - (frame - FRAME_CNT_W'(2));
    return lead == '0 ? RING_W'(row) < band_rows : !lead[FRAME_CNT_W-1];
  endfunction

  function automatic slot_t next_slot(slot_t slot, int unsigned level);
    return ({1'b0, slot} == (SLOT_W + 1)'(store_rows(STORE_I, level) - 1)) ? '0 : slot + slot_t'(1);
  endfunction

  // per-level row cursor
  logic [MAX_LEVELS-1:0]               active;
  logic [MAX_LEVELS-1:0][     Y_W-1:0] row;
  logic [MAX_LEVELS-1:0][  RING_W-1:0] count;
  logic [MAX_LEVELS-1:0][  SLOT_W-1:0] slot;
  logic [MAX_LEVELS-1:0][OFFSET_W-1:0] address_low;
  logic [MAX_LEVELS-1:0][  HIGH_W-1:0] address_high;
  logic [MAX_LEVELS-1:0]               address_carry;
  logic [MAX_LEVELS-1:0][ PITCH_W-1:0] pitch;
  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] width;
  logic [MAX_LEVELS-1:0]               ready;
  logic [MAX_LEVELS-1:0]               finish;
  logic [MAX_LEVELS-1:0]               start;
  logic [MAX_LEVELS-1:0]               skip;

  // row in progress
  typedef enum logic [1:0] {
    IDLE,
    REQUEST,
    DATA
  } state_e;

  state_e                                   state;
  logic   [                    LEVEL_W-1:0] current;
  logic   [                     SLOT_W-1:0] current_slot;
  logic   [                    WORDS_W-1:0] words;
  logic   [                    WORDS_W-1:0] issued;
  logic                                     single_last;
  logic   [                   CREDIT_W-1:0] credit;
  logic                                     last_beat_done;
  logic   [                    LEVEL_W-1:0] choice;
  logic                                     choice_valid;
  logic                                     discard;
  logic                                     beat_take;
  logic   [                    ENTRY_W-1:0] choice_entry;

  logic                                     track_in_ready;
  logic                                     track_valid;
  track_t                                   track_head;
  logic                                     word_valid;
  word_t                                    word_head;
  word_t                                    word_in;
  logic                                     word_in_ready;
  logic                                     half;
  logic                                     word_pop;
  logic   [                   CREDIT_W-1:0] word_count;
  logic   [$clog2(WRITE_OUTSTANDING+1)-1:0] track_count;
  logic                                     read_fire;

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    localparam int unsigned SHIFT = level;
    logic [ENTRY_W-1:0] entry;
    logic [HEIGHT_W-1:0] height;
    logic present;
    logic cleared;
    logic used;
    logic waiting;
    logic start_armed;
    logic [OFFSET_W:0] start_low;

    assign entry = ENTRY_W'(writer_seq[level]);
    assign height = HEIGHT_W'(({1'b0, entry_height[entry]} + (HEIGHT_W + 1)'((1 << SHIFT) - 1))
        >> SHIFT);
    assign used = LEVELS_W'(level) < entry_levels[entry];
    assign present = ahead(level_seq[level], writer_seq[level]) || row[level] < level_row[level];
    assign cleared = band_clear(
        entry_frame[entry], row[level], interlock_frame[level], interlock_rows[level]
    );
    assign waiting = !active[level] && entry_valid[entry] && entry_seq[entry] == writer_seq[level];
    assign start[level] = waiting && start_armed && used && (ahead(
        level_seq[level], writer_seq[level]
    ) || level_active[level]);
    assign skip[level] = !active[level] && entry_valid[entry]
        && entry_seq[entry] == writer_seq[level] && !used;
    assign finish[level] = active[level] && entry_height_known[entry] && row[level] == height
        && !(state != IDLE && current == LEVEL_W'(level));
    assign ready[level] = active[level] && !finish[level] && present && cleared
        && !address_carry[level];

    // Start one cycle after the entry is seen, so the first row address comes
    // from a register and not from the entry mux and its adder.
    always_ff @(posedge clk) begin
      start_low <= {1'b0, entry_buffer_base[entry][OFFSET_W-1:0]} + {1'b0, entry_offset[entry][level]};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_armed <= 1'b0;
      end else begin
        start_armed <= waiting && !skip[level];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active[level]        <= 1'b0;
        writer_seq[level]    <= '0;
        row[level]           <= '0;
        count[level]         <= '0;
        slot[level]          <= '0;
        address_low[level]   <= '0;
        address_high[level]  <= '0;
        address_carry[level] <= 1'b0;
        pitch[level]         <= '0;
        width[level]         <= '0;
        sent_ptr[level]      <= '0;
      end else begin
        if (start[level]) begin
          active[level] <= 1'b1;
          row[level] <= '0;
          count[level] <= entry_base[entry][level];
          slot[level] <= entry_slot[entry][level];
          {address_carry[level], address_low[level]} <= start_low;
          address_high[level] <= entry_buffer_base[entry][AXI_ADDR_W-1:OFFSET_W];
          pitch[level] <= entry_pitch[entry][level];
          width[level]   <= WIDTH_W'(({1'b0, entry_width[entry]}
              + (WIDTH_W + 1)'((1 << SHIFT) - 1)) >> SHIFT);
        end else if (skip[level] || finish[level]) begin
          active[level]     <= 1'b0;
          writer_seq[level] <= writer_seq[level] + SEQ_W'(1);
        end

        // the upper address bits take the carry one cycle later
        if (address_carry[level] && !start[level]) begin
          address_high[level]  <= address_high[level] + HIGH_W'(1);
          address_carry[level] <= 1'b0;
        end
        if (last_beat_done && current == LEVEL_W'(level)) begin
          row[level] <= row[level] + Y_W'(1);
          count[level] <= count[level] + RING_W'(1);
          slot[level] <= next_slot(slot[level], level);
          {address_carry[level], address_low[level]} <= {1'b0, address_low[level]}
              + (OFFSET_W + 1)'(pitch[level]);
          sent_ptr[level] <= count[level] + RING_W'(1);
        end
      end
    end
  end

  // coarse levels first, their rows are short
  always_comb begin
    choice = '0;
    choice_valid = 1'b0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (ready[level]) begin
        choice = LEVEL_W'(level);
        choice_valid = 1'b1;
      end
    end
  end

  // row request
  logic [WIDTH_W-1:0] choice_width;

  always_comb begin
    choice_width = '0;
    choice_entry = '0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (choice == LEVEL_W'(level)) begin
        choice_width = width[level];
        choice_entry = ENTRY_W'(writer_seq[level]);
      end
    end
  end

  // Rows of a frame caught by an abort still go through the store reads, so
  // the cursors and the ring pointers move as usual, but they reach neither
  // the master nor the response tracker. A row cut by the abort is finished
  // the same way, because the master drops every request and beat while it
  // drains.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (abort) begin
      discard <= 1'b1;
    end else if (state == IDLE && choice_valid && track_in_ready) begin
      discard <= entry_aborted[choice_entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= IDLE;
      current      <= '0;
      current_slot <= '0;
      words        <= '0;
      issued       <= '0;
      single_last  <= 1'b0;
      row_write    <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (choice_valid && track_in_ready) begin
            state <= REQUEST;
            current <= choice;
            current_slot <= slot[choice];
            words <= WORDS_W'((choice_width + WIDTH_W'(WORD_PIX - 1)) >> $clog2(WORD_PIX));
            issued <= '0;
            single_last <= choice_width[$clog2(
                WORD_PIX
            )-1:0] != '0 && choice_width[$clog2(
                WORD_PIX
            )-1:0] <= $clog2(
                WORD_PIX
            )'(BEAT_PIX);
            row_write.addr <= {address_high[choice], address_low[choice]};
            row_write.bytes <= ROW_BYTES_W'({choice_width, 1'b0});
            row_write.level <= choice;
            row_write.row <= row[choice];
          end
        end
        REQUEST: begin
          if (row_write_ready || discard) begin
            state <= DATA;
          end
        end
        DATA: begin
          if (read_fire) begin
            issued <= issued + WORDS_W'(1);
          end
          if (last_beat_done) begin
            state <= IDLE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  assign row_write_valid = state == REQUEST && !discard;

  // word reads, one word ahead of every free entry
  assign read_valid = state == DATA && issued != words && credit != '0;
  assign read_req.write = 1'b0;
  assign read_req.level = current;
  assign read_req.slot = current_slot;
  assign read_req.word = WORD_IDX_W'(issued);
  assign read_fire = read_valid && read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_W'(WORD_DEPTH);
    end else begin
      credit <= credit - CREDIT_W'(read_fire) + CREDIT_W'(word_pop);
    end
  end

  // the last flags follow the reads through the fixed latency
  logic [STORE_READ_LATENCY-1:0] flight_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_last <= '0;
    end else begin
      flight_last <= {
        flight_last[STORE_READ_LATENCY-2:0], read_fire && issued == words - WORDS_W'(1)
      };
    end
  end

  assign word_in.data   = read_rdata;
  assign word_in.last   = flight_last[STORE_READ_LATENCY-1];
  assign word_in.single = flight_last[STORE_READ_LATENCY-1] && single_last;

  dof_fifo #(
      .DEPTH    (WORD_DEPTH),
      .payload_t(word_t)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_rsp_valid),
      .in_ready (word_in_ready),
      .in_data  (word_in),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_head),
      .count    (word_count)
  );

  // beats of eight 16-bit pixels
  always_comb begin
    beat.data = '0;
    for (int pixel = 0; pixel < BEAT_PIX; pixel++) begin
      beat.data[16*pixel+:16] = 16'(word_head.data[(half*BEAT_PIX+pixel)*PIX_W+:PIX_W]);
    end
    beat.last = word_head.last && (half || word_head.single);
  end

  assign beat_valid = word_valid && !discard;
  assign beat_take = word_valid && (beat_ready || discard);
  assign word_pop = beat_take && (half || word_head.single);
  assign last_beat_done = beat_take && beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half <= 1'b0;
    end else if (beat_take) begin
      half <= !word_pop;
    end
  end

  // rows waiting for their write responses
  track_t track_in;
  logic   track_push;
  logic   track_flush;
  logic   abort_q;

  assign track_in.frame = entry_frame[ENTRY_W'(writer_seq[row_write.level])];
  assign track_in.level = row_write.level;
  assign track_in.count = count[row_write.level];
  assign track_push = row_write_valid && row_write_ready;

  // Responses still due when the master halts can return in its first
  // cycles, so the tracker keeps taking them until the abort ends and only
  // then drops the rows whose responses the master withheld.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort;
    end
  end

  assign track_flush = abort_q && !abort;

  dof_fifo_flop #(
      .DEPTH    (WRITE_OUTSTANDING),
      .payload_t(track_t)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (track_flush),
      .in_valid (track_push),
      .in_ready (track_in_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(row_done_valid),
      .out_data (track_head),
      .count    (track_count)
  );

  // the band attributes each row done to its pyramid by this frame number
  assign row_done_frame = track_head.frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_ptr <= '0;
    end else if (row_done_valid) begin
      written_ptr[track_head.level] <= track_head.count + RING_W'(1);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write_valid && !row_write_ready |=> row_write_valid && $stable(
      row_write
  ))
  else $error("row write request dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("pyramid beat dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_req
  ))
  else $error("pyramid read dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_valid |-> word_in_ready)
  else $error("pyramid word buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) row_done_valid |-> track_valid
      && row_done.level == track_head.level)
  else $error("row completion out of order or unexpected");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit) + 32'(word_count) <= WORD_DEPTH)
  else $error("pyramid read credit overflow");

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && abort_q |-> !row_write_valid && !beat_valid)
  else $error("pyramid write offered while an abort drains");

  a_track_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) track_push && !track_flush |-> track_in_ready)
  else $error("row tracker overflow");

  a_track_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) row_done_valid && !track_flush |-> track_valid)
  else $error("row tracker popped while empty");

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_flush |-> !track_push && !row_done_valid)
  else $error("pyramid row event in the cycle its tracker is flushed");

  a_aborted_row_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == REQUEST && entry_aborted[ENTRY_W'(writer_seq[current])] |-> discard)
  else $error("row of an aborted pyramid sent to the master");

  assert property (@(posedge clk) disable iff (!rst_n) track_count <= ($clog2(
      WRITE_OUTSTANDING + 1
  ))'(WRITE_OUTSTANDING))
  else $error("more rows in flight than write responses tracked");

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        state == IDLE && choice_valid && track_in_ready && choice == LEVEL_W'(level)
        |-> band_clear(
        entry_frame[ENTRY_W'(writer_seq[level])],
        row[level],
        interlock_frame[level],
        interlock_rows[level]
    ))
    else $error("pyramid row %0d of level %0d started ahead of the band", row[level], level);

    assert property (@(posedge clk) disable iff (!rst_n)
        state == IDLE && choice_valid && track_in_ready && choice == LEVEL_W'(level)
        |-> ahead(
        level_seq[level], writer_seq[level]
    ) || row[level] < level_row[level])
    else $error("pyramid row of level %0d started before it was stored", level);
  end
`endif

endmodule
