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
    input  logic                                                     clear,
    input  logic            [         WIDTH_W-1:0]                   width,
    input  logic            [        HEIGHT_W-1:0]                   height,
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

  // write side, rows in turn from row 0
  logic [    BEAT_W-1:0] write_beat;
  logic [ROW_SLOT_W-1:0] write_slot;
  logic [  HEIGHT_W-1:0] released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat <= '0;
      write_slot <= '0;
      rows       <= '0;
      released   <= '0;
    end else if (clear) begin
      write_beat <= '0;
      write_slot <= '0;
      rows       <= '0;
      released   <= '0;
    end else begin
      if (beat_valid) begin
        write_beat <= beat.last ? '0 : write_beat + 1'b1;
        if (beat.last) begin
          write_slot <= write_slot + 1'b1;
          rows       <= rows + 1'b1;
        end
      end
      if (release_row) begin
        released <= released + 1'b1;
      end
    end
  end

  // store
  logic              ram_enable;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_enable = beat_valid || read_valid;
  assign ram_addr   = beat_valid ? {write_slot, write_beat} : {read_row[ROW_SLOT_W-1:0], read_beat};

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
  logic [ HEIGHT_W:0] held;

  assign last_beat = ((width + WIDTH_W'(PRIOR_BEAT_WORDS - 1)) >> $clog2(PRIOR_BEAT_WORDS)) - 1'b1;
  assign held = (HEIGHT_W + 1)'(rows) - (HEIGHT_W + 1)'(released) + (HEIGHT_W + 1)'(write_beat != '0);

  a_store_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= PRIOR_STORE_ROWS);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !clear && write_beat == '0 |-> 32'(rows - released) < PRIOR_STORE_ROWS);

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !clear |-> beat.last == (WIDTH_W'(write_beat) == last_beat) && rows < height);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !clear |-> HEIGHT_W'(read_row) < rows && HEIGHT_W'(read_row) >= released
      && 32'(read_beat) < ROW_BEATS);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_row && !clear |-> released < rows);

  // a beat has no backpressure, so the reader must wait for a free port
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid && beat_valid));

  a_ram_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_enable));
`endif

endmodule
