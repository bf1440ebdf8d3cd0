// one package holds the memory class
/* verilator lint_off DECLFILENAME */
package dof_axi_dram_pkg;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LINE_SHIFT = $clog2(STRB_W);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;

  // checked region, [base, limit)
  typedef struct {
    addr_t base;
    addr_t limit;
    string name;
  } region_t;

  // completed write burst
  typedef struct {
    logic [1:0] id;
    addr_t addr;
    int unsigned bytes;
    logic [1:0] resp;
    longint unsigned cycle;
  } completion_t;

  // sparse memory with a write log over the checked regions
  class dof_dram_memory;

    data_t lines[addr_t];

    // every 16-bit write to a checked region, oldest first, keyed by address / 2
    logic [15:0] log[addr_t][$];
    region_t regions[$];
    bit check_regions;
    int unsigned stray_writes;
    int unsigned partial_writes;
    int unsigned unwritten_reads;

    function new();
      check_regions = 1'b0;
      stray_writes = 0;
      partial_writes = 0;
      unwritten_reads = 0;
    endfunction

    function automatic int find_region(addr_t addr);
      foreach (regions[index]) begin
        if (addr >= regions[index].base && addr < regions[index].limit) return index;
      end
      return -1;
    endfunction

    function automatic void add_region(addr_t base, addr_t limit, string name);
      region_t region;
      region.base = base;
      region.limit = limit;
      region.name = name;
      regions.push_back(region);
      check_regions = 1'b1;
    endfunction

    function automatic void clear_regions();
      regions.delete();
      check_regions = 1'b0;
    endfunction

    function automatic void clear_log();
      log.delete();
    endfunction

    // drop the logged writes of [base, limit), for frames that ended without all their data
    function automatic void discard_log(addr_t base, addr_t limit);
      addr_t keys[$];
      foreach (log[key]) begin
        if ((key << 1) >= base && (key << 1) < limit) keys.push_back(key);
      end
      foreach (keys[index]) log.delete(keys[index]);
    endfunction

    function automatic int unsigned log_entries();
      int unsigned count;
      count = 0;
      foreach (log[key]) count += log[key].size();
      return count;
    endfunction

    function automatic data_t read_line(addr_t addr);
      addr_t key;
      key = addr >> LINE_SHIFT;
      if (!lines.exists(key)) begin
        unwritten_reads++;
        // recognisable filler for lines never written
        return {DATA_W / 32{32'hdead_0000 | 32'(key[15:0])}};
      end
      return lines[key];
    endfunction

    function automatic void write_line(addr_t addr, data_t data, strb_t strb);
      addr_t key;
      data_t line;
      addr_t byte_addr;
      key = addr >> LINE_SHIFT;
      line = lines.exists(key) ? lines[key] : '0;
      for (int unsigned lane = 0; lane < STRB_W; lane++) begin
        if (strb[lane]) line[8*lane+:8] = data[8*lane+:8];
      end
      lines[key] = line;

      // log and region check per 16-bit half-word
      for (int unsigned half = 0; half < STRB_W / 2; half++) begin
        byte_addr = (key << LINE_SHIFT) + addr_t'(2 * half);
        if (strb[2*half+:2] == 2'b00) continue;
        if (strb[2*half+:2] != 2'b11) partial_writes++;
        if (check_regions) begin
          if (find_region(byte_addr) < 0) begin
            stray_writes++;
            if (stray_writes <= 8) $error("dram: write to 0x%010h outside every region", byte_addr);
          end else begin
            log[byte_addr>>1].push_back(data[16*half+:16]);
          end
        end
      end
    endfunction

    function automatic logic [15:0] peek16(addr_t addr);
      data_t line;
      line = lines.exists(addr >> LINE_SHIFT) ? lines[addr>>LINE_SHIFT] : '0;
      return line[8*addr[LINE_SHIFT-1:0]+:16];
    endfunction

    function automatic void poke16(addr_t addr, logic [15:0] value);
      data_t line;
      addr_t key;
      key = addr >> LINE_SHIFT;
      line = lines.exists(key) ? lines[key] : '0;
      line[8*addr[LINE_SHIFT-1:0]+:16] = value;
      lines[key] = line;
    endfunction

    // oldest logged write of a half-word, 0 when none is left
    function automatic bit pop16(addr_t addr, output logic [15:0] value);
      addr_t key;
      key = addr >> 1;
      value = '0;
      if (!log.exists(key) || log[key].size() == 0) return 1'b0;
      value = log[key].pop_front();
      if (log[key].size() == 0) log.delete(key);
      return 1'b1;
    endfunction

    function automatic bit pop32(addr_t addr, output logic [31:0] value);
      logic [15:0] low;
      logic [15:0] high;
      bit found_low;
      bit found_high;
      found_low = pop16(addr, low);
      found_high = pop16(addr + 2, high);
      value = {high, low};
      return found_low && found_high;
    endfunction

  endclass

endpackage
