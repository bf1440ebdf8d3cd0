module dof_formal_noref_band
  import dof_pkg::*;
  import dof_band_pkg::*;
#(
    parameter int unsigned MARK_WAIT = 4,
    parameter int unsigned ENTRY_WAIT = 20
) (
    input logic                            clk,
    input logic                            rst_n,
    input dof_cfg_t                        cfg,
    input logic                            frame_valid,
    input dof_ring_ptr_t                   first_base,
    input logic                            frame_done,
    input dof_ring_ptr_t                   j_release_ptr,
    input logic                            pyr_start,
    input logic          [FRAME_CNT_W-1:0] pyr_frame,
    input logic                            pyr_done_valid,
    input dof_row_done_t                   pyr_done,
    input logic          [FRAME_CNT_W-1:0] pyr_done_frame,
    input logic                            band_req_ready
);

  localparam int unsigned WAIT_W = 6;

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [WAIT_W-1:0] wait_t;

  function automatic ring_t level_rows(int unsigned level);
    return ring_t'(level_size(32'(cfg.height), level));
  endfunction

  function automatic ring_t round_eight(ring_t count);
    return (count + ring_t'(7)) & ~ring_t'(7);
  endfunction

  function automatic ring_t ring_depth(int unsigned level);
    return ring_t'(store_rows(STORE_J, level));
  endfunction

  // reset in the first cycle; the proof starts from the declared value, and
  // this top is never built
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic                                                          frame_ready;
  dof_ring_ptr_t                                                 j_resident_ptr;
  logic          [   MAX_LEVELS-1:0][     SLOT_W-1:0]            j_base_slot;
  logic          [   MAX_LEVELS-1:0][FRAME_CNT_W-1:0]            received_frame;
  dof_ring_ptr_t                                                 received_rows;
  logic                                                          band_req_valid;
  dof_read_req_t                                                 band_req;
  logic                                                          band_rsp_ready;
  dof_read_rsp_t                                                 band_rsp;
  logic                                                          j_window_rsp_valid;
  logic          [WIN_READ_ROWS-1:0][ READ_LANES-1:0][PIX_W-1:0] j_window_rsp;

  // Frames without a reference follow each other, each placed at the next
  // multiple of eight after the last, as the pyramid places them.
  logic          frame_push;
  logic          frame_waiting;
  logic [1:0]    in_band;
  dof_cfg_t      held_cfg;
  dof_ring_ptr_t held_release;
  dof_ring_ptr_t next_base;
  dof_ring_ptr_t oldest_base;
  logic [FRAME_CNT_W-1:0] next_number;
  dof_front_t    front;

  assign frame_push = frame_valid && frame_ready;
  assign front.frame.frame = next_number;
  assign front.frame.buffer = next_number[0];
  assign front.frame.reference_ok = 1'b0;
  assign front.base = next_base;
  assign front.rows = cfg.height;

  always_ff @(posedge clk) begin
    held_cfg      <= cfg;
    held_release  <= j_release_ptr;
    frame_waiting <= frame_valid && !frame_ready;
    if (!rst_n) begin
      in_band     <= '0;
      next_number <= '0;
      next_base   <= first_base;
      oldest_base <= first_base;
    end else begin
      in_band <= in_band + 2'(frame_push) - 2'(frame_done);
      if (frame_push) begin
        next_number <= next_number + 1'b1;
        for (int level = 0; level < MAX_LEVELS; level++) begin
          next_base[level] <= next_base[level] + stride(level);
        end
      end
      if (frame_done) begin
        for (int level = 0; level < MAX_LEVELS; level++) begin
          oldest_base[level] <= oldest_base[level] + stride(level);
        end
      end
    end
  end

  function automatic ring_t stride(int unsigned level);
    return (32'(level) < 32'(cfg.levels)) ? round_eight(level_rows(level)) : '0;
  endfunction

  // the oldest frame has every row resident on every level in use
  logic all_resident;

  always_comb begin
    all_resident = 1'b1;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      if (level < int'(cfg.levels) && j_resident_ptr[level] != oldest_base[level] + level_rows(level)) begin
        all_resident = 1'b0;
      end
    end
  end

  // Sched releases rows in order and only rows that have been resident, and
  // the end of a frame rounds the release up to the next base. A frame
  // retires once its rows are resident.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (cfg == held_cfg);
      assume (!frame_waiting || frame_valid);
      for (int level = 0; level < MAX_LEVELS; level++) begin
        ring_t step;
        ring_t released;
        ring_t resident;
        step = j_release_ptr[level] - held_release[level];
        released = j_release_ptr[level] - oldest_base[level];
        resident = j_resident_ptr[level] - oldest_base[level];
        if (resident[RING_W-1]) begin
          resident = '0;
        end
        assume (!step[RING_W-1]);
        if (in_band == '0) begin
          assume (released == '0);
        end else if (resident >= level_rows(level) && resident[RING_W-1] == 1'b0) begin
          assume (released <= stride(level));
        end else begin
          assume (released <= resident);
        end
      end
    end
    assume (cfg.width >= WIDTH_W'(16) && cfg.width <= WIDTH_W'(MAX_WIDTH));
    assume (cfg.height >= HEIGHT_W'(8) && cfg.height <= HEIGHT_W'(16));
    assume (cfg.levels != '0 && 32'(cfg.levels) <= MAX_LEVELS);
    for (int level = 0; level < MAX_LEVELS; level++) begin
      assume (first_base[level][2:0] == '0);
    end
    assume (!frame_valid || in_band != 2'd2);
    assume (!frame_done || in_band != '0 && all_resident);
  end

  dof_band u_band (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (front),
      .frame_done        (frame_done),
      .frame_aborted     (1'b0),
      .frame_abort       (1'b0),
      .frame_drop        (1'b0),
      .axi_drained       (1'b0),
      .front_rows_valid  (1'b0),
      .front_rows        (cfg.height),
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
      .band_rsp_valid    (1'b0),
      .band_rsp_ready    (band_rsp_ready),
      .band_rsp          ('0),
      .band_rsp_tag      ('0),
      .prior_start       (1'b0),
      .prior_buffer      (1'b0),
      .prior_release     (1'b0),
      .prior_beat_valid  (),
      .prior_beat        (),
      .j_window_valid    (1'b0),
      .j_window_req      ('0),
      .j_window_rsp_valid(j_window_rsp_valid),
      .j_window_rsp      (j_window_rsp)
  );

  // no read for a frame without a reference
  p_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) !band_req_valid);

  // A frame is taken within ENTRY_WAIT cycles of its offer. Once it has
  // been in the band for ENTRY_WAIT cycles, its next row on each level is
  // resident within MARK_WAIT cycles whenever the row's slot has been
  // released.
  wait_t                  offer_wait;
  wait_t                  oldest_age;
  wait_t                  newest_age;
  wait_t [MAX_LEVELS-1:0] mark_wait;
  dof_ring_ptr_t          held_resident;

  always_ff @(posedge clk) begin
    held_resident <= j_resident_ptr;
    if (!rst_n) begin
      offer_wait <= '0;
      oldest_age <= '0;
      newest_age <= '0;
    end else begin
      offer_wait <= (frame_valid && !frame_ready) ? offer_wait + 1'b1 : '0;
      if (frame_push) begin
        newest_age <= '0;
      end else if (newest_age != '1) begin
        newest_age <= newest_age + 1'b1;
      end
      if (frame_push && (in_band == '0 || in_band == 2'd1 && frame_done)) begin
        oldest_age <= '0;
      end else if (frame_done) begin
        oldest_age <= (newest_age == '1) ? newest_age : newest_age + 1'b1;
      end else if (oldest_age != '1) begin
        oldest_age <= oldest_age + 1'b1;
      end
    end
  end

  p_frame_taken :
  assert property (@(posedge clk) disable iff (!rst_n) offer_wait <= wait_t'(ENTRY_WAIT));

  logic [MAX_LEVELS-1:0] behind;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      ring_t resident;
      ring_t released;
      logic [RING_W+1:0] goal;
      logic second;
      wait_t age;
      resident = j_resident_ptr[level] - oldest_base[level];
      released = j_release_ptr[level] - oldest_base[level];
      second = resident >= level_rows(level);
      goal = (RING_W + 2)'(released) + (RING_W + 2)'(ring_depth(level));
      if (in_band == 2'd2) begin
        if (goal > (RING_W + 2)'(stride(level) + level_rows(level))) begin
          goal = (RING_W + 2)'(stride(level) + level_rows(level));
        end
      end else if (goal > (RING_W + 2)'(level_rows(level))) begin
        goal = (RING_W + 2)'(level_rows(level));
      end
      if (goal > (RING_W + 2)'(level_rows(level)) && goal <= (RING_W + 2)'(stride(level))) begin
        goal = (RING_W + 2)'(level_rows(level));
      end
      age = (second || in_band == 2'd1) ? newest_age : oldest_age;
      behind[level] = in_band != '0 && level < int'(cfg.levels) && !resident[RING_W-1]
          && (RING_W + 2)'(resident) < goal && age >= wait_t'(ENTRY_WAIT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_wait <= '0;
    end else begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        mark_wait[level] <= (behind[level] && j_resident_ptr[level] == held_resident[level]) ?
            mark_wait[level] + 1'b1 : '0;
      end
    end
  end

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    p_resident_pace :
    assert property (@(posedge clk) disable iff (!rst_n) mark_wait[level] <= wait_t'(MARK_WAIT));
  end

  // The pyramid write of frame f waits on the band while it names frame
  // f - 2 with fewer rows received. A frame without a reference names
  // itself once the band has it, so only the frame after next waits on it.
  p_interlock_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_band == '0 || oldest_age < wait_t'(ENTRY_WAIT)
      || received_frame[0] == next_number - FRAME_CNT_W'(in_band));

  // reach: a row of the first frame resident on both levels, and the
  // longest wait for a row
  c_both_levels :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg.levels == LEVELS_W'(2) && in_band != '0
      && u_band.resident_row[0] != '0 && u_band.resident_row[1] != '0);
  c_mark_wait :
  cover property (@(posedge clk) disable iff (!rst_n) mark_wait[0] == wait_t'(MARK_WAIT));

endmodule
