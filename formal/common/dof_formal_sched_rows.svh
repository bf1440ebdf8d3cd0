  localparam int unsigned NEED_W = RING_W + 1;

  typedef logic [NEED_W-1:0] need_t;
  typedef logic [RING_W-1:0] ring_t;

  function automatic need_t smaller(need_t first, need_t second);
    return (first < second) ? first : second;
  endfunction

  // rows of a ring past the frame base, zero while the pointer is behind it
  function automatic need_t past_base(ring_t pointer, ring_t origin);
    ring_t difference;
    difference = pointer - origin;
    return difference[RING_W-1] ? '0 : need_t'(difference);
  endfunction

  // geometry of the frame
  logic [MAX_LEVELS-1:0][ WIDTH_W-1:0] level_width;
  logic [MAX_LEVELS-1:0][HEIGHT_W-1:0] level_height;
  logic [           2:0]               half;

  always_comb begin
    for (int level = 0; level < MAX_LEVELS; level++) begin
      level_width[level]  = WIDTH_W'(level_size(32'(cfg.width), level));
      level_height[level] = HEIGHT_W'(level_size(32'(cfg.height), level));
    end
    half = 3'(window_size(cfg.window_sel) >> 1);
  end

  // rows that the issued pixel needs, and rows it allows to be released
  need_t i_need;
  need_t j_need;
  need_t i_keep;
  need_t j_keep;
  need_t i_have;
  need_t j_have;
  need_t i_released;
  need_t j_released;

  always_comb begin
    need_t row;
    need_t height;
    need_t reach;
    row = need_t'(issue.y);
    height = need_t'(level_height[issue_level]);
    reach = need_t'(half) + need_t'(v_rows(32'(issue_level)));
    i_need = smaller(row + need_t'(half) + need_t'(2), height);
    j_need = smaller(row + reach + need_t'(2), height);
    i_keep = (row > need_t'(half)) ? row - need_t'(half) : '0;
    j_keep = (row > reach) ? row - reach : '0;
    i_have = past_base(i_write_ptr[issue_level], base[issue_level]);
    j_have = past_base(j_resident_ptr[issue_level], base[issue_level]);
    i_released = past_base(i_release_ptr[issue_level], base[issue_level]);
    j_released = past_base(j_release_ptr[issue_level], base[issue_level]);
  end
