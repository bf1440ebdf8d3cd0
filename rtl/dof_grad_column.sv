module dof_grad_column
  import dof_pkg::*;
  import dof_grad_pkg::*;
#(
    parameter type word_req_t = dof_word_req_t,
    parameter int unsigned MID_DEPTH = 4,
    parameter int unsigned SIDE_DEPTH = 3,
    parameter int unsigned COLUMN_DEPTH = 2 * WORD_PIX,
    parameter int unsigned WRITE_DEPTH = 4,
    localparam int unsigned MID_COUNT_W = $clog2(MID_DEPTH + 1),
    localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic          job_valid,
    output logic          job_ready,
    // the I slots of a job are for the fetcher
    /* verilator lint_off UNUSEDSIGNAL */
    input  dof_grad_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dof_ring_ptr_t release_ptr,
    output dof_ring_ptr_t write_ptr,

    output logic                    mid_pop,
    input  logic [    I_WORD_W-1:0] mid_head,
    input  logic [    I_WORD_W-1:0] mid_next,
    input  logic [ MID_COUNT_W-1:0] mid_count,
    output logic                    up_pop,
    input  logic [    I_WORD_W-1:0] up_head,
    input  logic [SIDE_COUNT_W-1:0] up_count,
    output logic                    down_pop,
    input  logic [    I_WORD_W-1:0] down_head,
    input  logic [SIDE_COUNT_W-1:0] down_count,
    output logic                    leave_pop,
    input  logic [  IXY_WORD_W-1:0] leave_head,
    input  logic [SIDE_COUNT_W-1:0] leave_count,

    output logic                       write_word_valid,
    input  logic                       write_word_ready,
    output word_req_t                  write_word_req,
    output logic      [IXY_WORD_W-1:0] write_word_data,

    output logic             column_valid,
    input  logic             column_ready,
    output dof_grad_column_t column
);

  localparam int unsigned PIX_IDX_W = $clog2(WORD_PIX);
  localparam int unsigned PRODUCT_W = 32;
  localparam int unsigned WEIGHTED_W = 16;
  localparam int unsigned COLUMN_SUM_W = 2 * COLUMN_SQ_W + COLUMN_XY_W;
  localparam int unsigned MIN_OVERLAP_WIDTH = 4;
  localparam int unsigned STAGES = 5;
  localparam int unsigned ROW_WORDS = (level_width(0) + WORD_PIX - 1) / WORD_PIX;
  localparam int unsigned TAG_W = $clog2(4 * MAX_LEVELS * WIN_MAX * ROW_WORDS);

  // column-sum regions, one per level
  function automatic int unsigned region_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned index = 0; index < level; index++) begin
      base += level_width(index);
    end
    return base;
  endfunction

  localparam int unsigned SUM_WORDS = region_base(MAX_LEVELS);
  localparam int unsigned SUM_ADDR_W = $clog2(SUM_WORDS);

  typedef logic [MAX_LEVELS-1:0][SUM_ADDR_W-1:0] region_table_t;

  function automatic region_table_t region_table();
    region_table_t table_value;
    for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
      table_value[level] = SUM_ADDR_W'(region_base(level));
    end
    return table_value;
  endfunction

  localparam region_table_t REGION_BASE = region_table();

  typedef struct packed {
    logic [LEVEL_W-1:0]    level;
    logic [SUM_ADDR_W-1:0] address;
    logic [PIX_IDX_W-1:0]  pixel;
    logic [WORD_IDX_W-1:0] word;
    logic [WEIGHT_W-1:0]   weight;
    logic                  clear;
    logic                  emit;
    logic                  write;
    logic                  word_end;
    logic                  first;
    logic                  last;
    logic [RING_W-1:0]     counter;
    logic [TAG_W-1:0]      word_tag;
  } control_t;

  typedef struct packed {
    dof_grad_column_t column;
    logic [TAG_W-1:0] word_tag;
  } column_entry_t;

  // A column waits in its FIFO until the Ix/Iy word that holds it is in the
  // store, because the warp reads that word soon after the tensor and the
  // write can be held off by window reads for many cycles. The FIFO must hold
  // a whole word of columns for the word end to launch behind a waiting
  // column, and a second word keeps the column pass from stalling on the
  // columns that wait at the start of every row. Preload passes launch words
  // with no column, so the word numbers are wide enough for every level's
  // preload to pass a waiting column.
  if (COLUMN_DEPTH < WORD_PIX) begin : g_depth_check
    $error("column FIFO shallower than one Ix/Iy word");
  end

  // launch phase: reads on even cycles, writes five cycles later on odd ones
  logic phase;
  logic [X_W-1:0] column_index;
  logic [STAGES:1] stage_valid;
  control_t stage_control[STAGES:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  // launch checks
  logic [PIX_IDX_W-1:0] pixel;
  logic last_column;
  logic word_end;
  logic start_ok;
  logic streams_ok;
  logic credit_ok;
  logic launch;
  logic [RING_W-1:0] release_distance;
  logic [$clog2(COLUMN_DEPTH+1)-1:0] column_count;
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  logic [2:0] column_inflight;

  assign pixel = column_index[PIX_IDX_W-1:0];
  assign last_column = 32'(column_index) == 32'(job.width) - 1;
  assign word_end = pixel == PIX_IDX_W'(WORD_PIX - 1) || last_column;
  assign release_distance = job.counter - release_ptr[job.level];

  // A narrow level would read a column sum before the previous pass has
  // written it back, so its passes start on an empty pipeline.
  assign start_ok = column_index != '0 ||
      ((!job.write || 32'(release_distance) < GRAD_ROWS) &&
       (32'(job.width) >= MIN_OVERLAP_WIDTH || stage_valid == '0));

  assign streams_ok = up_count != '0 && down_count != '0 &&
      (!job.leave || leave_count != '0) &&
      (32'(mid_count) >= ((pixel == PIX_IDX_W'(WORD_PIX - 1) && !last_column) ? 2 : 1));

  always_comb begin
    column_inflight = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      column_inflight += 3'(stage_valid[stage] && stage_control[stage].emit);
    end
  end

  assign credit_ok = (!job.emit || 32'(column_count) + 32'(column_inflight) < COLUMN_DEPTH) &&
      (!job.write || !word_end ||
       32'(write_count) + 32'(stage_valid[1] && stage_control[1].write &&
                              stage_control[1].word_end) < WRITE_DEPTH);

  assign launch = !clear && !phase && job_valid && start_ok && streams_ok && credit_ok;
  assign job_ready = launch && last_column;
  assign mid_pop = launch && word_end;
  assign up_pop = launch && word_end;
  assign down_pop = launch && word_end;
  assign leave_pop = launch && word_end && job.leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_index <= '0;
    end else if (clear) begin
      column_index <= '0;
    end else if (launch) begin
      column_index <= last_column ? '0 : column_index + 1'b1;
    end
  end

  // Ix/Iy words numbered in launch order, and the count of those written
  logic [TAG_W-1:0] words_launched;
  logic [TAG_W-1:0] words_written;
  logic [TAG_W-1:0] launch_tag;
  logic write_accept;

  assign launch_tag = words_launched + TAG_W'(job.write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_launched <= '0;
      words_written  <= '0;
    end else begin
      // words launched but never pushed are dropped in a clear
      if (clear) begin
        words_launched <= words_written + TAG_W'(write_count);
      end else if (launch && job.write && word_end) begin
        words_launched <= launch_tag;
      end
      if (write_accept) begin
        words_written <= words_written + 1'b1;
      end
    end
  end

  // pixel selection, clamped at both row ends
  logic [PIX_W-1:0] previous_pixel;
  logic [PIX_W-1:0] pick_left;
  logic [PIX_W-1:0] pick_right;

  function automatic logic [PIX_W-1:0] pixel_of(logic [I_WORD_W-1:0] word,
                                                logic [PIX_IDX_W-1:0] index);
    return word[index*PIX_W+:PIX_W];
  endfunction

  always_comb begin
    if (column_index == '0) begin
      pick_left = pixel_of(mid_head, '0);
    end else if (pixel == '0) begin
      pick_left = previous_pixel;
    end else begin
      pick_left = pixel_of(mid_head, pixel - 1'b1);
    end
    if (last_column) begin
      pick_right = pixel_of(mid_head, pixel);
    end else if (pixel == PIX_IDX_W'(WORD_PIX - 1)) begin
      pick_right = pixel_of(mid_next, '0);
    end else begin
      pick_right = pixel_of(mid_head, pixel + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (mid_pop) previous_pixel <= pixel_of(mid_head, PIX_IDX_W'(WORD_PIX - 1));
  end

  // valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], launch};
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      stage_control[1] <= '{
          level: job.level,
          address: REGION_BASE[job.level] + SUM_ADDR_W'(column_index),
          pixel: pixel,
          word: WORD_IDX_W'(column_index >> PIX_IDX_W),
          weight: job.weight,
          clear: job.clear,
          emit: job.emit,
          write: job.write,
          word_end: word_end,
          first: column_index == '0,
          last: last_column,
          counter: job.counter,
          word_tag: launch_tag
      };
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (stage_valid[stage-1]) stage_control[stage] <= stage_control[stage-1];
    end
  end

  // 1: pixels
  logic [PIX_W-1:0] s1_left;
  logic [PIX_W-1:0] s1_right;
  logic [PIX_W-1:0] s1_up;
  logic [PIX_W-1:0] s1_down;
  logic signed [GRAD_W-1:0] s1_leave_x;
  logic signed [GRAD_W-1:0] s1_leave_y;
  logic [IXY_W-1:0] leave_pixel;

  assign leave_pixel = leave_head[pixel*IXY_W+:IXY_W];

  always_ff @(posedge clk) begin
    if (launch) begin
      s1_left <= pick_left;
      s1_right <= pick_right;
      s1_up <= pixel_of(up_head, pixel);
      s1_down <= pixel_of(down_head, pixel);
      s1_leave_x <= job.leave ? leave_pixel[GRAD_W-1:0] : '0;
      s1_leave_y <= job.leave ? leave_pixel[IXY_W-1:GRAD_W] : '0;
    end
  end

  // 2: gradients
  logic signed [GRAD_W-1:0] s1_ix;
  logic signed [GRAD_W-1:0] s1_iy;
  logic signed [GRAD_W-1:0] s2_ix;
  logic signed [GRAD_W-1:0] s2_iy;
  logic signed [GRAD_W-1:0] s2_leave_x;
  logic signed [GRAD_W-1:0] s2_leave_y;
  logic [COLUMN_SUM_W-1:0] sum_rdata;

  assign s1_ix = signed'(GRAD_W'(s1_right)) - signed'(GRAD_W'(s1_left));
  assign s1_iy = signed'(GRAD_W'(s1_down)) - signed'(GRAD_W'(s1_up));

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      s2_ix <= s1_ix;
      s2_iy <= s1_iy;
      s2_leave_x <= s1_leave_x;
      s2_leave_y <= s1_leave_y;
    end
  end

  // 3: entering gradients times the row weight, old column sums
  logic signed [WEIGHTED_W-1:0] s3_weighted_x;
  logic signed [WEIGHTED_W-1:0] s3_weighted_y;
  logic signed [GRAD_W-1:0] s3_ix;
  logic signed [GRAD_W-1:0] s3_iy;
  logic signed [GRAD_W-1:0] s3_leave_x;
  logic signed [GRAD_W-1:0] s3_leave_y;
  logic [COLUMN_SUM_W-1:0] s3_old;
  logic signed [WEIGHT_W:0] s2_weight;

  assign s2_weight = signed'({1'b0, stage_control[2].weight});

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      s3_weighted_x <= s2_ix * s2_weight;
      s3_weighted_y <= s2_iy * s2_weight;
      s3_ix <= s2_ix;
      s3_iy <= s2_iy;
      s3_leave_x <= s2_leave_x;
      s3_leave_y <= s2_leave_y;
      s3_old <= stage_control[2].clear ? '0 : sum_rdata;
    end
  end

  // 4: products
  logic signed [PRODUCT_W-1:0] s4_enter_xx;
  logic signed [PRODUCT_W-1:0] s4_enter_xy;
  logic signed [PRODUCT_W-1:0] s4_enter_yy;
  logic signed [PRODUCT_W-1:0] s4_leave_xx;
  logic signed [PRODUCT_W-1:0] s4_leave_xy;
  logic signed [PRODUCT_W-1:0] s4_leave_yy;
  logic [COLUMN_SUM_W-1:0] s4_old;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      s4_enter_xx <= s3_weighted_x * s3_ix;
      s4_enter_xy <= s3_weighted_x * s3_iy;
      s4_enter_yy <= s3_weighted_y * s3_iy;
      s4_leave_xx <= s3_leave_x * s3_leave_x;
      s4_leave_xy <= s3_leave_x * s3_leave_y;
      s4_leave_yy <= s3_leave_y * s3_leave_y;
      s4_old <= s3_old;
    end
  end

  // 5: column-sum changes
  logic signed [PRODUCT_W-1:0] s5_delta_xx;
  logic signed [PRODUCT_W-1:0] s5_delta_xy;
  logic signed [PRODUCT_W-1:0] s5_delta_yy;
  logic [COLUMN_SUM_W-1:0] s5_old;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      s5_delta_xx <= s4_enter_xx - s4_leave_xx;
      s5_delta_xy <= s4_enter_xy - s4_leave_xy;
      s5_delta_yy <= s4_enter_yy - s4_leave_yy;
      s5_old <= s4_old;
    end
  end

  // new column sums, written back and passed on
  dof_grad_column_t updated;
  logic [COLUMN_SQ_W-1:0] old_xx;
  logic signed [COLUMN_XY_W-1:0] old_xy;
  logic [COLUMN_SQ_W-1:0] old_yy;

  assign {old_xx, old_xy, old_yy} = s5_old;
  assign updated.xx = COLUMN_SQ_W'(PRODUCT_W'(old_xx) + s5_delta_xx);
  assign updated.xy = COLUMN_XY_W'(PRODUCT_W'(old_xy) + s5_delta_xy);
  assign updated.yy = COLUMN_SQ_W'(PRODUCT_W'(old_yy) + s5_delta_yy);
  assign updated.first = stage_control[STAGES].first;
  assign updated.last = stage_control[STAGES].last;

  logic sum_enable;
  logic sum_write;
  logic [SUM_ADDR_W-1:0] sum_address;

  assign sum_write = stage_valid[STAGES];
  assign sum_enable = launch || sum_write;
  assign sum_address = sum_write ? stage_control[STAGES].address :
      REGION_BASE[job.level] + SUM_ADDR_W'(column_index);

  // The request is registered per macro row for timing, so the old sums
  // arrive in stage 2 and every write lands one cycle after its stage.
  dof_ram #(
      .WORDS        (SUM_WORDS),
      .WIDTH        (COLUMN_SUM_W),
      .ADDRESS_STAGE(1'b1)
  ) u_sums (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(sum_enable),
      .write (sum_write),
      .addr  (sum_address),
      .wdata ({updated.xx, updated.xy, updated.yy}),
      .rdata (sum_rdata)
  );

  logic column_push;
  logic [$clog2(COLUMN_DEPTH+1)-1:0] column_fifo_count;
  column_entry_t column_in;
  column_entry_t column_head;
  logic column_head_valid;
  logic [TAG_W-1:0] tag_distance;
  logic head_stored;

  assign column_push  = !clear && stage_valid[STAGES] && stage_control[STAGES].emit;
  assign column_count = column_fifo_count;
  assign column_in    = '{column: updated, word_tag: stage_control[STAGES].word_tag};

  assign tag_distance = column_head.word_tag - words_written;
  assign head_stored = clear || tag_distance == '0 || tag_distance[TAG_W-1];
  assign column_valid = column_head_valid && head_stored;
  assign column = column_head.column;

  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (COLUMN_DEPTH),
      .payload_t(column_entry_t)
  ) u_columns (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (column_push),
      .in_ready (),
      .in_data  (column_in),
      .out_valid(column_head_valid),
      .out_ready(column_ready && head_stored),
      .out_data (column_head),
      .count    (column_fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // entering Ix/Iy words to the store
  logic [IXY_WORD_W-1:0] word_buffer;
  logic [IXY_WORD_W-1:0] word_merged;
  logic write_push;
  dof_grad_write_t write_entry;
  dof_grad_write_t write_head;
  logic write_valid;

  always_comb begin
    word_merged = word_buffer;
    word_merged[stage_control[1].pixel*IXY_W+:IXY_W] = {s1_iy, s1_ix};
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) word_buffer <= word_merged;
  end

  assign write_push = !clear && stage_valid[1] && stage_control[1].write
      && stage_control[1].word_end;
  assign write_entry = '{
          level: stage_control[1].level,
          slot: SLOT_W'(stage_control[1].counter % GRAD_ROWS),
          word: stage_control[1].word,
          row_end: stage_control[1].last,
          counter: stage_control[1].counter,
          data: word_merged
      };

  /* verilator lint_off PINCONNECTEMPTY */
  dof_fifo #(
      .DEPTH    (WRITE_DEPTH),
      .payload_t(dof_grad_write_t)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (),
      .in_data  (write_entry),
      .out_valid(write_valid),
      .out_ready(write_word_ready),
      .out_data (write_head),
      .count    (write_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign write_word_valid = write_valid;
  assign write_accept = write_valid && write_word_ready;
  assign write_word_data = write_head.data;

  always_comb begin
    write_word_req = '0;
    write_word_req.write = 1'b1;
    write_word_req.level = write_head.level;
    write_word_req.slot = write_head.slot;
    write_word_req.word = write_head.word;
  end

  // rows below the write pointer are complete in the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (write_accept && write_head.row_end) begin
      write_ptr[write_head.level] <= write_head.counter + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_word_valid && !write_word_ready |=> write_word_valid && $stable(
      write_word_req
  ));

  a_column_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      column_push |-> 32'(column_fifo_count) < COLUMN_DEPTH || column_ready);

  a_write_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push |-> 32'(write_count) < WRITE_DEPTH || write_word_ready);

  a_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !launch && !job_ready && !column_push && !write_push);

  a_launch_on_even_phase :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !phase);

  a_sum_write_on_odd_phase :
  assert property (@(posedge clk) disable iff (!rst_n) sum_write |-> phase);

  a_column_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      column_head_valid |->
      TAG_W'(words_launched + 1'b1 - column_head.word_tag) < TAG_W'(1 << (TAG_W - 2)))
  else $error("waiting column too far behind the launched Ix/Iy words");

  a_released_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_accept |-> 32'(RING_W'(write_head.counter - release_ptr[write_head.level])) < GRAD_ROWS);

  a_column_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 32'(column_index) < 32'(job.width));
`endif

endmodule
