// Victim way: lowest valid-and-count key, ties broken by a pseudo-LRU walk over the tied ways
module rpf_dir_victim
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  key_t  i_key [NUM_WAYS],
    input  plru_t i_plru,
    output way_t  o_way
);

  // MINIMUM KEY
  key_t pair_min[4];
  key_t half_min[2];
  key_t min_key;

  for (genvar pair = 0; pair < 4; pair++) begin : g_pair
    assign pair_min[pair] = (i_key[2*pair+1] < i_key[2*pair]) ? i_key[2*pair+1] : i_key[2*pair];
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign half_min[half] = (pair_min[2*half+1] < pair_min[2*half]) ? pair_min[2*half+1]
                                                                    : pair_min[2*half];
  end

  assign min_key = (half_min[1] < half_min[0]) ? half_min[1] : half_min[0];

  // TIED WAYS
  way_mask_t tied;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_tied
    assign tied[way] = (i_key[way] == min_key);
  end

  // MASKED WALK
  // Each node follows its pseudo-LRU bit when both halves hold a tied way, else the half that does.
  logic       upper;
  logic [3:0] half_ways;
  logic       upper_pair;
  logic [1:0] pair_ways;
  logic       upper_way;

  assign upper = (|tied[7:4]) && (!(|tied[3:0]) || i_plru[0]);
  assign half_ways = upper ? tied[7:4] : tied[3:0];
  assign upper_pair = (|half_ways[3:2]) && (!(|half_ways[1:0]) || i_plru[1+upper]);
  assign pair_ways = upper_pair ? half_ways[3:2] : half_ways[1:0];
  assign upper_way = pair_ways[1] && (!pair_ways[0] || i_plru[3+{upper, upper_pair}]);

  assign o_way = {upper, upper_pair, upper_way};

  // ASSERTIONS
  always_comb begin
    assert final (tied != '0);
    assert final (tied[o_way]);
  end

endmodule
