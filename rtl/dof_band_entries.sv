module dof_band_entries
  import dof_pkg::*;
  import dof_band_pkg::*;
#(
    parameter type frame_t = dof_front_t,
    parameter type entry_t = dof_band_entry_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic frame_drop,

    // frames in back-end order, the oldest retired by frame_done
    input  logic   frame_valid,
    output logic   frame_ready,
    input  frame_t frame,
    input  logic   frame_done,
    input  logic   frame_aborted,

    // final row count of the newest frame, and its rows already requested
    input logic                           front_rows_valid,
    input logic          [  HEIGHT_W-1:0] front_rows,
    input dof_band_row_t [MAX_LEVELS-1:0] issued_rows,

    output entry_t        [BAND_ENTRIES-1:0]                             entry,
    output logic          [BAND_ENTRIES-1:0]                             entry_valid,
    output logic          [BAND_ENTRIES-1:0]                             entry_ready,
    output logic          [BAND_ENTRIES-1:0][MAX_LEVELS-1:0][SLOT_W-1:0] entry_slot,
    output logic          [BAND_ENTRIES-1:0]                             entry_release,
    output dof_band_seq_t                                                alloc_seq,
    output dof_band_seq_t                                                retire_seq,
    output dof_band_seq_t                                                newest_seq,
    output logic                                                         drop_entry
);

  localparam int unsigned MOD_W = RING_W + SLOT_W;
  localparam int unsigned STEP_W = $clog2(RING_W + 2);

  typedef dof_band_seq_t seq_t;
  typedef dof_band_row_t row_t;

  function automatic logic [SLOT_W:0] ring_depth(int unsigned level);
    return (SLOT_W + 1)'(store_rows(STORE_J, level));
  endfunction

  function automatic row_t rows_at(logic [HEIGHT_W-1:0] rows, int unsigned level);
    return row_t'(level_size(32'(rows), level));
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
  logic drop_offered;

  // A frame offered during an abort, or still offered when it is dropped, is
  // withdrawn by the scheduler in that cycle and never taken here.
  assign frame_ready  = !mod_busy && !entry_valid[alloc_seq[0]];
  assign accept_frame = frame_valid && frame_ready && !flush && !frame_drop;

  // The final row count of a truncated frame can arrive while the frame still
  // waits to be taken, so it is held until then.
  logic held_valid;
  logic [HEIGHT_W-1:0] held_rows;
  logic [HEIGHT_W-1:0] accept_rows;
  logic rows_update;
  logic newest_index;

  assign accept_rows = front_rows_valid ? front_rows : held_valid ? held_rows : frame.rows;
  assign newest_seq = alloc_seq - 1'b1;
  assign newest_index = newest_seq[0];
  assign rows_update = front_rows_valid && !flush && !frame_valid && !frame_drop
      && entry_valid[newest_index] && entry[newest_index].seq == newest_seq;

  // A dropped frame is the newest, offered or held in an entry. It leaves its
  // entry at once, and the next frame takes the same sequence number. Reads
  // of an entry still in flight when it is dropped or retired are marked dead
  // where they wait, so a reused sequence number never takes them.
  assign drop_offered = frame_drop && !flush && frame_valid;
  assign drop_entry = frame_drop && !flush && !frame_valid && entry_valid[newest_index]
      && entry[newest_index].seq == newest_seq;

  always_comb begin
    entry_release = '0;
    if (drop_entry) begin
      entry_release[newest_index] = 1'b1;
    end
    if (frame_done && !frame_aborted && !flush) begin
      entry_release[retire_seq[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_rows  <= '0;
    end else if (flush || accept_frame || frame_drop) begin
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
    end else if (flush) begin
      entry_valid <= '0;
      entry_ready <= '0;
      retire_seq <= alloc_seq;
      mod_busy <= 1'b0;
    end else begin
      if (drop_entry) begin
        entry_valid[newest_index] <= 1'b0;
        entry_ready[newest_index] <= 1'b0;
        alloc_seq <= newest_seq;
        mod_busy <= 1'b0;
      end else if (accept_frame) begin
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
      entry[alloc_seq[0]].frame_number <= frame.frame.frame;
      entry[alloc_seq[0]].reference_ok <= frame.frame.reference_ok;
      entry[alloc_seq[0]].buffer <= frame.frame.buffer;
      entry[alloc_seq[0]].base <= frame.base;
      entry[alloc_seq[0]].seq <= alloc_seq;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        entry[alloc_seq[0]].height[level] <= rows_at(accept_rows, level);
        entry[alloc_seq[0]].span[level]   <= rows_at(accept_rows, level);
      end
      for (int level = 0; level < MAX_LEVELS; level++) begin
        remainder[level] <= (RING_W + 1)'(last_slot[level]) +
            (RING_W + 1)'(RING_W'(frame.base[level] - last_base[level]));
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
    end else if (!flush && !drop_entry && !accept_frame && mod_busy && mod_step == '0) begin
      last_base <= entry[alloc_seq[0]^1'b1].base;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        last_slot[level] <= SLOT_W'(remainder[level]);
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
        |-> RING_W'(frame.base[level] - last_base[level]) < RING_W'(1 << (RING_W - 1)))
    else $error("level %0d frame base behind the last one", level);
  end

  a_rows_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_rows_valid && frame_valid |-> !held_valid)
  else $error("final row counts of two frames held at once");

  a_drop_in_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_drop && !flush |-> drop_offered || drop_entry)
  else $error("dropped frame neither offered nor held by the band");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_release & ~entry_valid) == '0)
  else $error("band entry released while free");

  a_drop_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_entry && frame_done && !frame_aborted |-> retire_seq != newest_seq)
  else $error("dropped frame retired by the back end");
`endif

endmodule
