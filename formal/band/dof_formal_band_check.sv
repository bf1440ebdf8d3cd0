module dof_formal_band_check
  import dof_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    // only the level count and heights are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_cfg_t      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          frame_push,
    input dof_ring_ptr_t frame_base,
    input dof_ring_ptr_t j_release_ptr,
    input dof_ring_ptr_t j_resident_ptr,
    input logic          band_req_valid,
    input logic          band_req_ready,
    // the address and length are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input dof_read_req_t band_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FRAMES = 2;

  typedef logic [RING_W-1:0] ring_t;

  // frames in arrival order
  dof_ring_ptr_t [FRAMES-1:0] base;
  logic          [       1:0] frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base   <= '0;
      frames <= '0;
    end else if (frame_push && 32'(frames) < FRAMES) begin
      base[frames[0]] <= frame_base;
      frames          <= frames + 1'b1;
    end
  end

  // a request is new in its first valid cycle
  logic held;
  logic fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= band_req_valid && !band_req_ready;
    end
  end

  assign fresh = band_req_valid && !held;

  // next row of every level, through the rows of each frame in turn
  logic        [MAX_LEVELS-1:0]          next_frame;
  logic        [MAX_LEVELS-1:0][Y_W-1:0] next_row;
  logic        [   LEVEL_W-1:0]          level;
  logic        [  HEIGHT_W-1:0]          level_height;
  ring_t                                 counter;
  ring_t                                 ahead;
  ring_t                                 resident_ahead;
  int unsigned                           depth;

  assign level = band_req.level;
  assign level_height = HEIGHT_W'(level_size(32'(cfg.height), level));
  assign counter = base[next_frame[level]][level] + ring_t'(band_req.row);
  assign ahead = counter - j_release_ptr[level];
  assign depth = j_rows(32'(level));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_frame <= '0;
      next_row   <= '0;
    end else if (fresh) begin
      if (band_req.row == Y_W'(level_height - 1'b1)) begin
        next_frame[level] <= 1'b1;
        next_row[level]   <= '0;
      end else begin
        next_row[level] <= band_req.row + 1'b1;
      end
    end
  end

  // The resident pointer holds its reset value until a frame is present,
  // so the ring span is checked once the level has issued a read. At the
  // second frame's base the span also counts the rows that round the first
  // frame up to it, which hold no slot.
  logic [MAX_LEVELS-1:0] level_read;
  logic [MAX_LEVELS-1:0] resident_in_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_read <= '0;
    end else if (fresh) begin
      level_read[level] <= 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < MAX_LEVELS; index++) begin
      ring_t span;
      span = j_resident_ptr[index] - j_release_ptr[index];
      resident_in_ring[index] = !level_read[index] || span[RING_W-1] ||
          32'(span) <= j_rows(index) || frames == 2'd2 && j_resident_ptr[index] == base[1][index];
    end
  end

  p_request_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fresh || 32'(level) < int'(cfg.levels) && band_req.row == next_row[level]
      && 32'(next_frame[level]) < 32'(frames));
  p_slot_released :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh || 32'(ahead) < depth);
  p_resident_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) &resident_in_ring);

endmodule
