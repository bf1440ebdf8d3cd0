module dof_band_store
  import dof_pkg::*;
  import dof_band_pkg::*;
#(
    parameter type read_rsp_t = dof_read_rsp_t,
    parameter type row_done_t = dof_row_done_t,
    parameter type window_req_t = dof_window_req_t,
    parameter type flight_t = dof_band_flight_t,
    parameter type fill_t = dof_band_fill_t,
    localparam int unsigned FLIGHT_COUNT_W = $clog2(BAND_OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // entries dropped or retired in this cycle, whose reads are dead
    input logic [BAND_ENTRIES-1:0] entry_release,

    // rows in flight, in request order
    input  logic                         flight_push,
    input  flight_t                      flight_in,
    output logic    [FLIGHT_COUNT_W-1:0] flight_count,

    // band read beats
    input  logic      rsp_valid,
    output logic      rsp_ready,
    input  read_rsp_t rsp,
    // prior beats never reach the store
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_done_t rsp_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // row ends taken from the beats, and thrown away for a dropped frame
    output logic                  received_valid,
    output logic                  discarded_valid,
    output logic [   LEVEL_W-1:0] received_level,
    output logic [BAND_SEQ_W-1:0] received_seq,

    // row ends written to the store, by fill port
    output logic [1:0]                 landed_valid,
    output logic [1:0]                 landed_live,
    output logic [1:0][   LEVEL_W-1:0] landed_level,
    output logic [1:0][BAND_SEQ_W-1:0] landed_seq,

    // J window port of the warp
    input  logic                                                       window_valid,
    input  window_req_t                                                window_req,
    output logic                                                       window_rsp_valid,
    output logic        [WIN_READ_ROWS-1:0][READ_LANES-1:0][PIX_W-1:0] window_rsp
);

  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_PORTS = 2;
  localparam int unsigned BEAT_PIX = AXI_DATA_W / 16;
  localparam int unsigned BLOCK_WORDS = ROW_ALIGN / (WORD_PIX * 2);
  localparam int unsigned ROW_BANK_W = $clog2(STORE_ROW_BANKS);

  // Rows in flight, in request order. Every row keeps a live flag, cleared
  // when its entry is dropped or retired, because the next frame can take the
  // same sequence number before the beats arrive, any number of times over.
  localparam int unsigned FLIGHT_PTR_W = $clog2(BAND_OUTSTANDING);

  flight_t flights[BAND_OUTSTANDING];
  logic [BAND_OUTSTANDING-1:0] flight_live;
  logic [FLIGHT_PTR_W-1:0] flight_write;
  logic [FLIGHT_PTR_W-1:0] flight_read;
  flight_t flight_head;
  logic flight_head_live;
  logic flight_pop;
  logic flight_ready;
  logic flight_valid;
  logic flight_fire;
  logic flight_retire;

  function automatic logic [FLIGHT_PTR_W-1:0] flight_next(logic [FLIGHT_PTR_W-1:0] pointer);
    return (32'(pointer) + 1 == BAND_OUTSTANDING) ? '0 : pointer + 1'b1;
  endfunction

  assign flight_ready  = 32'(flight_count) < BAND_OUTSTANDING;
  assign flight_valid  = flight_count != '0;
  assign flight_fire   = flight_push && flight_ready && !flush;
  assign flight_retire = flight_pop && flight_valid;

  always_comb begin
    flight_head = flights[0];
    for (int unsigned index = 1; index < BAND_OUTSTANDING; index++) begin
      if (flight_read == FLIGHT_PTR_W'(index)) begin
        flight_head = flights[index];
      end
    end
  end

  assign flight_head_live = flight_live[flight_read] && !entry_release[flight_head.seq[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_write <= '0;
      flight_read  <= '0;
      flight_count <= '0;
      flight_live  <= '0;
    end else if (flush) begin
      flight_write <= '0;
      flight_read  <= '0;
      flight_count <= '0;
      flight_live  <= '0;
    end else begin
      for (int unsigned index = 0; index < BAND_OUTSTANDING; index++) begin
        if (entry_release[flights[index].seq[0]]) begin
          flight_live[index] <= 1'b0;
        end
      end
      if (flight_fire) begin
        flight_write <= flight_next(flight_write);
        flight_live[flight_write] <= !entry_release[flight_in.seq[0]];
      end
      if (flight_retire) begin
        flight_read <= flight_next(flight_read);
      end
      flight_count <= flight_count + FLIGHT_COUNT_W'(flight_fire) - FLIGHT_COUNT_W'(flight_retire);
    end
  end

  always_ff @(posedge clk) begin
    if (flight_fire) begin
      flights[flight_write] <= flight_in;
    end
  end

  // beats to store words
  logic beat_half;
  logic [WORD_IDX_W-1:0] word_index;
  logic [BEAT_PIX-1:0][PIX_W-1:0] first_half;
  logic [BEAT_PIX-1:0][PIX_W-1:0] second_half;
  logic beat_fire;
  logic row_end_beat;
  logic flight_dropped;
  logic fill_push;
  fill_t fill_in;
  fill_t fill_head;
  fill_t fill_second;
  logic [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  logic [1:0] fill_pop;

  always_comb begin
    for (int pixel = 0; pixel < BEAT_PIX; pixel++) begin
      second_half[pixel] = rsp.data[pixel*16+:PIX_W];
    end
  end

  // beats of a dropped or retired frame are taken and thrown away
  assign flight_dropped = !flight_head_live;
  // no beat arrives while flushing, because the halted master offers none
  assign rsp_ready = !beat_half || 32'(fill_count) < FILL_DEPTH;
  assign beat_fire = rsp_valid && rsp_ready && !flush;
  assign row_end_beat = beat_fire && beat_half && word_index == flight_head.last_word;
  assign fill_push = beat_fire && beat_half && word_index <= flight_head.last_word
      && !flight_dropped;
  assign flight_pop = beat_fire && beat_half && word_index == flight_head.end_word;

  assign fill_in.seq = flight_head.seq;
  assign fill_in.live = 1'b1;
  assign fill_in.level = flight_head.level;
  assign fill_in.slot = flight_head.slot;
  assign fill_in.word = word_index;
  assign fill_in.row_end = word_index == flight_head.last_word;
  assign fill_in.data = {second_half, first_half};

  assign received_valid = row_end_beat && !flight_dropped;
  assign discarded_valid = row_end_beat && flight_dropped;
  assign received_level = flight_head.level;
  assign received_seq = flight_head.seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_half  <= 1'b0;
      word_index <= '0;
    end else if (flush) begin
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
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .release_entry(entry_release),
      .push         (fill_push),
      .push_data    (fill_in),
      .pop          (fill_pop),
      .head         (fill_head),
      .second       (fill_second),
      .count        (fill_count)
  );

  logic [FILL_PORTS-1:0] word_valid;
  logic [FILL_PORTS-1:0] word_ready;
  dof_word_req_t [FILL_PORTS-1:0] word_req;
  logic [FILL_PORTS-1:0][BAND_WORD_W-1:0] word_wdata;
  logic [FILL_PORTS-1:0] unused_rsp_valid;
  logic [FILL_PORTS-1:0][BAND_WORD_W-1:0] unused_rdata;
  logic fill_free;

  // A second word goes along only when the first does not end a row and the
  // two take different banks. The window port is idle, so both ports are then
  // accepted and the pops follow from the requests alone, which keeps the
  // bank arbitration of the store off the fill buffer shift.
  logic same_bank;

  assign same_bank = fill_second.slot[ROW_BANK_W-1:0] == fill_head.slot[ROW_BANK_W-1:0]
      && fill_second.word[0] == fill_head.word[0];
  assign fill_free = !window_valid && !flush;
  assign word_valid[0] = fill_free && fill_count != '0;
  assign word_valid[1] = fill_free && 32'(fill_count) >= 2 && !fill_head.row_end && !same_bank;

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

  assign fill_pop = word_valid[0] ? 2'(1) + 2'(word_valid[1]) : 2'(0);

  dof_line_store #(
      .KIND (STORE_J),
      .PIX_W(PIX_W),
      .PORTS(FILL_PORTS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_valid    (window_valid),
      .window_req      (window_req),
      .window_rsp_valid(window_rsp_valid),
      .window_rsp      (window_rsp),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word_req        (word_req),
      .word_wdata      (word_wdata),
      .word_rsp_valid  (unused_rsp_valid),
      .word_rdata      (unused_rdata)
  );

  // A row of a dropped frame already in the fill buffer is stored but is not
  // live, so it counts for no cursor.
  assign landed_valid[0] = fill_pop != '0 && fill_head.row_end;
  assign landed_valid[1] = fill_pop == 2'd2 && fill_second.row_end;
  assign landed_live[0]  = fill_head.live;
  assign landed_live[1]  = fill_second.live;
  assign landed_level[0] = fill_head.level;
  assign landed_level[1] = fill_second.level;
  assign landed_seq[0]   = fill_head.seq;
  assign landed_seq[1]   = fill_second.seq;

`ifndef SYNTHESIS
  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) flight_push && !flush |-> flight_ready)
  else $error("band read pushed with every flight entry taken");

  a_flight_pop :
  assert property (@(posedge clk) disable iff (!rst_n) flight_pop |-> flight_valid)
  else $error("band read retired with none in flight");

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> flight_count != '0 && rsp_tag.level == flight_head.level
      && rsp_tag.row == flight_head.row)
  else $error("band response for a row not in flight");

  a_response_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> rsp.last == (beat_half && word_index == flight_head.end_word))
  else $error("band response last beat off the row end");

  a_padding_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_push |-> flight_in.end_word >= flight_in.last_word
      && 32'(flight_in.end_word - flight_in.last_word) < BLOCK_WORDS
      && (32'(flight_in.end_word) & (BLOCK_WORDS - 1)) == BLOCK_WORDS - 1)
  else $error("band read padding past the 64-byte block of the row end");

  a_row_end_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_pop |-> flight_head.end_word > flight_head.last_word || row_end_beat)
  else $error("band read retired without its row end");

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid != '0 |-> !window_valid)
  else $error("fill written while the warp reads J");

  a_fill_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!word_valid[0] || word_ready[0]) && (!word_valid[1] || word_ready[1]))
  else $error("fill word refused in a free cycle");

  a_no_prior_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !rsp_tag.prior)
  else $error("prior beat offered to the J store");

  a_received_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      received_valid |-> !entry_release[received_seq[0]])
  else $error("row of a released entry received");

  for (genvar index = 0; index < BAND_OUTSTANDING; index++) begin : g_flight_check
    a_live_from_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flight_live[index] ##1 flight_live[index] |-> $past(
        flight_fire && flight_write == FLIGHT_PTR_W'(index)
    ))
    else $error("band read in flight came back to life");
  end

  a_dropped_not_stored :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> !flight_dropped)
  else $error("beat of a dropped frame sent to the store");
`endif

endmodule
