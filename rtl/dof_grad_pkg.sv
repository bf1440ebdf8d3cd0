package dof_grad_pkg;
  import dof_pkg::*;

  localparam int unsigned IXY_W = 2 * GRAD_W;
  localparam int unsigned I_WORD_W = WORD_PIX * PIX_W;
  localparam int unsigned IXY_WORD_W = WORD_PIX * IXY_W;
  localparam int unsigned WEIGHT_W = 3;
  localparam int unsigned COLUMN_SQ_W = 28;
  localparam int unsigned COLUMN_XY_W = 29;

  // one pass of column-sum updates over a whole row of a level
  typedef struct packed {
    logic [LEVEL_W-1:0]  level;
    logic [WIDTH_W-1:0]  width;
    logic [WEIGHT_W-1:0] weight;
    logic                clear;
    logic                leave;
    logic                emit;
    logic                write;
    logic [RING_W-1:0]   counter;
    logic [RING_W-1:0]   leave_counter;
    logic [SLOT_W-1:0]   slot_up;
    logic [SLOT_W-1:0]   slot_mid;
    logic [SLOT_W-1:0]   slot_down;
  } dof_grad_job_t;

  // updated column sums of one column, column engine to running sum
  typedef struct packed {
    logic [COLUMN_SQ_W-1:0]        xx;
    logic signed [COLUMN_XY_W-1:0] xy;
    logic [COLUMN_SQ_W-1:0]        yy;
    logic                          first;
    logic                          last;
  } dof_grad_column_t;

  // Ix/Iy word on its way to the store
  typedef struct packed {
    logic [LEVEL_W-1:0]    level;
    logic [SLOT_W-1:0]     slot;
    logic [WORD_IDX_W-1:0] word;
    logic                  row_end;
    logic [RING_W-1:0]     counter;
    logic [IXY_WORD_W-1:0] data;
  } dof_grad_write_t;

  // window sums of one pixel, running sum to the confidence pipeline
  typedef struct packed {
    logic [G_W-1:0]        gxx;
    logic signed [G_W-1:0] gxy;
    logic [G_W-1:0]        gyy;
    logic [CTX_W-1:0]      ctx;
  } dof_grad_sum_t;

  // group as grad keeps it
  typedef struct packed {
    logic [GROUP_IDX_W:0] count;
    logic                 parity;
    logic                 row_first;
    logic                 row_last;
  } dof_grad_emit_t;

endpackage
