package dof_band_pkg;
  import dof_pkg::*;

  localparam int unsigned BAND_SEQ_W = 2;
  localparam int unsigned BAND_ENTRIES = 2;
  localparam int unsigned BAND_WORD_W = WORD_PIX * PIX_W;

  typedef logic [BAND_SEQ_W-1:0] dof_band_seq_t;
  typedef logic [Y_W:0] dof_band_row_t;

  // a frame held by the band, placed by sequence parity
  typedef struct packed {
    logic [FRAME_CNT_W-1:0]         frame_number;
    logic                           reference_ok;
    logic                           buffer;
    dof_ring_ptr_t                  base;
    dof_band_row_t [MAX_LEVELS-1:0] height;
    dof_band_row_t [MAX_LEVELS-1:0] span;
    dof_band_seq_t                  seq;
  } dof_band_entry_t;

  // a row read in flight
  typedef struct packed {
    dof_band_seq_t         seq;
    logic [LEVEL_W-1:0]    level;
    logic [SLOT_W-1:0]     slot;
    logic [Y_W-1:0]        row;
    logic [WORD_IDX_W-1:0] last_word;
    logic [WORD_IDX_W-1:0] end_word;
  } dof_band_flight_t;

  // a word on its way to the store
  typedef struct packed {
    dof_band_seq_t          seq;
    logic                   live;
    logic [LEVEL_W-1:0]     level;
    logic [SLOT_W-1:0]      slot;
    logic [WORD_IDX_W-1:0]  word;
    logic                   row_end;
    logic [BAND_WORD_W-1:0] data;
  } dof_band_fill_t;

endpackage
