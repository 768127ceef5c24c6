// Two-stage dual-path floating-point adder for binary32 and binary64
module rpf_atm_fpadd
  import rpf_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_double,
    input  logic [OPERAND_W-1:0] i_a,
    input  logic [OPERAND_W-1:0] i_b,
    output logic                 o_valid,
    output logic [OPERAND_W-1:0] o_sum
);

  // FORMATS
  // Both formats share one datapath with the binary64 exponent and significand widths. A binary32
  // exponent is zero-extended, so exponents stay biased and need no conversion.
  localparam int unsigned EXP_W = 11;
  localparam int unsigned FRAC_W = 52;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned SP_EXP_W = 8;
  localparam int unsigned SP_FRAC_W = 23;
  localparam int unsigned SP_W = 1 + SP_EXP_W + SP_FRAC_W;
  localparam int unsigned SP_PAD_W = FRAC_W - SP_FRAC_W;  // binary32 significand offset
  localparam int unsigned DP_HIDDEN = FRAC_W;
  localparam int unsigned SP_HIDDEN = SP_FRAC_W;
  localparam logic [EXP_W-1:0] DP_EXP_MAX = '1;
  localparam logic [EXP_W-1:0] SP_EXP_MAX = EXP_W'({SP_EXP_W{1'b1}});
  localparam logic [OPERAND_W-1:0] DP_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam logic [OPERAND_W-1:0] SP_NAN = OPERAND_W'({
    1'b0, {SP_EXP_W{1'b1}}, 1'b1, {(SP_FRAC_W - 1) {1'b0}}
  });

  // Near path: significand and one guard bit, for exponent differences of 0 and 1
  localparam int unsigned NEAR_W = SIG_W + 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LZC_W = 1 << SHIFT_W;
  localparam logic [NEAR_W-1:0] NEAR_TOP = {1'b1, {(NEAR_W - 1) {1'b0}}};

  // Far path: significand with guard, round and sticky bits. The upper part above them carries
  // the sum and one bit each for the carry and for a rounding carry past it.
  localparam int unsigned LOW_W = 3;
  localparam int unsigned FAR_W = SIG_W + LOW_W;
  localparam int unsigned UPPER_W = SIG_W + 2;

  // UNPACK
  // Index 0 is operand a, index 1 operand b. Significands are kept twice: left-aligned for the
  // near path, so that its normalization is the same for both formats, and right-aligned for the
  // far path, so that its rounding position is.
  logic [OPERAND_W-1:0] operand  [2];
  logic                 sign     [2];
  logic [    EXP_W-1:0] exp_field[2];
  logic [   FRAC_W-1:0] frac_left[2];
  logic [    EXP_W-1:0] exp_eff  [2];
  logic [    SIG_W-1:0] sig_left [2];
  logic [    SIG_W-1:0] sig_right[2];
  logic                 is_nan   [2];
  logic                 is_inf   [2];
  logic [    EXP_W-1:0] exp_max;

  assign operand[0] = i_a;
  assign operand[1] = i_b;
  assign exp_max = i_double ? DP_EXP_MAX : SP_EXP_MAX;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      if (i_double) begin
        sign[side] = operand[side][OPERAND_W-1];
        exp_field[side] = operand[side][FRAC_W+:EXP_W];
        frac_left[side] = operand[side][FRAC_W-1:0];
      end else begin
        sign[side] = operand[side][SP_W-1];
        exp_field[side] = EXP_W'(operand[side][SP_FRAC_W+:SP_EXP_W]);
        frac_left[side] = {operand[side][SP_FRAC_W-1:0], {SP_PAD_W{1'b0}}};
      end
      exp_eff[side] = (exp_field[side] == '0) ? EXP_W'(1) : exp_field[side];
      sig_left[side] = {exp_field[side] != '0, frac_left[side]};
      sig_right[side] = i_double ? sig_left[side] : sig_left[side] >> SP_PAD_W;
      is_nan[side] = (exp_field[side] == exp_max) && (frac_left[side] != '0);
      is_inf[side] = (exp_field[side] == exp_max) && (frac_left[side] == '0);
    end
  end

  // SPECIAL CASES
  logic subtract;
  logic nan_result;
  logic inf_result;
  logic inf_sign;

  assign subtract   = sign[0] ^ sign[1];
  assign nan_result = is_nan[0] || is_nan[1] || (is_inf[0] && is_inf[1] && subtract);
  assign inf_result = (is_inf[0] || is_inf[1]) && !nan_result;
  assign inf_sign   = is_inf[0] ? sign[0] : sign[1];

  // EXPONENT COMPARE
  logic [EXP_W-1:0] exp_diff_ab;
  logic [EXP_W-1:0] exp_diff_ba;
  logic             b_exp_larger;
  logic [EXP_W-1:0] exp_gap;
  logic [EXP_W-1:0] exp_big;

  assign exp_diff_ab  = exp_eff[0] - exp_eff[1];
  assign exp_diff_ba  = exp_eff[1] - exp_eff[0];
  assign b_exp_larger = exp_eff[1] > exp_eff[0];
  assign exp_gap      = b_exp_larger ? exp_diff_ba : exp_diff_ab;
  assign exp_big      = b_exp_larger ? exp_eff[1] : exp_eff[0];

  // FAR PATH ALIGNMENT
  // The smaller operand by exponent is shifted right. The bits that the shift takes below the
  // frame make the sticky bit, found by a mask of the gap beside the shifter, not behind it.
  logic [SIG_W-1:0] far_big_sig;
  logic [SIG_W-1:0] far_small_sig;
  logic [FAR_W-1:0] far_small_frame;
  logic             far_out_of_range;
  logic [FAR_W-1:0] far_below_gap;
  logic [FAR_W-1:0] far_aligned;
  logic             far_sticky;
  logic [FAR_W-1:0] far_big;
  logic [FAR_W-1:0] far_small;

  assign far_big_sig = b_exp_larger ? sig_right[1] : sig_right[0];
  assign far_small_sig = b_exp_larger ? sig_right[0] : sig_right[1];
  assign far_small_frame = {far_small_sig, {LOW_W{1'b0}}};
  assign far_out_of_range = exp_gap[EXP_W-1:SHIFT_W] != '0;
  assign far_below_gap = far_out_of_range ? '1 : ~({FAR_W{1'b1}} << exp_gap[SHIFT_W-1:0]);
  assign far_aligned = far_out_of_range ? '0 : far_small_frame >> exp_gap[SHIFT_W-1:0];
  assign far_sticky = (far_small_frame & far_below_gap) != '0;
  assign far_big = {far_big_sig, {LOW_W{1'b0}}};
  assign far_small = {far_aligned[FAR_W-1:1], far_aligned[0] | far_sticky};

  // NEAR PATH SET-UP
  // The raw fields order the magnitudes, so the near path always subtracts the smaller from the
  // larger and its result is never negative. Both orders are prepared, each with its own leading
  // zero count, and the compare picks one at the end, so the count does not wait for it.
  logic [EXP_W+FRAC_W-1:0] magnitude       [2];
  logic                    b_mag_larger;
  logic                    mag_equal;
  logic                    one_above       [2];
  logic [      NEAR_W-1:0] near_minuends   [2];
  logic [      NEAR_W-1:0] near_aligned    [2];
  logic [      NEAR_W-1:0] near_shifted    [2];
  logic [      NEAR_W-1:0] near_subtrahends[2];

  // Exponent one above the other, tested without a carry chain: the two differ in a run of low
  // bits, where the lower one has its trailing ones.
  function automatic logic is_one_above(logic [EXP_W-1:0] upper, logic [EXP_W-1:0] lower);
    logic [EXP_W-1:0] differ;
    differ = upper ^ lower;
    return (differ != '0) && (((differ >> 1) & ~differ) == '0)
        && ((lower & differ) == (differ >> 1));
  endfunction

  assign magnitude[0] = {exp_field[0], frac_left[0]};
  assign magnitude[1] = {exp_field[1], frac_left[1]};
  assign b_mag_larger = magnitude[0] < magnitude[1];
  assign mag_equal = magnitude[0] == magnitude[1];

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      one_above[side] = is_one_above(exp_eff[side], exp_eff[1-side]);
      near_minuends[side] = {sig_left[side], 1'b0};
      near_aligned[side] = {sig_left[1-side], 1'b0};
      near_shifted[side] = {1'b0, sig_left[1-side]};
      near_subtrahends[side] = one_above[side] ? near_shifted[side] : near_aligned[side];
    end
  end

  // LEADING-ZERO ANTICIPATION
  // A bit marks the leading one when minuend and subtrahend differ there and the next lower digit
  // of the difference is not -1. The true leading one is at the mark or one below it. The mark of
  // the exponent limit is added, so the shift never takes the result below the smallest exponent.
  logic [ NEAR_W-1:0] near_lead  [2];
  logic [ NEAR_W-1:0] limit_mark [2];
  logic [SHIFT_W-1:0] side_shift [2];
  logic [SHIFT_W-1:0] near_shift;

  // Leading zeros by a binary tree of pairs. The padding below the vector stops the count at its
  // width when no bit is set.
  function automatic logic [SHIFT_W-1:0] leading_zeros(logic [NEAR_W-1:0] value);
    logic [LZC_W-1:0]              found;
    logic [LZC_W-1:0][SHIFT_W-1:0] count;
    found = {value, {(LZC_W - NEAR_W) {1'b1}}};
    count = '0;
    for (int unsigned level = 0; level < SHIFT_W; level++) begin
      for (int unsigned node = 0; node < (LZC_W >> (level + 1)); node++) begin
        count[node] = found[2*node+1] ? count[2*node+1] : (count[2*node] | SHIFT_W'(1 << level));
        found[node] = found[2*node+1] || found[2*node];
      end
    end
    return count[0];
  endfunction

  // Indicator of the leading one for a minuend and subtrahend
  function automatic logic [NEAR_W-1:0] lead_marks(logic [NEAR_W-1:0] minuend,
                                                   logic [NEAR_W-1:0] subtrahend);
    logic [NEAR_W-1:0] marks;
    marks[0] = minuend[0] ^ subtrahend[0];
    for (int unsigned bit_index = 1; bit_index < NEAR_W; bit_index++) begin
      marks[bit_index] = (minuend[bit_index] ^ subtrahend[bit_index])
          && !(!minuend[bit_index-1] && subtrahend[bit_index-1]);
    end
    return marks;
  endfunction

  // The indicator is formed for both exponent gaps and the gap picks one, so the carry-free test
  // of the gap runs beside it.
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      near_lead[side] = one_above[side] ? lead_marks(near_minuends[side], near_shifted[side]) :
          lead_marks(near_minuends[side], near_aligned[side]);
      // The limit is one below the exponent, which the wider constant absorbs.
      limit_mark[side] = NEAR_W'({NEAR_TOP, 1'b0} >> exp_eff[side]);
      side_shift[side] = leading_zeros(near_lead[side] | limit_mark[side]);
    end
  end

  assign near_shift = b_mag_larger ? side_shift[1] : side_shift[0];

  // STAGE REGISTER
  logic               valid_r;
  logic               double_r;
  logic               nan_r;
  logic               inf_r;
  logic               inf_sign_r;
  logic               zero_r;
  logic [  EXP_W-1:0] exp_big_r;
  logic               far_sign_r;
  logic               far_sub_r;
  logic [  FAR_W-1:0] far_big_r;
  logic [  FAR_W-1:0] far_small_r;
  logic               near_ok_r;
  logic               near_exact_r;
  logic               near_sign_r;
  logic [ NEAR_W-1:0] near_minuend_r;
  logic [ NEAR_W-1:0] near_subtrahend_r;
  logic [SHIFT_W-1:0] near_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    double_r <= i_double;
    nan_r <= nan_result;
    inf_r <= inf_result;
    inf_sign_r <= inf_sign;
    zero_r <= subtract && mag_equal;
    exp_big_r <= exp_big;
    far_sign_r <= b_exp_larger ? sign[1] : sign[0];
    far_sub_r <= subtract;
    far_big_r <= far_big;
    far_small_r <= far_small;
    near_ok_r <= subtract && (exp_gap <= EXP_W'(1));
    near_exact_r <= exp_gap == '0;
    near_sign_r <= b_mag_larger ? sign[1] : sign[0];
    near_minuend_r <= b_mag_larger ? near_minuends[1] : near_minuends[0];
    near_subtrahend_r <= b_mag_larger ? near_subtrahends[1] : near_subtrahends[0];
    near_shift_r <= near_shift;
  end

  // FAR PATH ADD
  // The low bits are summed apart from the upper part, which is formed as sum and sum plus one.
  // A carry out of the low bits only comes with all low bits zero, when no rounding is needed, so
  // the upper sum with that carry is the sum plus one.
  logic [  FAR_W-1:0] far_addend;
  logic [    LOW_W:0] far_low;
  logic               low_carry;
  logic [UPPER_W-1:0] upper_big;
  logic [UPPER_W-1:0] upper_addend;
  logic [UPPER_W-1:0] upper_sum;
  logic [UPPER_W-1:0] upper_sum_inc;
  logic [UPPER_W-1:0] upper_trunc;
  logic [        1:0] upper_tail;

  assign far_addend = far_sub_r ? ~far_small_r : far_small_r;
  assign far_low = (LOW_W + 1)'(far_big_r[LOW_W-1:0]) + (LOW_W + 1)'(far_addend[LOW_W-1:0])
      + (LOW_W + 1)'(far_sub_r);
  assign low_carry = far_low[LOW_W];
  assign upper_big = {2'b00, far_big_r[FAR_W-1:LOW_W]};
  assign upper_addend = {{2{far_sub_r}}, far_addend[FAR_W-1:LOW_W]};
  assign upper_sum = upper_big + upper_addend;
  assign upper_sum_inc = upper_big + upper_addend + UPPER_W'(1);
  assign upper_trunc = low_carry ? upper_sum_inc : upper_sum;

  // The two lowest upper bits come from a short add of their own, so rounding need not wait for
  // the long carry.
  assign upper_tail = upper_big[1:0] + upper_addend[1:0] + 2'(low_carry);

  // FAR PATH ROUNDING
  // Three cases of normalization: a carry out shifts right by one, a subtraction that lost the
  // leading bit shifts left by one, and anything else stays. Rounding up with a carry out adds two
  // at the truncated sum's lowest bit, which is then set, so the sum plus one gives the same
  // shifted result.
  logic               top_carry;
  logic               top_hidden;
  logic               far_carry;
  logic               far_left;
  logic               round_stay;
  logic               round_carry;
  logic               round_left;
  logic               use_inc;
  logic [UPPER_W-1:0] far_rounded;
  logic               left_lsb;
  logic               far_overflow_bit;
  logic               far_subnormal;
  logic [ FRAC_W-1:0] far_frac;
  logic [  EXP_W+1:0] far_exp;
  logic [  EXP_W+1:0] exp_minus;
  logic [  EXP_W+1:0] exp_same;
  logic [  EXP_W+1:0] exp_plus;
  logic [  EXP_W+1:0] exp_plus_two;
  logic               far_to_inf;
  logic [  EXP_W-1:0] far_exp_field;

  assign top_carry = double_r ? upper_trunc[DP_HIDDEN+1] : upper_trunc[SP_HIDDEN+1];
  assign top_hidden = double_r ? upper_trunc[DP_HIDDEN] : upper_trunc[SP_HIDDEN];
  assign far_carry = !far_sub_r && top_carry;
  assign far_left = far_sub_r && !top_hidden;

  assign round_stay = far_low[2] && (upper_tail[0] || far_low[1] || far_low[0]);
  assign round_carry = upper_tail[0] && (upper_tail[1] || far_low[LOW_W-1:0] != '0);
  assign round_left = far_low[1] && (far_low[2] || far_low[0]);

  always_comb begin
    if (far_carry) begin
      use_inc = round_carry;
    end else if (far_left) begin
      use_inc = round_left && far_low[2];
    end else begin
      use_inc = round_stay;
    end
  end

  assign far_rounded = (use_inc || low_carry) ? upper_sum_inc : upper_sum;
  assign left_lsb = far_low[2] ^ round_left;

  always_comb begin
    if (double_r) begin
      if (far_carry) begin
        far_frac = far_rounded[DP_HIDDEN:1];
        far_overflow_bit = far_rounded[DP_HIDDEN+2];
      end else if (far_left) begin
        far_frac = {far_rounded[DP_HIDDEN-2:0], left_lsb};
        far_overflow_bit = far_rounded[DP_HIDDEN];
      end else begin
        far_frac = far_rounded[DP_HIDDEN-1:0];
        far_overflow_bit = far_rounded[DP_HIDDEN+1];
      end
      far_subnormal = !far_carry && !far_left && !far_rounded[DP_HIDDEN]
          && !far_rounded[DP_HIDDEN+1];
    end else begin
      if (far_carry) begin
        far_frac = FRAC_W'(far_rounded[SP_HIDDEN:1]);
        far_overflow_bit = far_rounded[SP_HIDDEN+2];
      end else if (far_left) begin
        far_frac = FRAC_W'({far_rounded[SP_HIDDEN-2:0], left_lsb});
        far_overflow_bit = far_rounded[SP_HIDDEN];
      end else begin
        far_frac = FRAC_W'(far_rounded[SP_HIDDEN-1:0]);
        far_overflow_bit = far_rounded[SP_HIDDEN+1];
      end
      far_subnormal = !far_carry && !far_left && !far_rounded[SP_HIDDEN]
          && !far_rounded[SP_HIDDEN+1];
    end
  end

  // FAR PATH EXPONENT
  assign exp_same = (EXP_W + 2)'(exp_big_r);
  assign exp_minus = exp_same - (EXP_W + 2)'(1);
  assign exp_plus = exp_same + (EXP_W + 2)'(1);
  assign exp_plus_two = exp_same + (EXP_W + 2)'(2);

  always_comb begin
    if (far_carry) begin
      far_exp = far_overflow_bit ? exp_plus_two : exp_plus;
    end else if (far_left) begin
      far_exp = far_overflow_bit ? exp_same : exp_minus;
    end else begin
      far_exp = far_overflow_bit ? exp_plus : exp_same;
    end
  end

  assign far_to_inf = far_exp >= (EXP_W + 2)'(double_r ? DP_EXP_MAX : SP_EXP_MAX);
  assign far_exp_field = far_subnormal ? '0 : far_exp[EXP_W-1:0];

  // NEAR PATH NORMALIZATION
  // The anticipated shift can be one short, and one more left shift mends it unless the exponent
  // limit was reached. The difference is exact, so nothing is rounded.
  logic [NEAR_W-1:0] near_diff;
  logic              near_cancel;
  logic [ EXP_W-1:0] near_exp_shifted;
  logic [NEAR_W-1:0] near_norm;
  logic              near_short;
  logic [NEAR_W-1:0] near_final;
  logic [ EXP_W-1:0] near_exp;
  logic [ EXP_W-1:0] near_exp_field;
  logic [FRAC_W-1:0] near_frac;
  logic              use_near;

  assign near_diff = near_minuend_r - near_subtrahend_r;
  assign near_cancel = !near_diff[NEAR_W-1];
  assign near_exp_shifted = exp_big_r - EXP_W'(near_shift_r);
  assign near_norm = near_diff << near_shift_r;
  assign near_short = !near_norm[NEAR_W-1] && (near_exp_shifted > EXP_W'(1));
  assign near_final = near_short ? near_norm << 1 : near_norm;
  assign near_exp = near_short ? near_exp_shifted - EXP_W'(1) : near_exp_shifted;
  assign near_exp_field = near_final[NEAR_W-1] ? near_exp : '0;
  assign near_frac = double_r ? near_final[FRAC_W:1] : FRAC_W'(near_final[FRAC_W-:SP_FRAC_W]);
  assign use_near = near_ok_r && (near_cancel || near_exact_r);

  // RESULT
  logic              res_sign;
  logic [ EXP_W-1:0] res_exp;
  logic [FRAC_W-1:0] res_frac;

  always_comb begin
    if (use_near) begin
      res_sign = near_sign_r;
      res_exp  = near_exp_field;
      res_frac = near_frac;
    end else if (far_to_inf) begin
      res_sign = far_sign_r;
      res_exp  = double_r ? DP_EXP_MAX : SP_EXP_MAX;
      res_frac = '0;
    end else begin
      res_sign = far_sign_r;
      res_exp  = far_exp_field;
      res_frac = far_frac;
    end

    if (nan_r) begin
      res_sign = 1'b0;
      res_exp  = double_r ? DP_EXP_MAX : SP_EXP_MAX;
      res_frac = double_r ? DP_NAN[FRAC_W-1:0] : FRAC_W'(SP_NAN[SP_FRAC_W-1:0]);
    end else if (inf_r) begin
      res_sign = inf_sign_r;
      res_exp  = double_r ? DP_EXP_MAX : SP_EXP_MAX;
      res_frac = '0;
    end else if (zero_r) begin
      res_sign = 1'b0;
      res_exp  = '0;
      res_frac = '0;
    end
  end

  assign o_valid = valid_r;
  assign o_sum = double_r ? {res_sign, res_exp, res_frac}
                          : OPERAND_W'({res_sign, res_exp[SP_EXP_W-1:0], res_frac[SP_FRAC_W-1:0]});

  // ASSERTIONS
  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> o_valid);

  a_idle_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> !o_valid);

  a_single_upper_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !double_r |-> o_sum[OPERAND_W-1:SP_W] == '0);

  a_nan_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && res_exp == (double_r ? DP_EXP_MAX : SP_EXP_MAX) && res_frac != '0
        |-> o_sum == (double_r ? DP_NAN : SP_NAN));

  a_near_within_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && use_near && !zero_r && !nan_r && !inf_r
        |-> near_final[NEAR_W-1] || near_exp == EXP_W'(1));

  a_far_left_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !use_near && far_left && !nan_r && !inf_r
        |-> (double_r ? upper_trunc[DP_HIDDEN-1] : upper_trunc[SP_HIDDEN-1]));

endmodule
