// one package holds the testbench classes
/* verilator lint_off DECLFILENAME */
package dof_tb_pkg;

  import dof_axi_dram_pkg::*;

  localparam int unsigned MAX_TB_LEVELS = 8;

  // faults of one stream frame, -1 or 0 when absent
  typedef struct {
    int short_row;
    int short_length;
    int long_row;
    int long_length;
    int cut_rows;
    int cut_pixels;
    int extra_rows;
    int stray_pixels;
  } faults_t;

  function automatic int unsigned round_up64(int unsigned value);
    return (value + 63) / 64 * 64;
  endfunction

  function automatic int unsigned level_size(int unsigned size, int unsigned level);
    for (int unsigned index = 0; index < level; index++) size = (size + 1) / 2;
    return size;
  endfunction

  // hex file as written by the case generator, comment lines skipped
  function automatic bit read_hex(string path, ref logic [31:0] values[$]);
    int file;
    string line;
    logic [31:0] value;
    values.delete();
    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      if (line.len() < 1 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", value) == 1) values.push_back(value);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  class dof_tb_frame;
    logic [15:0] pixels[$];
    logic [31:0] words [$];
    logic [31:0] stats [$];
    logic [31:0] prior [$];
  endclass

  class dof_tb_case;
    string name;
    string dir;
    int width;
    int height;
    int levels;
    int window_sel;
    int iterations;
    int input_12bit;
    int median_en;
    int conf_threshold;
    int v_range;
    int frames;
    dof_tb_frame frame[$];

    // stream faults of the case, -1 when absent; the short line is read by the test sequences
    int cut_frame = -1;
    int cut_rows = -1;
    /* verilator lint_off UNUSEDSIGNAL */
    int short_frame = -1;
    int short_row = -1;
    int short_length = -1;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] cut_words[$];
    logic [31:0] cut_stats[$];

    // prior maps, loaded where the case has them
    int prior_enable = 0;
    bit prior_used[int];
    logic [31:0] cut_prior[$];

    function automatic bit load(string root, string case_name);
      int file;
      string line;
      string key;
      string value;
      logic [31:0] values[$];
      dof_tb_frame data;
      name = case_name;
      dir  = {root, "/", case_name};
      file = $fopen({dir, "/cfg"}, "r");
      if (file == 0) begin
        $error("case %s: no cfg in %s", name, dir);
        return 1'b0;
      end
      while (!$feof(
          file
      )) begin
        line = "";
        if ($fgets(line, file) == 0) break;
        if (line.len() < 3 || line.substr(0, 1) == "//") continue;
        key   = "";
        value = "";
        for (int index = 0; index < line.len(); index++) begin
          if (line[index] == "=") begin
            key   = line.substr(0, index - 1);
            value = line.substr(index + 1, line.len() - 1);
            break;
          end
        end
        case (key)
          "width": width = value.atoi();
          "height": height = value.atoi();
          "levels": levels = value.atoi();
          "window_sel": window_sel = value.atoi();
          "iterations": iterations = value.atoi();
          "input_12bit": input_12bit = value.atoi();
          "median_en": median_en = value.atoi();
          "conf_threshold": conf_threshold = value.atoi();
          "v_range": v_range = value.atoi();
          "frames": frames = value.atoi();
          "cut_frame": cut_frame = value.atoi();
          "cut_rows": cut_rows = value.atoi();
          "short_frame": short_frame = value.atoi();
          "short_row": short_row = value.atoi();
          "short_length": short_length = value.atoi();
          "prior_enable": prior_enable = value.atoi();
          default: begin
            if (key.len() > 10 && key.substr(0, 9) == "prior_used") begin
              prior_used[key.substr(10, key.len() - 1).atoi()] = value.atoi() != 0;
            end
          end
        endcase
      end
      $fclose(file);

      for (int index = 0; index < frames; index++) begin
        data = new();
        if (!read_hex(
                $sformatf("%s/frame%0d.hex", dir, index), values
            ) || values.size() != width * height) begin
          $error("case %s: frame%0d.hex missing or not %0d values", name, index, width * height);
          return 1'b0;
        end
        foreach (values[position]) data.pixels.push_back(values[position][15:0]);
        if (!read_hex(
                $sformatf("%s/words%0d.hex", dir, index), data.words
            ) || data.words.size() != width * height) begin
          $error("case %s: words%0d.hex missing or not %0d values", name, index, width * height);
          return 1'b0;
        end
        if (!read_hex(
                $sformatf("%s/stats%0d.hex", dir, index), data.stats
            ) || data.stats.size() != 65) begin
          $error("case %s: stats%0d.hex missing or not 65 values", name, index);
          return 1'b0;
        end
        void'(read_hex($sformatf("%s/prior%0d.hex", dir, index), data.prior));
        frame.push_back(data);
      end

      if (cut_frame >= 0) begin
        if (!read_hex(
                {dir, "/cut_words.hex"}, cut_words
            ) || cut_words.size() != width * cut_rows || !read_hex(
                {dir, "/cut_stats.hex"}, cut_stats
            ) || cut_stats.size() != 65) begin
          $error("case %s: cut_words.hex or cut_stats.hex missing or of the wrong size", name);
          return 1'b0;
        end
        void'(read_hex({dir, "/cut_prior.hex"}, cut_prior));
      end
      return 1'b1;
    endfunction

    function automatic string summary();
      return $sformatf(
          "case %s: %0dx%0d, L %0d, W %0d, K %0d, %0d-bit, median %0d, threshold %0d, V_RANGE %0d",
          name,
          width,
          height,
          levels,
          5 + 2 * window_sel,
          iterations,
          (input_12bit != 0) ? 12 : 8,
          median_en,
          conf_threshold,
          v_range
      );
    endfunction
  endclass

  // one pyramid level of the reference
  class dof_tb_image;
    int width;
    int height;
    int pixel  [$];

    function new(int image_width, int image_height);
      width  = image_width;
      height = image_height;
      pixel.delete();
      for (int index = 0; index < width * height; index++) pixel.push_back(0);
    endfunction

    function automatic int at(int x, int y);
      x = (x < 0) ? 0 : (x >= width) ? width - 1 : x;
      y = (y < 0) ? 0 : (y >= height) ? height - 1 : y;
      return pixel[y*width+x];
    endfunction
  endclass

  // binomial pyramid of doc/algorithm.rst, written independently of the model
  function automatic void build_pyramid(input logic [15:0] tdata[$], input int width,
                                        input int height, input int levels, input bit input_12bit,
                                        output dof_tb_image pyramid[$]);
    dof_tb_image image;
    dof_tb_image below;
    int weight[5] = '{1, 4, 6, 4, 1};
    int sum;
    pyramid.delete();
    image = new(width, height);
    for (int index = 0; index < width * height; index++) begin
      image.pixel[index] = input_12bit ? int'(tdata[index][11:0]) : int'(tdata[index][7:0]) << 4;
    end
    pyramid.push_back(image);
    for (int level = 1; level < levels; level++) begin
      below = pyramid[level-1];
      image = new((below.width + 1) / 2, (below.height + 1) / 2);
      for (int y = 0; y < image.height; y++) begin
        for (int x = 0; x < image.width; x++) begin
          sum = 0;
          for (int j = -2; j <= 2; j++) begin
            for (int i = -2; i <= 2; i++) begin
              sum += weight[i+2] * weight[j+2] * below.at(2 * x + i, 2 * y + j);
            end
          end
          image.pixel[y*image.width+x] = (sum + 128) >> 8;
        end
      end
      pyramid.push_back(image);
    end
  endfunction

  // schedule cycles per input line of doc/interface.rst; pass is the P of the algorithm
  function automatic int unsigned line_cycles(int unsigned width, int unsigned levels,
                                              int unsigned window_sel, int unsigned iterations,
                                              int unsigned warp_rows, int unsigned pass);
    int unsigned window;
    int unsigned slot;
    longint unsigned total;
    longint unsigned row_slots;
    int unsigned level_width;
    int unsigned group;
    int unsigned pass_slots;
    window = 5 + 2 * window_sel;
    slot   = (window + warp_rows - 1) / warp_rows;
    if (slot < 2) slot = 2;
    total = 0;
    for (int unsigned level = 0; level < levels; level++) begin
      level_width = level_size(width, level);
      row_slots   = 0;
      for (int unsigned first = 0; first < level_width; first += 16) begin
        group = (level_width - first < 16) ? level_width - first : 16;
        pass_slots = (group > pass) ? group : pass;
        pass_slots = (iterations - 1) * pass_slots + group;
        row_slots += longint'(pass_slots);
      end
      total += row_slots << (levels - 1 - level);
    end
    return int'((slot * total + (total + 15) / 16 + (1 << (levels - 1)) - 1) >> (levels - 1));
  endfunction

  // DRAM placement of one geometry
  class dof_tb_layout;
    int width;
    int height;
    int levels;
    addr_t pyr_base[2];
    addr_t pyr_offset[MAX_TB_LEVELS];
    int unsigned pyr_pitch[MAX_TB_LEVELS];
    addr_t flow_base;
    int unsigned flow_pitch;
    addr_t src_base;
    int unsigned src_pitch;
    addr_t extent;

    // prior map of the coarsest level, placed by place_prior; a pitch of 0 leaves it out
    addr_t prior_offset;
    int unsigned prior_pitch;
    int prior_width;
    int prior_height;

    // bases sit 64 bytes below a 4 KB boundary so that the first rows must be cut there
    function new(int frame_width, int frame_height, int frame_levels, int max_levels);
      addr_t offset;
      width  = frame_width;
      height = frame_height;
      levels = frame_levels;
      prior_offset = 0;
      prior_pitch = 0;
      prior_width = 0;
      prior_height = 0;
      offset = 0;
      for (int level = 0; level < MAX_TB_LEVELS; level++) begin
        pyr_offset[level] = 0;
        pyr_pitch[level]  = 0;
      end
      for (int level = 0; level < max_levels; level++) begin
        pyr_offset[level] = offset;
        pyr_pitch[level]  = round_up64(2 * level_size(width, level)) + 64;
        offset += addr_t'(pyr_pitch[level]) * addr_t'(level_size(height, level)) + 'h1000;
      end
      extent = offset;
      pyr_base[0] = 40'h01_2345_0fc0;
      pyr_base[1] = pyr_base[0] + ((extent + 'hfff) & ~addr_t'('hfff)) + 'h2000;
      flow_base = 40'h80_0010_0fc0;
      flow_pitch = round_up64(4 * width) + 64;
      src_base = 40'h40_0001_0fc0;
      src_pitch = round_up64(2 * width) + 128;
    endfunction

    function automatic addr_t flow_addr(int x, int y);
      return flow_base + addr_t'(y) * addr_t'(flow_pitch) + addr_t'(4 * x);
    endfunction

    function automatic addr_t pyr_addr(int buffer, int level, int x, int y);
      if (buffer < 0 || buffer > 1 || level < 0 || level >= MAX_TB_LEVELS) return '0;
      return pyr_base[buffer] + pyr_offset[level] + addr_t'(y) * addr_t'(pyr_pitch[level]) +
          addr_t'(2 * x);
    endfunction

    function automatic addr_t src_addr(int x, int y);
      return src_base + addr_t'(y) * addr_t'(src_pitch) + addr_t'(2 * x);
    endfunction

    // The map follows the levels inside each buffer, and buffer 1 moves up to make room. The
    // pitch leaves 64 bytes past the row, so a read or write past the row end shows.
    // Room for a second place of the map is kept, which move_prior takes.
    function automatic void place_prior(int coarsest_levels);
      prior_width = level_size(width, coarsest_levels - 1);
      prior_height = level_size(height, coarsest_levels - 1);
      prior_pitch = round_up64(4 * prior_width) + 64;
      prior_offset = (extent + 'h3f) & ~addr_t'('h3f);
      extent = prior_offset + 2 * prior_size() + 'h1000;
      pyr_base[1] = pyr_base[0] + ((extent + 'hfff) & ~addr_t'('hfff)) + 'h2000;
    endfunction

    function automatic addr_t prior_size();
      return ((addr_t'(prior_pitch) * addr_t'(prior_height)) + 'h103f) & ~addr_t'('h3f);
    endfunction

    function automatic void move_prior();
      prior_offset += prior_size();
    endfunction

    function automatic addr_t prior_addr(int buffer, int x, int y);
      if (buffer < 0 || buffer > 1) return '0;
      return pyr_base[buffer] + prior_offset + addr_t'(y) * addr_t'(prior_pitch) + addr_t'(4 * x);
    endfunction

    function automatic void add_prior_regions(dof_dram_memory memory);
      for (int buffer = 0; buffer < 2; buffer++) begin
        for (int y = 0; y < prior_height; y++) begin
          memory.add_region(prior_addr(buffer, 0, y), prior_addr(buffer, prior_width, y),
                            $sformatf("prior %0d row %0d", buffer, y));
        end
      end
    endfunction

    // written bytes of every row, so that a write past a row end is caught
    function automatic void add_regions(dof_dram_memory memory, bit keep = 1'b0);
      if (!keep) memory.clear_regions();
      for (int y = 0; y < height; y++) begin
        memory.add_region(flow_addr(0, y), flow_addr(width, y), $sformatf("flow row %0d", y));
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        for (int level = 0; level < levels; level++) begin
          for (int y = 0; y < level_size(height, level); y++) begin
            memory.add_region(pyr_addr(buffer, level, 0, y), pyr_addr(
                              buffer, level, level_size(width, level), y), $sformatf(
                              "pyramid %0d level %0d row %0d", buffer, level, y));
          end
        end
      end
      if (prior_pitch != 0) add_prior_regions(memory);
    endfunction
  endclass

  // The test sequences read these members through handles, which lint does not count as a use.
  /* verilator lint_off UNUSEDSIGNAL */

  // one frame of the recovery tests: where it writes and what it must end with
  class dof_tb_expect;
    string name;
    int stream;
    int number;
    int outcome;
    int rows;
    bit zero;
    dof_tb_case source;
    dof_tb_layout layout;
    logic [15:0] pixels[$];
    logic [31:0] words[$];
    logic [31:0] stats[$];

    function new(dof_tb_case frame_case, dof_tb_layout frame_layout, int case_frame,
                 int frame_number, int frame_outcome, bit no_reference, bit cut = 1'b0);
      source = frame_case;
      layout = frame_layout;
      number = frame_number;
      outcome = frame_outcome;
      zero = no_reference;
      stream = -1;
      pixels = frame_case.frame[case_frame].pixels;
      if (cut) begin
        rows  = frame_case.cut_rows;
        words = frame_case.cut_words;
        stats = frame_case.cut_stats;
      end else begin
        rows  = frame_case.height;
        words = frame_case.frame[case_frame].words;
        stats = frame_case.frame[case_frame].stats;
      end
      name = $sformatf(
          "%s frame %0d%s (number %0d)",
          frame_case.name,
          case_frame,
          cut ? $sformatf(
              " cut to %0d rows", rows
          ) : "",
          number
      );
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  // frame whose flow rows the scoreboard expects next
  typedef struct {
    int stream;
    int number;
    int width;
    int height;
    addr_t flow_base;
    int unsigned flow_pitch;
  } row_frame_t;

  typedef struct {
    int stream;
    int number;
    int height;
    longint unsigned done[$];
  } row_record_t;

  // one place of the prior map in both buffers
  typedef struct {
    addr_t base0;
    addr_t base1;
    int unsigned pitch;
    int width;
    int height;
  } prior_map_t;

  // prior reads of one map from row 0 on, in row order
  typedef struct {
    int map;
    int buffer;
    int row;
    longint unsigned blocks;
    int rows;
    longint unsigned first;
  } prior_sweep_t;

  class dof_tb_scoreboard;
    dof_dram_memory memory;
    dof_tb_layout layout;
    int errors;

    row_frame_t row_frames[$];
    int unsigned row_bytes[int];
    longint unsigned row_done[int];
    int next_row;
    row_record_t finished[$];

    // cycles at which a frame's completed rows reach a multiple of the ROW_IRQ interval
    int unsigned row_interval;
    longint unsigned row_events[$];

    // prior rows by map, buffer and row: bytes acknowledged and the cycle of the last response
    prior_map_t prior_maps[$];
    int unsigned prior_bytes[longint];
    longint unsigned prior_done[longint];
    int prior_write_row[int];
    prior_sweep_t prior_sweeps[$];

    function new(dof_dram_memory dram_memory, dof_tb_layout frame_layout);
      memory = dram_memory;
      layout = frame_layout;
      errors = 0;
      next_row = 0;
      row_interval = 0;
    endfunction

    function automatic void reset_prior();
      prior_bytes.delete();
      prior_done.delete();
      prior_write_row.delete();
      prior_sweeps.delete();
    endfunction

    // the map as the layout places it now, returning its index
    function automatic int add_prior_map(dof_tb_layout place);
      prior_map_t map;
      map.base0 = place.prior_addr(0, 0, 0);
      map.base1 = place.prior_addr(1, 0, 0);
      map.pitch = place.prior_pitch;
      map.width = place.prior_width;
      map.height = place.prior_height;
      prior_maps.push_back(map);
      return prior_maps.size() - 1;
    endfunction

    function automatic int unsigned prior_read_bytes(int map);
      return 16 * ((prior_maps[map].width + 3) / 4);
    endfunction

    function automatic longint prior_key(int map, int buffer, int row);
      return (longint'(map) * 2 + longint'(buffer)) * 65536 + longint'(row);
    endfunction

    function automatic bit find_prior(addr_t addr, output int map, output int buffer,
                                      output int row, output int unsigned column);
      addr_t base;
      addr_t offset;
      map = -1;
      buffer = -1;
      row = -1;
      column = 0;
      foreach (prior_maps[index]) begin
        for (int side = 0; side < 2; side++) begin
          base = (side == 0) ? prior_maps[index].base0 : prior_maps[index].base1;
          if (addr < base ||
              addr >= base + addr_t'(prior_maps[index].pitch) * addr_t'(prior_maps[index].height)) begin
            continue;
          end
          offset = addr - base;
          map = index;
          buffer = side;
          row = int'(offset / addr_t'(prior_maps[index].pitch));
          column = int'(offset % addr_t'(prior_maps[index].pitch));
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit is_prior(addr_t addr);
      int map;
      int buffer;
      int row;
      int unsigned column;
      return find_prior(addr, map, buffer, row, column);
    endfunction

    // A prior row write in progress makes the row unreadable until its last response. Rows
    // are written in row order, and a map starts again at row 0.
    function automatic void note_prior_request(addr_t addr, longint unsigned cycle);
      int map;
      int buffer;
      int row;
      int unsigned column;
      int last;
      if (!find_prior(addr, map, buffer, row, column)) return;
      last = prior_write_row.exists(map * 2 + buffer) ? prior_write_row[map*2+buffer] : -1;
      if (row != last && row != last + 1 && row != 0) begin
        fail($sformatf("prior row %0d of buffer %0d written after row %0d, at cycle %0d", row,
                       buffer, last, cycle));
      end
      prior_write_row[map*2+buffer] = row;
      prior_done.delete(prior_key(map, buffer, row));
    endfunction

    function automatic void note_prior(addr_t addr, int unsigned bytes, longint unsigned cycle);
      int map;
      int buffer;
      int row;
      int unsigned column;
      longint key;
      if (!find_prior(addr, map, buffer, row, column)) return;
      key = prior_key(map, buffer, row);
      prior_bytes[key] = (prior_bytes.exists(key) ? prior_bytes[key] : 0) + bytes;
      if (prior_bytes[key] > 4 * prior_maps[map].width) begin
        fail($sformatf("prior row %0d of buffer %0d written with %0d bytes", row, buffer,
                       prior_bytes[key]));
        prior_bytes[key] = 0;
      end else if (prior_bytes[key] == 4 * prior_maps[map].width) begin
        prior_done[key] = cycle;
        prior_bytes[key] = 0;
      end
    endfunction

    // A prior read needs the write response of its row, and the reads of one map run from
    // row 0 in row order, every block of a row before the next row.
    function automatic void note_prior_read(addr_t addr, longint unsigned cycle);
      int map;
      int buffer;
      int row;
      int unsigned column;
      int block;
      int blocks;
      prior_sweep_t sweep;
      bit row_full;
      if (!find_prior(addr, map, buffer, row, column)) return;
      if (column >= prior_read_bytes(map)) begin
        fail($sformatf("prior read at 0x%010h past the %0d bytes of row %0d", addr,
                       prior_read_bytes(map), row));
        return;
      end
      if (!prior_done.exists(prior_key(map, buffer, row))) begin
        fail($sformatf("prior read of row %0d of buffer %0d at cycle %0d before its write response",
                       row, buffer, cycle));
      end
      block = int'(column / 64);
      blocks = int'((prior_read_bytes(map) + 63) / 64);
      row_full = 1'b0;
      if (prior_sweeps.size() != 0) begin
        sweep = prior_sweeps[$];
        row_full = sweep.blocks == (64'(1) << blocks) - 1;
      end
      if (prior_sweeps.size() != 0 && sweep.map == map && sweep.buffer == buffer &&
          row == sweep.row && !sweep.blocks[block]) begin
        prior_sweeps[$].blocks[block] = 1'b1;
      end else if (prior_sweeps.size() != 0 && sweep.map == map && sweep.buffer == buffer &&
                   row == sweep.row + 1 && row_full) begin
        prior_sweeps[$].row = row;
        prior_sweeps[$].blocks = 64'(1) << block;
      end else if (row == 0 && (prior_sweeps.size() == 0 || row_full || sweep.map != map ||
                                sweep.buffer != buffer)) begin
        sweep.map = map;
        sweep.buffer = buffer;
        sweep.row = 0;
        sweep.blocks = 64'(1) << block;
        sweep.rows = 0;
        sweep.first = cycle;
        prior_sweeps.push_back(sweep);
      end else begin
        fail($sformatf("prior read of row %0d block %0d of buffer %0d at cycle %0d out of row order",
                       row, block, buffer, cycle));
        return;
      end
      if (prior_sweeps[$].blocks == (64'(1) << blocks) - 1) prior_sweeps[$].rows = row + 1;
    endfunction

    // every prior word of one frame against the model, popped from the write log, and every
    // row acknowledged by the frame end
    function automatic int check_prior(string case_name, int frame_index, int number, int map,
                                       const ref logic [31:0] expected[$], input int rows,
                                       input bit expect_zero);
      logic [31:0] actual;
      logic [31:0] want;
      addr_t base;
      int width;
      int buffer;
      int mismatches;
      int missing;
      int unacknowledged;
      width = prior_maps[map].width;
      buffer = number % 2;
      base = (buffer == 0) ? prior_maps[map].base0 : prior_maps[map].base1;
      mismatches = 0;
      missing = 0;
      unacknowledged = 0;
      if (!expect_zero && expected.size() != width * rows) begin
        fail($sformatf("prior case %s frame %0d: %0d expected words for %0d rows of %0d",
                       case_name, frame_index, expected.size(), rows, width));
        return 1;
      end
      for (int y = 0; y < rows; y++) begin
        if (!prior_done.exists(prior_key(map, buffer, y))) unacknowledged++;
        for (int x = 0; x < width; x++) begin
          want = expect_zero ? 32'h0 : expected[y*width+x];
          if (!memory.pop32(base + addr_t'(y) * addr_t'(prior_maps[map].pitch) + addr_t'(4 * x),
                            actual)) begin
            missing++;
            if (missing == 1) begin
              $display("prior case %s frame %0d (number %0d): word x %0d y %0d never written",
                       case_name, frame_index, number, x, y);
            end
          end else if (actual !== want) begin
            mismatches++;
            if (mismatches == 1) begin
              $display(
                  "prior case %s frame %0d (number %0d): first mismatch x %0d y %0d at 0x%010h expected %08h actual %08h",
                  case_name, frame_index, number, x, y,
                  base + addr_t'(y) * addr_t'(prior_maps[map].pitch) + addr_t'(4 * x), want, actual);
            end
          end
        end
      end
      if (mismatches != 0 || missing != 0 || unacknowledged != 0) begin
        fail($sformatf(
             "prior case %s frame %0d: %0d mismatching and %0d missing words of %0d, %0d rows without their write responses",
             case_name, frame_index, mismatches, missing, width * rows, unacknowledged));
      end else begin
        $display("prior case %s frame %0d (number %0d, buffer %0d): %0d words match", case_name,
                 frame_index, number, buffer, width * rows);
      end
      return mismatches + missing + unacknowledged;
    endfunction

    function automatic void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    // every flow word of one frame against the model, popped from the write log
    function automatic int check_flow(string case_name, int frame_index, int number,
                                      const ref logic [31:0] expected[$], input bit expect_zero,
                                      input int rows = -1);
      logic [31:0] actual;
      logic [31:0] want;
      int mismatches;
      int missing;
      mismatches = 0;
      missing = 0;
      if (rows < 0) rows = layout.height;
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < layout.width; x++) begin
          want = expect_zero ? 32'h0 : expected[y*layout.width+x];
          if (!memory.pop32(layout.flow_addr(x, y), actual)) begin
            missing++;
            if (missing == 1) begin
              $display("flow case %s frame %0d (number %0d): word x %0d y %0d never written",
                       case_name, frame_index, number, x, y);
            end
          end else if (actual !== want) begin
            mismatches++;
            if (mismatches == 1) begin
              $display(
                  "flow case %s frame %0d (number %0d): first mismatch x %0d y %0d expected %08h actual %08h",
                  case_name, frame_index, number, x, y, want, actual);
            end
          end
        end
      end
      if (mismatches != 0 || missing != 0) begin
        fail($sformatf(
             "flow case %s frame %0d: %0d mismatching and %0d missing words of %0d",
             case_name,
             frame_index,
             mismatches,
             missing,
             layout.width * rows
             ));
      end else begin
        $display("flow case %s frame %0d (number %0d): %0d words match", case_name, frame_index,
                 number, layout.width * rows);
      end
      return mismatches + missing;
    endfunction

    // every pyramid pixel of one frame against the independent filter
    function automatic int check_pyramid(string case_name, int frame_index, int number,
                                         const ref logic [15:0] tdata[$], input bit input_12bit);
      dof_tb_image pyramid[$];
      logic [15:0] actual;
      int mismatches;
      int missing;
      int buffer;
      build_pyramid(tdata, layout.width, layout.height, layout.levels, input_12bit, pyramid);
      buffer = number % 2;
      mismatches = 0;
      missing = 0;
      foreach (pyramid[level]) begin
        for (int y = 0; y < pyramid[level].height; y++) begin
          for (int x = 0; x < pyramid[level].width; x++) begin
            if (!memory.pop16(layout.pyr_addr(buffer, level, x, y), actual)) begin
              missing++;
              if (missing == 1) begin
                $display("pyramid case %s frame %0d: level %0d x %0d y %0d never written",
                         case_name, frame_index, level, x, y);
              end
            end else if (actual !== 16'(pyramid[level].at(x, y))) begin
              mismatches++;
              if (mismatches == 1) begin
                $display(
                    "pyramid case %s frame %0d: first mismatch level %0d x %0d y %0d expected %04h actual %04h",
                    case_name, frame_index, level, x, y, 16'(pyramid[level].at(x, y)), actual);
              end
            end
          end
        end
      end
      if (mismatches != 0 || missing != 0) begin
        fail($sformatf(
             "pyramid case %s frame %0d: %0d mismatching and %0d missing pixels",
             case_name,
             frame_index,
             mismatches,
             missing
             ));
      end else begin
        $display("pyramid case %s frame %0d (buffer %0d): %0d levels match", case_name,
                 frame_index, buffer, layout.levels);
      end
      return mismatches + missing;
    endfunction

    function automatic void expect_rows(int stream, int number, int width, int height,
                                        dof_tb_layout frame_layout = null);
      row_frame_t frame;
      if (frame_layout == null) frame_layout = layout;
      frame.stream = stream;
      frame.number = number;
      frame.width = width;
      frame.height = height;
      frame.flow_base = frame_layout.flow_base;
      frame.flow_pitch = frame_layout.flow_pitch;
      row_frames.push_back(frame);
    endfunction

    function automatic void reset_rows();
      row_frames.delete();
      row_bytes.delete();
      row_done.delete();
      next_row = 0;
    endfunction

    // index of the latest finished record of a frame, -1 if none
    function automatic int find_finished(int stream, int number);
      for (int index = finished.size() - 1; index >= 0; index--) begin
        if (finished[index].number == number && finished[index].stream == stream) return index;
      end
      return -1;
    endfunction

    // Rows of a frame completed before a cycle, for a frame that follows the finished record
    // after. Returns -1 when no frame of that number follows it.
    function automatic int rows_before(int after, int number, longint unsigned cycle);
      int count;
      for (int index = after + 1; index < finished.size(); index++) begin
        if (finished[index].number != number) continue;
        count = 0;
        foreach (finished[index].done[row]) if (finished[index].done[row] < cycle) count++;
        return count;
      end
      if (row_frames.size() != 0 && row_frames[0].number == number) begin
        count = 0;
        foreach (row_done[row]) if (row_done[row] < cycle) count++;
        return count;
      end
      return -1;
    endfunction

    // one acknowledged flow burst
    function automatic void note_flow(addr_t addr, int unsigned bytes, longint unsigned cycle);
      row_frame_t frame;
      row_record_t record;
      longint offset;
      int row;
      if (row_frames.size() == 0) begin
        fail($sformatf("flow write at 0x%010h acknowledged with no frame expected", addr));
        return;
      end
      frame = row_frames[0];
      offset = longint'(64'(addr_t'(addr - frame.flow_base)));
      row = int'(offset / longint'(frame.flow_pitch));
      if (offset < 0 || row >= frame.height) begin
        fail($sformatf("flow write at 0x%010h lies outside the flow rows", addr));
        return;
      end
      row_bytes[row] = (row_bytes.exists(row) ? row_bytes[row] : 0) + bytes;
      if (row_bytes[row] > 4 * frame.width) begin
        fail($sformatf(
             "flow row %0d of frame %0d written with %0d bytes", row, frame.number, row_bytes[row]
             ));
      end
      if (row_bytes[row] != 4 * frame.width) return;
      if (row != next_row) begin
        fail($sformatf(
             "flow row %0d of frame %0d completed before row %0d", row, frame.number, next_row));
      end
      row_done[row] = cycle;
      next_row++;
      if (row_interval != 0 && next_row % row_interval == 0) row_events.push_back(cycle);
      if (next_row < frame.height) return;

      record.stream = frame.stream;
      record.number = frame.number;
      record.height = frame.height;
      for (int index = 0; index < frame.height; index++) begin
        record.done.push_back(row_done.exists(index) ? row_done[index] : 0);
      end
      finished.push_back(record);
      void'(row_frames.pop_front());
      row_bytes.delete();
      row_done.delete();
      next_row = 0;
    endfunction
  endclass

endpackage
