module dof_sched_prior
  import dof_pkg::*;
#(
    // beats of a row slot, rounded up to whole groups and then to a power of two
    localparam int unsigned GROUP_BEATS = GROUP_PIX / PRIOR_BEAT_WORDS,
    localparam int unsigned ROW_BEATS = (PRIOR_BEATS + GROUP_BEATS - 1) / GROUP_BEATS * GROUP_BEATS,
    localparam int unsigned BEAT_W = (ROW_BEATS > 1) ? $clog2(ROW_BEATS) : 1,
    localparam int unsigned ROW_SLOT_W = $clog2(PRIOR_STORE_ROWS)
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     frame_start,
    input  logic                                                     flush,
    input  logic            [         WIDTH_W-1:0]                   width,
    input  logic                                                     beat_valid,
    input  dof_prior_beat_t                                          beat,
    input  logic                                                     read_valid,
    input  logic            [             Y_W-1:0]                   read_row,
    input  logic            [          BEAT_W-1:0]                   read_beat,
    output logic            [PRIOR_BEAT_WORDS-1:0][PRIOR_WORD_W-1:0] read_data,
    input  logic                                                     release_row,
    output logic            [        HEIGHT_W-1:0]                   rows
);

  localparam int unsigned WORDS = PRIOR_STORE_ROWS << BEAT_W;
  localparam int unsigned ADDR_W = ROW_SLOT_W + BEAT_W;

  if (PRIOR_STORE_ROWS < 2 || (PRIOR_STORE_ROWS & (PRIOR_STORE_ROWS - 1)) != 0) begin : g_rows_check
    $error("PRIOR_STORE_ROWS must be a power of two");
  end

  // rows in turn, row 0 of the frame in base_slot
  // The first beats of a frame can come before its frame start, because the
  // band reads from the cycle after back_start. The rows held at a frame start
  // are therefore kept and become the first rows of the frame.
  logic [    BEAT_W-1:0] write_beat;
  logic [ROW_SLOT_W-1:0] write_slot;
  logic [ROW_SLOT_W-1:0] base_slot;
  logic [  HEIGHT_W-1:0] released;
  logic [  HEIGHT_W-1:0] held;
  logic                  row_end;

  assign held    = rows - released;
  assign row_end = beat_valid && beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat <= '0;
      write_slot <= '0;
      base_slot  <= '0;
      rows       <= '0;
      released   <= '0;
    end else if (flush) begin
      write_beat <= '0;
      write_slot <= '0;
      base_slot  <= '0;
      rows       <= '0;
      released   <= '0;
    end else begin
      if (beat_valid) begin
        write_beat <= beat.last ? '0 : write_beat + 1'b1;
      end
      if (row_end) begin
        write_slot <= write_slot + 1'b1;
      end

      if (frame_start) begin
        base_slot <= write_slot - ROW_SLOT_W'(held);
        rows      <= held + HEIGHT_W'(row_end);
        released  <= '0;
      end else begin
        if (row_end) begin
          rows <= rows + 1'b1;
        end
        if (release_row) begin
          released <= released + 1'b1;
        end
      end
    end
  end

  // store
  logic              ram_enable;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_enable = beat_valid || read_valid;
  assign ram_addr = beat_valid ? {write_slot, write_beat} : {base_slot + read_row[ROW_SLOT_W-1:0], read_beat};

  dof_ram #(
      .WORDS        (WORDS),
      .WIDTH        (AXI_DATA_W),
      .ADDRESS_STAGE(1'b1)
  ) u_store (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ram_enable),
      .write (beat_valid),
      .addr  (ram_addr),
      .wdata (beat.words),
      .rdata (read_data)
  );

`ifndef SYNTHESIS
  logic [WIDTH_W-1:0] last_beat;

  assign last_beat = ((width + WIDTH_W'(PRIOR_BEAT_WORDS - 1)) >> $clog2(PRIOR_BEAT_WORDS)) - 1'b1;

  a_store_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows >= released && 32'(held) + 32'(write_beat != '0) <= PRIOR_STORE_ROWS);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !flush && write_beat == '0 |-> 32'(held) < PRIOR_STORE_ROWS);

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !flush |-> beat.last == (WIDTH_W'(write_beat) == last_beat));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !flush && !frame_start |-> HEIGHT_W'(read_row) < rows
      && HEIGHT_W'(read_row) >= released && 32'(read_beat) < ROW_BEATS);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_row && !flush |-> !frame_start && released < rows);

  // a beat has no backpressure, so the reader must wait for a free port
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid && beat_valid));

  a_ram_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_enable));
`endif

endmodule
