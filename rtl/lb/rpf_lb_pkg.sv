// Line pools and pick helpers of the line buffer
package rpf_lb_pkg;

  import rpf_pkg::*;
  import rpf_core_pkg::*;

  typedef logic [NUM_LINES-1:0] line_vec_t;
  typedef logic [LINE_ID_W:0] line_count_t;

  // POOLS
  // The snoop reserve is lines 0 to 7, the recall reserve the next four, and
  // every other line is shared.
  localparam int unsigned RECALL_BASE = LB_SNOOP_RESERVE;
  localparam int unsigned SHARED_BASE = LB_SNOOP_RESERVE + LB_RECALL_RESERVE;

  function automatic line_vec_t pool_mask(int unsigned first, int unsigned last);
    line_vec_t mask;
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      mask[line] = (line >= first) && (line < last);
    end
    return mask;
  endfunction

  localparam line_vec_t SNOOP_POOL = pool_mask(0, RECALL_BASE);
  localparam line_vec_t RECALL_POOL = pool_mask(RECALL_BASE, SHARED_BASE);
  localparam line_vec_t SHARED_POOL = pool_mask(SHARED_BASE, NUM_LINES);

  // PICKS
  function automatic line_vec_t lowest_one(line_vec_t lines);
    return lines & (~lines + line_vec_t'(1));
  endfunction

  function automatic line_id_t line_of(line_vec_t one_hot);
    line_id_t line;
    line = '0;
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      if (one_hot[index]) line = line | line_id_t'(index);
    end
    return line;
  endfunction

  function automatic line_vec_t one_hot_of(line_id_t line);
    line_vec_t one_hot;
    for (int unsigned index = 0; index < NUM_LINES; index++) begin
      one_hot[index] = line == line_id_t'(index);
    end
    return one_hot;
  endfunction

endpackage
