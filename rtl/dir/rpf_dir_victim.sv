// Victim way: lowest valid-and-count key, ties broken by a pseudo-LRU walk over the tied ways
module rpf_dir_victim
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  key_t  i_key [NUM_WAYS],
    input  plru_t i_plru,
    output way_t  o_way
);

  // TIED WAYS
  // Every pair is compared at once, and a way is tied when no key is below its own. This is
  // shallower than a tree of minimums followed by an equality compare.
  way_mask_t tied;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      tied[way] = 1'b1;
      for (int unsigned other = 0; other < NUM_WAYS; other++) begin
        if (other != way) begin
          tied[way] &= i_key[way] <= i_key[other];
        end
      end
    end
  end

  // MASKED WALK
  // Each node follows its pseudo-LRU bit when both halves hold a tied way, else the half that does.
  // The decisions of every node are formed at once and the upper levels select among them.
  logic [1:0] pair_upper;  // per half
  logic [3:0] way_upper;  // per pair
  logic       upper;
  logic       upper_pair;
  logic       upper_way;

  for (genvar half = 0; half < 2; half++) begin : g_half_walk
    assign pair_upper[half] = (|tied[4*half+2+:2]) && (!(|tied[4*half+:2]) || i_plru[1+half]);
  end

  for (genvar pair = 0; pair < 4; pair++) begin : g_pair_walk
    assign way_upper[pair] = tied[2*pair+1] && (!tied[2*pair] || i_plru[3+pair]);
  end

  assign upper = (|tied[7:4]) && (!(|tied[3:0]) || i_plru[0]);
  assign upper_pair = pair_upper[upper];
  assign upper_way = way_upper[{upper, upper_pair}];

  // INVALID WAYS
  // The lowest-numbered invalid way goes first, so the walk only chooses among valid ways.
  way_mask_t invalid;
  way_t      first_invalid;
  logic      any_invalid;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_invalid
    assign invalid[way] = !i_key[way][KEY_W-1];
  end

  rpf_pick_first #(
      .N(NUM_WAYS)
  ) u_pick_invalid (
      .i_vec  (invalid),
      .o_idx  (first_invalid),
      .o_valid(any_invalid)
  );

  assign o_way = any_invalid ? first_invalid : {upper, upper_pair, upper_way};

  // ASSERTIONS
  always_comb begin
    assert final (tied != '0);
    assert final (any_invalid || tied[o_way]);
    assert final (!any_invalid || (invalid[o_way] && (o_way == first_invalid)));
  end

endmodule
