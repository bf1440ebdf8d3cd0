module tb;
  import dof_pkg::*;

  localparam int unsigned LEVELS = 4;
  localparam int unsigned MAX_FRAMES = 8;
  localparam int unsigned MAX_WORDS = 400000;
  localparam int unsigned LAG = 6;
  localparam logic [MAX_FRAMES-1:0] REFERENCE = 8'b1111_1010;
  localparam logic [AXI_ADDR_W-1:0] BUFFER_BASE0 = 40'h00_0010_0000;
  localparam logic [AXI_ADDR_W-1:0] BUFFER_BASE1 = 40'h00_0080_0000;
  // below and above 4 GB, so that level and map addresses carry into bit 32
  localparam logic [AXI_ADDR_W-1:0] HIGH_BASE0 = 40'h00_ffff_8000;
  localparam logic [AXI_ADDR_W-1:0] HIGH_BASE1 = 40'h01_0070_0000;

  typedef struct {
    logic [LEVEL_W-1:0] level;
    logic [Y_W-1:0]     row;
    int unsigned        buffer;
    int unsigned        frame;
    int unsigned        due;
  } done_event_t;

  typedef struct {
    dof_read_req_t request;
    int unsigned   due;
  } read_t;

  logic clk;
  logic rst_n;
  dof_cfg_t cfg;

  logic frame_valid;
  logic frame_ready;
  dof_front_t frame;
  logic frame_done;
  logic frame_aborted;
  logic frame_abort;
  logic frame_drop;
  logic axi_drained;
  logic front_rows_valid;
  logic [HEIGHT_W-1:0] front_rows;
  dof_ring_ptr_t j_release_ptr;
  dof_ring_ptr_t j_resident_ptr;
  logic [MAX_LEVELS-1:0][SLOT_W-1:0] j_base_slot;
  logic [MAX_LEVELS-1:0][FRAME_CNT_W-1:0] received_frame;
  dof_ring_ptr_t received_rows;
  logic pyr_start;
  logic [FRAME_CNT_W-1:0] pyr_frame;
  logic pyr_done_valid;
  dof_row_done_t pyr_done;
  logic [FRAME_CNT_W-1:0] pyr_done_frame;
  logic band_req_valid;
  logic band_req_ready;
  dof_read_req_t band_req;
  logic band_rsp_valid;
  logic band_rsp_ready;
  dof_read_rsp_t band_rsp;
  dof_row_done_t band_rsp_tag;
  logic j_window_valid;
  dof_window_req_t j_window_req;
  logic j_window_rsp_valid;
  logic [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] j_window_rsp;
  logic prior_start;
  logic prior_buffer;
  logic prior_release;
  logic prior_beat_valid;
  dof_prior_beat_t prior_beat;

  dof_band dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (frame),
      .frame_done        (frame_done),
      .frame_aborted     (frame_aborted),
      .frame_abort       (frame_abort),
      .frame_drop        (frame_drop),
      .axi_drained       (axi_drained),
      .front_rows_valid  (front_rows_valid),
      .front_rows        (front_rows),
      .j_release_ptr     (j_release_ptr),
      .j_resident_ptr    (j_resident_ptr),
      .j_base_slot       (j_base_slot),
      .received_frame    (received_frame),
      .received_rows     (received_rows),
      .pyr_start         (pyr_start),
      .pyr_frame         (pyr_frame),
      .pyr_done_valid    (pyr_done_valid),
      .pyr_done          (pyr_done),
      .pyr_done_frame    (pyr_done_frame),
      .band_req_valid    (band_req_valid),
      .band_req_ready    (band_req_ready),
      .band_req          (band_req),
      .band_rsp_valid    (band_rsp_valid),
      .band_rsp_ready    (band_rsp_ready),
      .band_rsp          (band_rsp),
      .band_rsp_tag      (band_rsp_tag),
      .prior_start       (prior_start),
      .prior_buffer      (prior_buffer),
      .prior_release     (prior_release),
      .prior_beat_valid  (prior_beat_valid),
      .prior_beat        (prior_beat),
      .j_window_valid    (j_window_valid),
      .j_window_req      (j_window_req),
      .j_window_rsp_valid(j_window_rsp_valid),
      .j_window_rsp      (j_window_rsp)
  );

  // model pyramids and the memory behind the read client
  logic [31:0] pyramid_words[MAX_WORDS];
  int unsigned frames;
  int unsigned total;
  bit reference[MAX_FRAMES];
  int unsigned front_rows_of[MAX_FRAMES];
  int unsigned ring_start;
  int unsigned width;
  int unsigned height;
  int unsigned frame_offset[MAX_FRAMES];
  int unsigned level_offset[LEVELS];
  logic [15:0] memory[logic [AXI_ADDR_W-1:0]];
  int row_owner[2][LEVELS][$];
  bit row_done_flag[2][LEVELS][$];
  done_event_t done_queue[$];
  read_t read_queue[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads;
  int unsigned rows_checked;
  int unsigned prefilled;
  int back_frame;
  int front_frame;
  bit check_pending;
  dof_window_req_t check_req;
  int unsigned seed;
  int unsigned levels;
  int cut_frame;
  int unsigned cut_rows;
  int unsigned cut_gap;
  int unsigned done_latency;
  int front_ended;

  // An abort hits back frame abort_frame after abort_rows of its level-0
  // rows, once the next frame has started, and ends both. With abort_error it
  // comes from a failed beat in the middle of the read of level-0 row
  // abort_rows or a later one, taken after the next frame has started, and
  // the master drops the later beats. With abort_at_read it lands in the
  // first cycle in which a fresh read is presented after that point, and the
  // drain ends in that same cycle, as the master's does when nothing is
  // outstanding.
  int abort_frame;
  int unsigned abort_rows;
  bit abort_error;
  bit abort_at_read;
  bit abort_armed;
  dof_read_req_t armed_request;
  bit abort_seen;
  bit abort_over;
  bit aborted_frame[MAX_FRAMES];
  int unsigned aborted_reads;

  // Frame drop_frame is dropped while pending, when the next frame starts
  // before the back end has taken it. Its reads may still be in flight. With
  // drop_count above 1, the frames after it up to drop_count in all are
  // one-row frames started back to back, each dropped by the start of the
  // next, and drop_first_short makes drop_frame one of them. Their pyramid
  // rows are written behind the starts, in order, with at most two frames
  // open in the pyramid writer. With drop_latency the reads of drop_frame
  // answer that many cycles late, and it is dropped only once one has been
  // taken.
  int drop_frame;
  int unsigned drop_count;
  bit drop_first_short;
  int unsigned drop_latency;
  int unsigned drop_gap;
  int unsigned drop_reads;
  int unsigned drops_unready;
  bit dropped[MAX_FRAMES];
  bit short_drop[MAX_FRAMES];
  bit rows_written[MAX_FRAMES];

  // With prior, every frame with a reference reads the prior map that the
  // frame before it left in the other buffer, written here just before its
  // prior_start. The scheduler side releases each row a random 0 to
  // release_late cycles after its last beat. Reads of rows past the end of a
  // cut frame answer after stale_latency cycles, so that they can still be in
  // flight when a later frame starts on the map. With abort_prior the abort or
  // the failed beat hits a prior read of row abort_prior_row or later.
  bit prior_on;
  bit high_base;
  int unsigned release_late;
  int unsigned stale_latency;
  bit abort_prior;
  int unsigned abort_prior_row;
  logic [AXI_ADDR_W-1:0] buffer_base[2];
  bit prior_use[MAX_FRAMES];
  int unsigned prior_offset;
  int unsigned prior_pitch;
  int prior_frame;
  bit prior_open;
  int unsigned prior_next_read;
  int unsigned prior_received;
  int unsigned prior_released;
  int unsigned prior_beat_index;
  int unsigned prior_due[$];
  int unsigned prior_reads;
  int unsigned prior_rows_checked;
  int unsigned prior_beats_checked;
  int unsigned prior_most_held;
  int unsigned prior_stale_reads;
  int unsigned prior_rows_answered;
  int unsigned prior_rows_late;
  int unsigned prior_rows_between;
  int prior_read_frame[$];
  int unsigned prior_next_frame_reads;

  // rows received of a frame, fewer for one cut short or aborted
  function automatic int unsigned rows_of(int unsigned frame_number);
    if (int'(frame_number) == cut_frame) return cut_rows;
    return front_rows_of[frame_number];
  endfunction

  function automatic int unsigned level_size(int unsigned size, int unsigned level);
    return (size + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned pitch(int unsigned level);
    return (level_size(width, level) * 2 + 63) / 64 * 64;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] row_addr(int unsigned buffer, int unsigned level,
                                                     int unsigned row);
    return buffer_base[buffer] + AXI_ADDR_W'(level_offset[level]) + AXI_ADDR_W'(row * pitch(level));
  endfunction

  // prior map of the coarsest level
  function automatic int unsigned map_width();
    return level_size(width, levels - 1);
  endfunction

  function automatic int unsigned map_beats();
    return (map_width() + PRIOR_BEAT_WORDS - 1) / PRIOR_BEAT_WORDS;
  endfunction

  function automatic int unsigned map_rows(int unsigned frame_number);
    return level_size(rows_of(frame_number), levels - 1);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] map_addr(int unsigned buffer, int unsigned row);
    return buffer_base[buffer] + AXI_ADDR_W'(prior_offset) + AXI_ADDR_W'(row * prior_pitch);
  endfunction

  function automatic int unsigned pixel(int unsigned frame_number, int unsigned level,
                                        int unsigned row, int unsigned column);
    return pyramid_words[frame_offset[frame_number%frames]+level_offset_pixels(level)+
                         row*level_size(width, level)+column];
  endfunction

  function automatic int unsigned level_offset_pixels(int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned index = 0; index < level; index++) begin
      offset += level_size(width, index) * level_size(height, index);
    end
    return offset;
  endfunction

  // row count of a frame base without the wrap of the ring counters
  function automatic int unsigned full_base(int unsigned frame_number, int unsigned level);
    int unsigned base;
    base = ring_start;
    for (int unsigned index = 0; index < frame_number; index++) begin
      base += (level_size(rows_of(index), level) + 7) / 8 * 8;
    end
    return base;
  endfunction

  function automatic int unsigned base_of(int unsigned frame_number, int unsigned level);
    return full_base(frame_number, level) % (1 << RING_W);
  endfunction

  function automatic bit received_ok(int unsigned level, int pyramid, int unsigned row);
    logic signed [FRAME_CNT_W-1:0] ahead;
    ahead = received_frame[level] - FRAME_CNT_W'(pyramid);
    return ahead > 0 || (ahead == 0 && received_rows[level] > RING_W'(row));
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Front end: pyramid rows after the first interlock, row-done events later.
  // A level-l row is written once the level-0 rows under its filter taps are
  // in, as the pyramid filter does.
  task automatic write_pyramid(int unsigned frame_number);
    if (drop_frame >= 0 && int'(frame_number) == drop_frame + 1) begin
      wait (back_frame + 2 >= int'(frame_number));
      if (drop_latency != 0 && !short_drop[drop_frame]) wait (drop_reads != 0);
      pulse_drop();
    end else if (drop_frame >= 0 && int'(frame_number) > drop_frame + 1
        && int'(frame_number) <= drop_frame + int'(drop_count)) begin
      pulse_drop();
    end else begin
      wait (back_frame + 1 >= int'(frame_number));
    end
    if (frame_number >= 2) wait (rows_written[frame_number-2]);
    if (abort_frame >= 0 && int'(frame_number) > abort_frame + 1) wait (abort_over);
    @(negedge clk);
    pyr_start   = 1'b1;
    pyr_frame   = FRAME_CNT_W'(frame_number);
    front_frame = frame_number;
    @(negedge clk);
    pyr_start = 1'b0;
    if (short_drop[frame_number]) begin
      repeat (drop_gap) @(negedge clk);
    end else begin
      if (frame_number >= 1) wait (rows_written[frame_number-1]);
      write_rows(frame_number);
    end
    front_rows_valid = 1'b1;
    front_rows = HEIGHT_W'(rows_of(frame_number));
    @(negedge clk);
    front_rows_valid = 1'b0;
    front_ended = frame_number;
  endtask

  task automatic pulse_drop();
    @(negedge clk);
    frame_drop = 1'b1;
    if (!dut.present(dut.newest_seq) || frame_valid) drops_unready++;
    @(negedge clk);
    frame_drop = 1'b0;
  endtask

  task automatic write_rows(int unsigned frame_number);
    int unsigned buffer;
    int unsigned next_row[LEVELS];
    buffer   = frame_number % 2;
    next_row = '{default: 0};
    for (int unsigned row0 = 0; row0 < rows_of(frame_number); row0++) begin
      // an aborted front end ends with the row in progress, and its last
      // rows of every level follow
      if (abort_seen && aborted_frame[frame_number] && row0 + 1 < rows_of(frame_number)) begin
        front_rows_of[frame_number] = row0 + 1;
      end
      for (int unsigned level = 0; level < levels; level++) begin
        while (next_row[level] < level_size(
            rows_of(frame_number), level
        ) && ((next_row[level] << level) + (2 << level) - 2 <= row0 || row0 == rows_of(
            frame_number
        ) - 1)) begin
          int unsigned row;
          row = next_row[level];
          if (frame_number >= 2) begin
            while (!received_ok(level, int'(frame_number) - 2, row)) @(negedge clk);
          end
          for (int unsigned column = 0; column < pitch(level) / 2; column++) begin
            logic [15:0] value;
            value = 16'($urandom());
            if (column < level_size(width, level)) begin
              value[11:0] = 12'(pixel(frame_number, level, row, column));
            end
            memory[row_addr(buffer, level, row)+2*column] = value;
          end
          row_owner[buffer][level][row] = frame_number;
          row_done_flag[buffer][level][row] = 1'b0;
          // the master reports no write once an abort has taken effect, and
          // pyr writes no more rows of a frame caught by it
          if (!frame_abort && !(abort_seen && aborted_frame[frame_number])) begin
            done_queue.push_back('{level: LEVEL_W'(level), row: Y_W'(row), buffer: buffer,
                                 frame: frame_number, due: cycle + $urandom_range(done_latency, 2)
                                 });
          end
          next_row[level]++;
        end
      end
      repeat ($urandom_range(12, 1)) @(negedge clk);
      if (int'(frame_number) == cut_frame && row0 + 1 < rows_of(frame_number)) begin
        repeat (cut_gap) @(negedge clk);
      end
    end
    rows_written[frame_number] = 1'b1;
  endtask

  initial begin
    front_frame = -1;
    front_ended = -1;
    @(posedge rst_n);
    for (int unsigned frame_number = 0; frame_number < total; frame_number++) begin
      write_pyramid(frame_number);
    end
  end

  // pyramid rows of the short frames of a drop, behind their starts
  initial begin
    @(posedge rst_n);
    for (int unsigned frame_number = 0; frame_number < MAX_FRAMES; frame_number++) begin
      if (short_drop[frame_number]) begin
        wait (front_frame >= int'(frame_number));
        if (frame_number >= 1) wait (rows_written[frame_number-1]);
        write_rows(frame_number);
      end
    end
  end

  // row-done events in write order
  always @(negedge clk) begin
    pyr_done_valid <= 1'b0;
    if (frame_abort) done_queue.delete();
    if (rst_n && done_queue.size() != 0 && done_queue[0].due <= cycle) begin
      done_event_t item;
      item = done_queue.pop_front();
      row_done_flag[item.buffer][item.level][item.row] = 1'b1;
      pyr_done_valid <= 1'b1;
      pyr_done <= '{prior: 1'b0, level: item.level, row: item.row};
      pyr_done_frame <= FRAME_CNT_W'(item.frame);
    end
  end

  // read client: in order, random latency and gaps
  int unsigned beat_index;
  bit request_taken;
  bit request_held;
  bit beat_taken;
  dof_read_req_t taken_request;

  always @(posedge clk) begin
    request_taken = band_req_valid && band_req_ready;
    request_held = band_req_valid && !band_req_ready;
    taken_request = band_req;
    beat_taken = band_rsp_valid && band_rsp_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      band_req_ready <= 1'b0;
      band_rsp_valid <= 1'b0;
      beat_index = 0;
    end else if (frame_abort) begin
      // requests are taken and dropped, and beats are discarded
      if (request_taken) aborted_reads++;
      band_req_ready <= 1'b1;
      band_rsp_valid <= 1'b0;
      beat_index = 0;
      if (read_queue.size() != 0 && $urandom_range(3) == 0) void'(read_queue.pop_front());
      if (abort_at_read && axi_drained) begin
        read_queue.delete();
        frame_abort <= 1'b0;
        axi_drained <= 1'b0;
        abort_over = 1'b1;
      end
    end else if (abort_at_read && abort_armed && band_req_valid && !request_held) begin
      abort_armed = 1'b0;
      abort_seen  = 1'b1;
      frame_abort <= 1'b1;
      axi_drained <= 1'b1;
      band_rsp_valid <= 1'b0;
    end else begin
      if (request_taken && taken_request.prior) begin
        int unsigned row;
        int unsigned due;
        row = taken_request.row;
        prior_reads++;
        due = cycle + $urandom_range(150, 8);
        if (!prior_open) begin
          fail($sformatf("prior read of row %0d outside a frame that reads the map", row));
        end else begin
          if (row != prior_next_read)
            fail($sformatf("prior read of row %0d, expected row %0d", row, prior_next_read));
          if (row >= map_rows(prior_frame) && int'(prior_frame) != cut_frame)
            fail($sformatf("prior read of row %0d past the end of frame %0d", row, prior_frame));
          if (taken_request.addr != map_addr((prior_frame + 1) % 2, row))
            fail($sformatf("prior read of row %0d at %h", row, taken_request.addr));
          if (32'(taken_request.bytes) != map_beats() * BEAT_BYTES)
            fail($sformatf("prior read of row %0d of %0d bytes", row, taken_request.bytes));
          if (prior_next_read - prior_released >= PRIOR_STORE_ROWS)
            fail($sformatf(
                 "prior read of row %0d with %0d rows not released",
                 row,
                 prior_next_read - prior_released
                 ));
          prior_next_read++;
          if (prior_next_read - prior_released > prior_most_held) begin
            prior_most_held = prior_next_read - prior_released;
          end
          if (row >= map_rows(prior_frame)) begin
            prior_stale_reads++;
            due = cycle + stale_latency;
          end
        end
        read_queue.push_back('{request: taken_request, due: due});
        prior_read_frame.push_back(prior_frame);
        if (abort_prior && !abort_armed && !abort_seen && prior_frame == abort_frame
            && front_frame > abort_frame && row >= abort_prior_row) begin
          abort_armed   = 1'b1;
          armed_request = taken_request;
        end
      end else if (request_taken) begin
        int unsigned buffer;
        int unsigned level;
        int unsigned row;
        int unsigned due;
        level = taken_request.level;
        row = taken_request.row;
        buffer = (taken_request.addr >= buffer_base[1]) ? 1 : 0;
        reads++;
        // J rows of the next frame come from the pyramid of the frame on the map
        if (prior_open && prior_next_read < map_rows(
                prior_frame
            ) && buffer == int'(prior_frame) % 2) begin
          prior_next_frame_reads++;
        end
        if (taken_request.addr != row_addr(buffer, level, row))
          fail($sformatf("read of level %0d row %0d at %h", level, row, taken_request.addr));
        if (row >= row_done_flag[buffer][level].size() || !row_done_flag[buffer][level][row])
          fail($sformatf("level %0d row %0d read before its write completed", level, row));
        due = cycle + $urandom_range(150, 8);
        // only drop_frame reads its reference pyramid until the back end
        // passes the frames of the drop
        if (drop_frame >= 0 && front_frame >= drop_frame && buffer == (drop_frame + 1) % 2
            && back_frame < drop_frame + int'(drop_count)) begin
          drop_reads++;
          due += drop_latency;
        end
        read_queue.push_back('{request: taken_request, due: due});
        if (abort_error && !abort_prior && !abort_armed && !abort_seen
            && front_frame > abort_frame && level == 0 && row >= abort_rows
            && buffer == (abort_frame + 1) % 2) begin
          abort_armed   = 1'b1;
          armed_request = taken_request;
        end
      end
      band_req_ready <= $urandom_range(9) < 7;

      if (beat_taken) begin
        beat_index++;
        if (band_rsp.last) begin
          beat_index = 0;
          void'(read_queue.pop_front());
        end
      end
      if (abort_armed && abort_error && beat_taken && !band_rsp.last && beat_index >= 2
          && read_queue[0].request == armed_request) begin
        // the next beat fails
        abort_armed = 1'b0;
        abort_seen  = 1'b1;
        frame_abort <= 1'b1;
        band_rsp_valid <= 1'b0;
      end else if (band_rsp_valid && !beat_taken) begin
        band_rsp_valid <= 1'b1;
      end else if (read_queue.size() != 0 && read_queue[0].due <= cycle && $urandom_range(
              9
          ) < 8) begin
        int unsigned beats;
        // every 64-byte block that holds a byte of the row is read
        beats = (read_queue[0].request.bytes + ROW_ALIGN - 1) / ROW_ALIGN * ROW_ALIGN / BEAT_BYTES;
        for (int unsigned half = 0; half < AXI_DATA_W / 16; half++) begin
          logic [AXI_ADDR_W-1:0] address;
          address = read_queue[0].request.addr + AXI_ADDR_W'(beat_index * BEAT_BYTES + 2 * half);
          band_rsp.data[half*16+:16] <= memory.exists(address) ? memory[address] : 16'($urandom());
        end
        band_rsp.last <= beat_index == beats - 1;
        band_rsp_tag <= '{
            prior: read_queue[0].request.prior,
            level: read_queue[0].request.level,
            row: read_queue[0].request.row
        };
        band_rsp_valid <= 1'b1;
      end else begin
        band_rsp_valid <= 1'b0;
      end
    end
  end

  // Scheduler side of the prior map: every beat against the map in DRAM, rows
  // in order from row 0, released late. An abort clears it, and a beat in its
  // first cycle is dropped.
  logic prior_abort_seen;

  always @(posedge clk) begin
    if (rst_n && band_rsp_valid && band_rsp_tag.prior && !band_rsp_ready
        && 32'(dut.u_store.fill_count) < dut.u_store.FILL_DEPTH) begin
      fail("prior beat held back while the fill buffer has room");
    end
    if (rst_n && band_rsp_valid && band_rsp_tag.prior && band_rsp.last) begin
      prior_rows_answered++;
      if (prior_read_frame.size() == 0) begin
        fail("prior row answered with none read");
      end else begin
        int frame_number;
        frame_number = prior_read_frame.pop_front();
        if (!prior_open) prior_rows_between++;
        else if (frame_number != prior_frame) prior_rows_late++;
      end
    end
    if (frame_abort) prior_read_frame.delete();
    if (rst_n && prior_beat_valid) begin
      if (frame_abort) begin
        if (prior_abort_seen) fail("prior beat after the first cycle of an abort");
      end else if (!prior_open) begin
        fail("prior beat outside a frame that reads the map");
      end else if (prior_received >= prior_next_read) begin
        fail($sformatf("prior beat of row %0d, which was not read", prior_received));
      end else begin
        logic [AXI_ADDR_W-1:0] address;
        address = map_addr((prior_frame + 1) % 2, prior_received) +
            AXI_ADDR_W'(prior_beat_index * BEAT_BYTES);
        for (int unsigned word = 0; word < PRIOR_BEAT_WORDS; word++) begin
          logic [PRIOR_WORD_W-1:0] expected;
          expected = {memory[address+4*word+2], memory[address+4*word]};
          if (prior_beat.words[word] !== expected) begin
            fail($sformatf(
                 "frame %0d prior row %0d beat %0d word %0d: %h, map %h",
                 prior_frame,
                 prior_received,
                 prior_beat_index,
                 word,
                 prior_beat.words[word],
                 expected
                 ));
          end
        end
        if (prior_beat.last != (prior_beat_index + 1 == map_beats()))
          fail($sformatf(
               "prior row %0d: last %0d on beat %0d of %0d",
               prior_received,
               prior_beat.last,
               prior_beat_index,
               map_beats()
               ));
        prior_beats_checked++;
        if (prior_beat_index + 1 == map_beats()) begin
          prior_beat_index = 0;
          prior_received++;
          prior_rows_checked++;
          prior_due.push_back(cycle + $urandom_range(release_late));
        end else begin
          prior_beat_index++;
        end
      end
    end
    if (frame_abort) prior_open = 1'b0;
    prior_abort_seen = rst_n && frame_abort;
  end

  always @(negedge clk) begin
    prior_release <= 1'b0;
    if (rst_n && prior_open && !frame_abort && prior_released < prior_received
        && prior_released < map_rows(
            prior_frame
        ) && prior_due[prior_released] <= cycle) begin
      prior_release <= 1'b1;
      prior_released++;
    end
  end

  // map of the frame before, then the start pulse
  task automatic start_prior(int unsigned frame_number);
    int unsigned buffer;
    buffer = (frame_number + 1) % 2;
    for (int unsigned row = 0; row < level_size(height, levels - 1); row++) begin
      for (int unsigned half = 0; half < prior_pitch / 2; half++) begin
        memory[map_addr(buffer, row)+2*half] = 16'($urandom());
      end
    end
    @(negedge clk);
    prior_frame = frame_number;
    prior_open = 1'b1;
    prior_next_read = 0;
    prior_received = 0;
    prior_released = 0;
    prior_beat_index = 0;
    prior_due.delete();
    prior_start  = 1'b1;
    prior_buffer = buffer[0];
    @(negedge clk);
    prior_start = 1'b0;
  endtask

  // window port: row checks first, otherwise random reads that keep fills waiting
  always @(negedge clk) begin
    if (!rst_n) begin
      j_window_valid <= 1'b0;
    end else if (check_pending) begin
      j_window_valid <= 1'b1;
      j_window_req   <= check_req;
      check_pending = 1'b0;
    end else begin
      dof_window_req_t request;
      int unsigned level;
      level = $urandom_range(levels - 1);
      request.level = LEVEL_W'(level);
      for (int unsigned row = 0; row < WIN_READ_ROWS; row++) begin
        request.slot[row] = SLOT_W'(($urandom_range(store_rows(STORE_J, level) / 8 - 1) * 8) + row);
      end
      request.x = SX_W'($urandom_range(level_size(width, level) - 1));
      request.width = WIDTH_W'(level_size(width, level));
      j_window_valid <= $urandom_range(9) < 4;
      j_window_req   <= request;
    end
  end

  task automatic check_row(int unsigned frame_number, int unsigned level, int unsigned row);
    int unsigned slot;
    int unsigned w;
    w = level_size(width, level);
    slot = (full_base(frame_number, level) % store_rows(STORE_J, level) + row) %
        store_rows(STORE_J, level);
    for (int unsigned x = 0; x < w; x += READ_LANES) begin
      check_req.level = LEVEL_W'(level);
      for (int unsigned index = 0; index < WIN_READ_ROWS; index++) begin
        check_req.slot[index] = SLOT_W'(slot);
      end
      check_req.x = SX_W'(x);
      check_req.width = WIDTH_W'(w);
      check_pending = 1'b1;
      wait (!check_pending);
      repeat (STORE_READ_LATENCY + 1) @(posedge clk);
      #0.25;
      if (!j_window_rsp_valid) fail("window response missing");
      for (int unsigned index = 0; index < WIN_READ_ROWS; index++) begin
        for (int unsigned lane = 0; lane < READ_LANES; lane++) begin
          int unsigned column;
          column = (x + lane < w) ? x + lane : w - 1;
          if (j_window_rsp[index][lane] !== PIX_W'(pixel(
                  frame_number - 1, level, row, column
              ))) begin
            fail($sformatf(
                 "frame %0d level %0d row %0d column %0d: store %h, pyramid %h",
                 frame_number,
                 level,
                 row,
                 column,
                 j_window_rsp[index][lane],
                 pixel(
                     frame_number - 1, level, row, column
                 )
                 ));
          end
        end
      end
    end
    rows_checked++;
  endtask

  // back end: frames in order, rows checked once resident, then released
  task automatic run_frame(int unsigned frame_number);
    int unsigned next_row [LEVELS];
    int unsigned finished;
    if (prior_use[frame_number]) start_prior(frame_number);
    // the base slot of a frame is ready once the band has taken it as its oldest
    while (!(dut.present(
        dut.retire_seq
    ) && dut.entry[dut.retire_seq[0]].frame_number == FRAME_CNT_W'(frame_number))) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    // the scheduler releases every row before the frame base when it starts
    // the frame after a dropped one
    if (drop_frame >= 0 && int'(frame_number) == drop_frame + int'(drop_count)) begin
      @(negedge clk);
      for (int unsigned level = 0; level < levels; level++) begin
        j_release_ptr[level] = RING_W'(base_of(frame_number, level));
      end
    end
    for (int unsigned level = 0; level < levels; level++) begin
      int unsigned resident;
      if (32'(j_base_slot[level]) != full_base(frame_number, level) % store_rows(STORE_J, level))
        fail($sformatf("frame %0d level %0d base slot %0d", frame_number, level, j_base_slot[level]
             ));
      resident = RING_W'(j_resident_ptr[level] - RING_W'(base_of(frame_number, level)));
      if (resident < (1 << (RING_W - 1))) prefilled += resident;
    end
    next_row = '{default: 0};
    finished = 0;
    while (finished < levels) begin
      finished = 0;
      for (int unsigned level = 0; level < levels; level++) begin
        int unsigned row;
        int unsigned resident;
        row = next_row[level];
        if (row == level_size(rows_of(frame_number), level)) begin
          finished++;
          continue;
        end
        if (abort_seen && aborted_frame[frame_number]) begin
          finished = levels;
          break;
        end
        if (int'(frame_number) == abort_frame && level == 0 && row >= abort_rows && !abort_armed
            && !abort_error && !abort_prior && front_frame > abort_frame) begin
          abort_armed = 1'b1;
        end
        resident = RING_W'(j_resident_ptr[level] - RING_W'(base_of(frame_number, level)));
        if (resident > row && resident < (1 << (RING_W - 1))) begin
          if (reference[frame_number]) check_row(frame_number, level, row);
          next_row[level]++;
          if (row + 1 > LAG) begin
            @(negedge clk);
            j_release_ptr[level] = RING_W'(base_of(frame_number, level) + row + 1 - LAG);
          end
        end
      end
      repeat ($urandom_range(6)) @(negedge clk);
    end

    // A frame ends only after its front end. An aborted frame ends during the
    // drain or after it, and the frame after it is dropped with it.
    if (aborted_frame[frame_number]) begin
      while (!abort_seen) @(negedge clk);
      if ($urandom_range(1) == 0) wait (abort_over);
    end
    // An aborted frame releases up to the base of the frame after the one
    // dropped with it, which is known once that frame's front end has ended.
    while (front_ended < int'(frame_number) + (aborted_frame[frame_number] ? 1 : 0)) begin
      @(negedge clk);
    end
    // a frame on the map ends once its own prior rows are released
    if (prior_use[frame_number] && !aborted_frame[frame_number]) begin
      while (prior_released < map_rows(frame_number)) @(negedge clk);
      if (prior_received > map_rows(frame_number) && int'(frame_number) != cut_frame)
        fail($sformatf(
             "frame %0d: %0d prior rows, expected %0d",
             frame_number,
             prior_received,
             map_rows(
                 frame_number
             )
             ));
    end
    @(negedge clk);
    for (int unsigned level = 0; level < levels; level++) begin
      j_release_ptr[level] =
          RING_W'(base_of(frame_number + (aborted_frame[frame_number] ? 2 : 1), level));
    end
    prior_open = 1'b0;
    frame_done = 1'b1;
    frame_aborted = aborted_frame[frame_number];
    @(negedge clk);
    frame_done = 1'b0;
    frame_aborted = 1'b0;
  endtask

  // the abort, its drain and the end of the drain
  initial begin
    frame_abort = 1'b0;
    axi_drained = 1'b0;
    abort_seen  = 1'b0;
    abort_over  = 1'b0;
    @(posedge rst_n);
    while (!abort_armed && !abort_seen) @(negedge clk);
    // the read model raises and ends an abort at a read itself
    if (!abort_at_read) begin
      if (!abort_error) begin
        abort_armed = 1'b0;
        abort_seen  = 1'b1;
        frame_abort = 1'b1;
      end
      while (!frame_abort) @(negedge clk);
      @(negedge clk);
      while (read_queue.size() != 0) @(negedge clk);
      repeat ($urandom_range(4)) @(negedge clk);
      axi_drained = 1'b1;
      @(negedge clk);
      axi_drained = 1'b0;
      frame_abort = 1'b0;
      abort_over  = 1'b1;
    end
  end

  // frame descriptors as the front end starts each frame, so that a final row
  // count always follows its own descriptor
  initial begin
    frame_valid = 1'b0;
    @(posedge rst_n);
    for (int unsigned frame_number = 0; frame_number < total; frame_number++) begin
      wait (front_frame >= int'(frame_number));
      @(negedge clk);
      frame_valid = 1'b1;
      frame.frame.frame = FRAME_CNT_W'(frame_number);
      frame.frame.buffer = frame_number[0];
      frame.frame.reference_ok = reference[frame_number];
      for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
        frame.base[level] = RING_W'(base_of(frame_number, level));
      end
      frame.rows = HEIGHT_W'(height);
      @(posedge clk);
      // the scheduler withdraws a frame that is dropped or aborted on offer
      while (!frame_ready && !frame_drop && !frame_abort) @(posedge clk);
      #0.5 frame_valid = 1'b0;
    end
  end

  initial begin
    int unsigned expected_reads;
    int unsigned most_reads;
    int unsigned extra_frames;
    string vectors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "dv/tests/cases/band/pyramids.hex";
    if (!$value$plusargs("ring_start=%d", ring_start)) ring_start = 0;
    if (!$value$plusargs("cut_frame=%d", cut_frame)) cut_frame = -1;
    if (!$value$plusargs("cut_rows=%d", cut_rows)) cut_rows = 0;
    if (!$value$plusargs("cut_gap=%d", cut_gap)) cut_gap = 0;
    if (!$value$plusargs("done_latency=%d", done_latency)) done_latency = 60;
    if (!$value$plusargs("abort_frame=%d", abort_frame)) abort_frame = -1;
    if (!$value$plusargs("abort_rows=%d", abort_rows)) abort_rows = 8;
    if (!$value$plusargs("drop_frame=%d", drop_frame)) drop_frame = -1;
    if (!$value$plusargs("drop_count=%d", drop_count)) drop_count = 1;
    if (!$value$plusargs("drop_latency=%d", drop_latency)) drop_latency = 0;
    if (!$value$plusargs("drop_gap=%d", drop_gap)) drop_gap = 4;
    drop_first_short = $test$plusargs("drop_first_short");
    drop_reads       = 0;
    drops_unready    = 0;
    abort_error      = $test$plusargs("abort_error");
    abort_at_read    = $test$plusargs("abort_at_read");
    prior_on         = $test$plusargs("prior");
    high_base        = $test$plusargs("high_base");
    abort_prior      = $test$plusargs("abort_prior");
    if (!$value$plusargs("release_late=%d", release_late)) release_late = 0;
    if (!$value$plusargs("stale_latency=%d", stale_latency)) stale_latency = 150;
    if (!$value$plusargs("abort_prior_row=%d", abort_prior_row)) abort_prior_row = 0;
    abort_armed   = 1'b0;
    aborted_reads = 0;

    // pyramids hold every level, and a frame may use fewer of them
    if (!$value$plusargs("levels=%d", levels)) levels = LEVELS;
    if (levels == 0 || levels > LEVELS) begin
      $error("levels %0d out of range", levels);
      $finish;
    end
    void'($urandom(seed));
    $readmemh(vectors, pyramid_words);
    frames = pyramid_words[0];
    width  = pyramid_words[1];
    height = pyramid_words[2];
    if ($isunknown(pyramid_words[0]) || frames == 0 || frames > MAX_FRAMES) begin
      $error("no band vectors");
      $finish;
    end
    for (int unsigned frame_number = 0; frame_number < frames; frame_number++) begin
      frame_offset[frame_number] = 3 + frame_number * level_offset_pixels(LEVELS);
    end

    // frames after an abort reuse the pictures, and the first has no reference
    total = frames;
    for (int unsigned frame_number = 0; frame_number < MAX_FRAMES; frame_number++) begin
      reference[frame_number] = REFERENCE[frame_number];
      aborted_frame[frame_number] = 1'b0;
      front_rows_of[frame_number] = height;
      dropped[frame_number] = 1'b0;
      short_drop[frame_number] = 1'b0;
      rows_written[frame_number] = 1'b0;
    end
    if (abort_frame >= 0) begin
      total = frames + 2;
      if (abort_frame < 1 || abort_frame + 3 >= int'(total) || total > MAX_FRAMES
          || !REFERENCE[abort_frame]) begin
        $error("frame %0d cannot be aborted", abort_frame);
        $finish;
      end
      aborted_frame[abort_frame] = 1'b1;
      aborted_frame[abort_frame+1] = 1'b1;
      reference[abort_frame+2] = 1'b0;
    end
    if (drop_frame >= 0) begin
      total = frames + drop_count;
      if (drop_frame < 1 || drop_count == 0 || drop_frame + int'(drop_count) + 2 > int'(total)
          || total > MAX_FRAMES || abort_frame >= 0) begin
        $error("frame %0d cannot be dropped", drop_frame);
        $finish;
      end
      for (
          int frame_number = drop_frame;
          frame_number < drop_frame + int'(drop_count);
          frame_number++
      ) begin
        dropped[frame_number] = 1'b1;
        short_drop[frame_number] = frame_number > drop_frame || drop_first_short;
        if (short_drop[frame_number]) front_rows_of[frame_number] = 1;
        reference[frame_number+1] = 1'b0;
      end
    end
    // with cut_unreferenced the frame after the cut one loses its reference, as
    // the engine decides, and extra_frames adds frames that reuse the pictures
    if (cut_frame >= 0 && cut_frame + 1 < MAX_FRAMES && $test$plusargs("cut_unreferenced")) begin
      reference[cut_frame+1] = 1'b0;
    end
    if ($value$plusargs("extra_frames=%d", extra_frames)) total += extra_frames;
    if (total > MAX_FRAMES) begin
      $error("%0d frames, at most %0d", total, MAX_FRAMES);
      $finish;
    end
    if (cut_frame >= 0 && (cut_frame + 1 >= MAX_FRAMES || reference[cut_frame+1]
        || cut_rows == 0)) begin
      $error("frame %0d cannot be cut: the frame after it must have no reference", cut_frame);
      $finish;
    end
    level_offset[0] = 0;
    for (int unsigned level = 1; level < LEVELS; level++) begin
      level_offset[level] = level_offset[level-1] +
          level_size(height, level - 1) * pitch(level - 1);
    end
    buffer_base[0] = high_base ? HIGH_BASE0 : BUFFER_BASE0;
    buffer_base[1] = high_base ? HIGH_BASE1 : BUFFER_BASE1;

    // the map lies past the pyramid, with a pitch of up to two spare blocks
    prior_offset = (level_offset[LEVELS-1] + level_size(height, LEVELS - 1) * pitch(LEVELS - 1) +
                    63) / 64 * 64 + 4096;
    prior_pitch = (4 * map_width() + 63) / 64 * 64 + 64 * $urandom_range(2);
    for (int unsigned frame_number = 0; frame_number < MAX_FRAMES; frame_number++) begin
      prior_use[frame_number] = prior_on && reference[frame_number];
    end
    prior_frame = -1;
    prior_open = 1'b0;
    prior_reads = 0;
    prior_rows_checked = 0;
    prior_beats_checked = 0;
    prior_most_held = 0;
    prior_stale_reads = 0;
    prior_rows_answered = 0;
    prior_rows_late = 0;
    prior_rows_between = 0;
    prior_next_frame_reads = 0;
    prior_next_read = 0;
    prior_received = 0;
    prior_released = 0;
    prior_start = 1'b0;
    prior_buffer = 1'b0;
    for (int unsigned buffer = 0; buffer < 2; buffer++) begin
      for (int unsigned level = 0; level < LEVELS; level++) begin
        for (int unsigned row = 0; row < level_size(height, level); row++) begin
          row_owner[buffer][level].push_back(-1);
          row_done_flag[buffer][level].push_back(1'b0);
        end
      end
    end

    cfg = '0;
    cfg.width = WIDTH_W'(width);
    cfg.height = HEIGHT_W'(height);
    cfg.levels = LEVELS_W'(levels);
    cfg.pyr_base[0] = buffer_base[0];
    cfg.pyr_base[1] = buffer_base[1];
    cfg.prior_enable = prior_on;
    cfg.prior_offset = OFFSET_W'(prior_offset);
    cfg.prior_pitch = PITCH_W'(prior_pitch);
    for (int unsigned level = 0; level < LEVELS; level++) begin
      cfg.pyr_level_offset[level] = OFFSET_W'(level_offset[level]);
      cfg.pyr_pitch[level] = PITCH_W'(pitch(level));
    end
    errors = 0;
    reads = 0;
    rows_checked = 0;
    prefilled = 0;
    cycle = 0;
    back_frame = -1;
    check_pending = 1'b0;
    frame_done = 1'b0;
    frame_aborted = 1'b0;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      j_release_ptr[level] = RING_W'(ring_start);
    end
    pyr_start = 1'b0;
    frame_drop = 1'b0;
    pyr_frame = '0;
    front_rows_valid = 1'b0;
    front_rows = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int unsigned frame_number = 0; frame_number < total; frame_number++) begin
      back_frame = frame_number;
      if (aborted_frame[frame_number] && int'(frame_number) == abort_frame + 1) continue;
      if (dropped[frame_number]) continue;
      run_frame(frame_number);
    end
    if (abort_frame >= 0 && !abort_over) fail("the abort never happened");
    repeat (20) @(posedge clk);

    // a frame cut short may have read rows past its end before the cut was known
    expected_reads = 0;
    most_reads = 0;
    for (int unsigned frame_number = 0; frame_number < total; frame_number++) begin
      if (reference[frame_number]) begin
        for (int unsigned level = 0; level < levels; level++) begin
          if (!aborted_frame[frame_number] && !dropped[frame_number]) begin
            expected_reads += level_size(rows_of(frame_number), level);
          end
          most_reads += level_size(height, level);
        end
      end
    end
    if (reads < expected_reads || reads > most_reads)
      fail($sformatf("%0d row reads, expected %0d to %0d", reads, expected_reads, most_reads));
    $display(
        "band test: %0d frames, %0d rows checked, %0d row reads, %0d rows prefilled, %0d errors",
        total, rows_checked, reads, prefilled, errors);
    if (abort_frame >= 0) $display("%0d reads dropped during the abort", aborted_reads);
    if (drop_count > 1) begin
      $display("%0d frames dropped, %0d before their band entry was ready, %0d reads of frame %0d",
               drop_count, drops_unready, drop_reads, drop_frame);
      if (drop_latency != 0 && drop_reads == 0) fail("no read of the dropped frame was in flight");
      if (drop_first_short && drops_unready < drop_count)
        fail("a short frame was ready before its drop");
    end
    if (prior_on) begin
      $display(
          "prior map: %0d row reads, %0d rows answered, %0d rows and %0d beats checked, at most %0d rows held",
          prior_reads, prior_rows_answered, prior_rows_checked, prior_beats_checked,
          prior_most_held);
      $display(
          "%0d reads past a cut, rows answered after their frame: %0d between frames, %0d in a later frame",
          prior_stale_reads, prior_rows_between, prior_rows_late);
      $display("%0d J reads of the next frame while prior rows were left to read",
               prior_next_frame_reads);
      if (prior_rows_checked == 0) fail("no prior row was checked");
      if (release_late != 0 && prior_most_held < PRIOR_STORE_ROWS)
        fail("the prior row limit never held a read");
      if ($test$plusargs("expect_interleave") && prior_next_frame_reads == 0)
        fail("no J read of a next frame came between the prior reads");
    end
    if (prefilled == 0) fail("no row of a next frame was filled ahead of its start");
    if (errors == 0) $display("band test passed");
    else $error("band test failed");
    $finish;
  end

  initial begin
    int unsigned watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 4000000;
    repeat (watchdog) @(posedge clk);
    $display("back frame %0d, front frame %0d, resident %p, release %p, received %p / %p",
             back_frame, front_frame, j_resident_ptr, j_release_ptr, received_frame, received_rows);
    $display("reads queued %0d, row-done events queued %0d", read_queue.size(), done_queue.size());
    $error("watchdog expired");
    $finish;
  end

endmodule
