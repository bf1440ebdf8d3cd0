// model state is kept in blocking assignments inside clocked processes, and counters
// start from their declared value because the model has no reset of its own
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module dof_tb_stream
  import dof_tb_pkg::faults_t;
(
    input  logic        clk,
    input  logic        tready,
    output logic        tvalid,
    output logic [15:0] tdata,
    output logic        tuser,
    output logic        tlast
);

  localparam int NO_FRAME = -1;

  typedef struct {
    logic [15:0] data;
    logic user;
    logic last;
    int unsigned gap;
    int frame;
    int row;
  } beat_t;

  beat_t beats[$];
  beat_t current;
  int unsigned gap_left = 0;
  longint unsigned cycle = 0;

  // per stream frame index
  longint unsigned backpressure[int];
  longint unsigned first_accept[int];
  longint unsigned last_accept[int];
  longint unsigned row_end[int][int];
  int unsigned beats_accepted = 0;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = 1'b0;
    tlast  = 1'b0;
  end

  function automatic faults_t no_faults();
    faults_t faults;
    faults.short_row = -1;
    faults.short_length = 0;
    faults.long_row = -1;
    faults.long_length = 0;
    faults.cut_rows = -1;
    faults.cut_pixels = 0;
    faults.extra_rows = 0;
    faults.stray_pixels = 0;
    return faults;
  endfunction

  function automatic void push(logic [15:0] data, logic user, logic last, int unsigned gap,
                               int frame, int row);
    beat_t beat;
    beat.data  = data;
    beat.user  = user;
    beat.last  = last;
    beat.gap   = gap;
    beat.frame = frame;
    beat.row   = row;
    beats.push_back(beat);
  endfunction

  // one frame of pixels in raster order, hblank idle cycles before every line and vblank
  // idle cycles before the first
  function automatic void queue_frame(input int frame, input logic [15:0] pixels[$],
                                      input int width, input int height, input int unsigned hblank,
                                      input int unsigned vblank, input faults_t faults);
    int rows;
    int length;
    int unsigned gap;
    logic [15:0] value;
    for (int index = 0; index < faults.stray_pixels; index++) begin
      push(16'(index), 1'b0, 1'b0, (index == 0) ? vblank : 0, NO_FRAME, -1);
      vblank = 0;
    end
    rows = (faults.cut_rows >= 0) ? faults.cut_rows : height;
    for (int row = 0; row < rows; row++) begin
      length = width;
      if (row == faults.short_row) length = faults.short_length;
      if (row == faults.long_row) length = faults.long_length;
      gap = (row == 0) ? vblank + hblank : hblank;
      for (int column = 0; column < length; column++) begin
        value = pixels[row*width+((column<width)?column : width-1)];
        push(value, row == 0 && column == 0, column == length - 1, (column == 0) ? gap : 0, frame,
             row);
      end
    end
    // the start of an interrupted line, without tlast
    if (faults.cut_rows >= 0 && faults.cut_rows < height) begin
      for (int column = 0; column < faults.cut_pixels; column++) begin
        push(pixels[rows*width+column], rows == 0 && column == 0, 1'b0,
             (column == 0) ? ((rows == 0) ? vblank + hblank : hblank) : 0, frame, rows);
      end
    end
    for (int row = 0; row < faults.extra_rows; row++) begin
      for (int column = 0; column < width; column++) begin
        push(pixels[column], 1'b0, column == width - 1, (column == 0) ? hblank : 0, NO_FRAME, -1);
      end
    end
  endfunction

  // drop every queued beat and the one presented, at the next edge
  bit flush_request = 1'b0;

  function automatic void flush();
    flush_request = 1'b1;
  endfunction

  function automatic bit idle();
    return beats.size() == 0 && !tvalid;
  endfunction

  // idle cycles of blanking still to run before the next beat
  function automatic bit in_gap();
    return !tvalid && (gap_left != 0 || (beats.size() != 0 && beats[0].gap != 0));
  endfunction

  function automatic bit busy();
    return beats.size() != 0 || tvalid || gap_left != 0;
  endfunction

  // the source is not reset by the engine reset, like an ISP outside the block
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (tvalid && tready) begin
      beats_accepted++;
      if (current.frame != NO_FRAME) begin
        if (current.user) begin
          first_accept[current.frame] = cycle;
          backpressure[current.frame] = 0;
        end
        last_accept[current.frame] = cycle;
        if (current.last) row_end[current.frame][current.row] = cycle;
      end
    end else if (tvalid && current.frame != NO_FRAME && first_accept.exists(current.frame)) begin
      backpressure[current.frame]++;
    end

    if (flush_request) begin
      flush_request = 1'b0;
      beats.delete();
      gap_left = 0;
      tvalid <= 1'b0;
    end else if (!tvalid || tready) begin
      if (beats.size() != 0 && gap_left == 0 && beats[0].gap != 0) begin
        gap_left = beats[0].gap;
        beats[0].gap = 0;
      end
      if (gap_left != 0) begin
        gap_left--;
        tvalid <= 1'b0;
      end else if (beats.size() != 0) begin
        current = beats.pop_front();
        tvalid <= 1'b1;
        tdata  <= current.data;
        tuser  <= current.user;
        tlast  <= current.last;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

endmodule
