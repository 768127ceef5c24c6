// Atomic operation on one 64-bit word
module rpf_atm_alu
  import rpf_pkg::*;
(
    input  logic         [OPERAND_W-1:0] i_word,
    input  logic                         i_high,
    input  atomic_op_e                   i_aop,
    input  atomic_size_e                 i_asize,
    input  logic         [OPERAND_W-1:0] i_operand,
    input  logic         [OPERAND_W-1:0] i_compare,
    output logic         [OPERAND_W-1:0] o_old,
    output logic         [OPERAND_W-1:0] o_word
);

  localparam int unsigned HALF_W = OPERAND_W / 2;
  localparam int unsigned DP_FRAC_W = 52;
  localparam int unsigned SP_FRAC_W = 23;
  localparam int unsigned DP_EXP_W = OPERAND_W - 1 - DP_FRAC_W;
  localparam int unsigned SP_EXP_W = HALF_W - 1 - SP_FRAC_W;
  localparam logic [OPERAND_W-1:0] DP_NAN = {
    1'b0, {DP_EXP_W{1'b1}}, 1'b1, {(DP_FRAC_W - 1) {1'b0}}
  };
  localparam logic [OPERAND_W-1:0] SP_NAN = OPERAND_W'({
    1'b0, {SP_EXP_W{1'b1}}, 1'b1, {(SP_FRAC_W - 1) {1'b0}}
  });

  // OPERANDS
  // A 32-bit atomic works on its half, widened so that one 64-bit datapath serves both sizes.
  logic                 wide;
  logic [   HALF_W-1:0] half;
  logic [OPERAND_W-1:0] old;
  logic [OPERAND_W-1:0] operand;
  logic [OPERAND_W-1:0] compare;
  logic                 old_sign;
  logic                 operand_sign;

  assign wide = (i_asize == ASIZE_64);
  assign half = i_high ? i_word[OPERAND_W-1:HALF_W] : i_word[HALF_W-1:0];
  assign old = wide ? i_word : {{HALF_W{1'b0}}, half};
  assign operand = wide ? i_operand : {{HALF_W{1'b0}}, i_operand[HALF_W-1:0]};
  assign compare = wide ? i_compare : {{HALF_W{1'b0}}, i_compare[HALF_W-1:0]};
  assign old_sign = wide ? old[OPERAND_W-1] : old[HALF_W-1];
  assign operand_sign = wide ? operand[OPERAND_W-1] : operand[HALF_W-1];

  // COMPARES
  logic unsigned_less;
  logic signed_less;

  assign unsigned_less = old < operand;
  assign signed_less   = (old_sign != operand_sign) ? old_sign : unsigned_less;

  // FLOAT COMPARE
  // The unsigned compare orders two floats of equal sign, reversed when both are negative. With
  // signs that differ the negative one is smaller, -0 included.
  logic                 operand_equal;
  logic                 float_less;
  logic                 old_nan;
  logic                 operand_nan;
  logic [OPERAND_W-1:0] float_min;
  logic [OPERAND_W-1:0] float_max;

  function automatic logic is_nan(logic [OPERAND_W-2:0] magnitude, logic double_format);
    if (double_format) begin
      return (&magnitude[DP_FRAC_W+:DP_EXP_W]) && (magnitude[DP_FRAC_W-1:0] != '0);
    end
    return (&magnitude[SP_FRAC_W+:SP_EXP_W]) && (magnitude[SP_FRAC_W-1:0] != '0);
  endfunction

  assign operand_equal = old == operand;
  assign float_less = (old_sign != operand_sign) ? old_sign
                    : old_sign ? !(unsigned_less || operand_equal) : unsigned_less;
  assign old_nan = is_nan(old[OPERAND_W-2:0], wide);
  assign operand_nan = is_nan(operand[OPERAND_W-2:0], wide);

  always_comb begin
    if (old_nan && operand_nan) begin
      float_min = wide ? DP_NAN : SP_NAN;
      float_max = wide ? DP_NAN : SP_NAN;
    end else if (old_nan || operand_nan) begin
      float_min = old_nan ? operand : old;
      float_max = old_nan ? operand : old;
    end else begin
      float_min = float_less ? old : operand;
      float_max = float_less ? operand : old;
    end
  end

  // RESULT
  logic [OPERAND_W-1:0] sum;
  logic [OPERAND_W-1:0] value;

  assign sum = old + operand;

  always_comb begin
    unique case (i_aop)
      AOP_ADD:  value = sum;
      AOP_SMIN: value = signed_less ? old : operand;
      AOP_SMAX: value = signed_less ? operand : old;
      AOP_UMIN: value = unsigned_less ? old : operand;
      AOP_UMAX: value = unsigned_less ? operand : old;
      AOP_AND:  value = old & operand;
      AOP_OR:   value = old | operand;
      AOP_XOR:  value = old ^ operand;
      AOP_SWAP: value = operand;
      AOP_CAS:  value = (old == compare) ? operand : old;
      AOP_FMIN: value = float_min;
      AOP_FMAX: value = float_max;
      default:  value = old;
    endcase
  end

  // MERGE
  always_comb begin
    o_old  = old;
    o_word = i_word;
    if (wide) begin
      o_word = value;
    end else if (i_high) begin
      o_word[OPERAND_W-1:HALF_W] = value[HALF_W-1:0];
    end else begin
      o_word[HALF_W-1:0] = value[HALF_W-1:0];
    end
  end

endmodule
