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
