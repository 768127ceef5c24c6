// Pseudo-LRU trees of the directory sets, one 7-bit tree per set in flops
module rpf_plru
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  set_t  i_rd_set,
    output plru_t o_rd_bits,
    input  logic  i_touch_valid,
    input  set_t  i_touch_set,
    input  way_t  i_touch_way
);

  plru_t trees_r[NUM_SETS];

  assign o_rd_bits = trees_r[i_rd_set];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned set = 0; set < NUM_SETS; set++) begin
        trees_r[set] <= '0;
      end
    end else if (i_touch_valid) begin
      trees_r[i_touch_set] <= plru_touch(trees_r[i_touch_set], i_touch_way);
    end
  end

  // ASSERTIONS
  function automatic way_t plru_walk(plru_t bits);
    way_t way;
    way[2] = bits[0];
    way[1] = bits[1+way[2]];
    way[0] = bits[3+way[2:1]];
    return way;
  endfunction

  a_touch_moves_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_touch_valid |=> plru_walk(
      trees_r[$past(i_touch_set)]
  ) != $past(
      i_touch_way
  ));

endmodule
