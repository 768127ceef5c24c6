// Float adder and atomic ALU testbench against the host's binary32 and binary64 arithmetic
module tb_atm_fpu;
  import rpf_pkg::*;

  localparam int unsigned ADD_CLASSES = 23;
  localparam int unsigned MM_CLASSES = 10;
  localparam int unsigned MAX_REPORTS = 20;

  // REFERENCE MODEL
  import "DPI-C" function int fpu_model_init(int seed);
  import "DPI-C" function longint unsigned fpu_add(longint unsigned a, longint unsigned b,
                                                   int is_double);
  import "DPI-C" function longint unsigned fpu_min(longint unsigned a, longint unsigned b,
                                                   int is_double);
  import "DPI-C" function longint unsigned fpu_max(longint unsigned a, longint unsigned b,
                                                   int is_double);
  import "DPI-C" function int fpu_add_classes(longint unsigned a, longint unsigned b,
                                              int is_double);
  import "DPI-C" function int fpu_min_max_classes(longint unsigned old, longint unsigned operand,
                                                  int is_double);
  import "DPI-C" function void fpu_random_pair(int is_double, output longint unsigned a,
                                               output longint unsigned b);
  import "DPI-C" function longint unsigned fpu_random_bits();
  import "DPI-C" function int fpu_directed_count(int is_double);
  import "DPI-C" function void fpu_directed_pair(int index, int is_double,
                                                 output longint unsigned a,
                                                 output longint unsigned b);

  // Class names, in the model's order
  string add_names[ADD_CLASSES] = '{
      "two zeros of one sign",
      "two zeros of opposite signs",
      "cancellation to zero",
      "subnormal plus subnormal",
      "subnormal and normal operands",
      "normals giving a subnormal",
      "smallest normal",
      "largest normal",
      "tie rounded down to even",
      "tie rounded up to even",
      "carry out of rounding",
      "massive cancellation, exponents equal",
      "massive cancellation, exponents 1 apart",
      "sticky only",
      "overflow to infinity",
      "infinity plus infinity",
      "infinity minus infinity",
      "infinity and a finite number",
      "quiet NaN first",
      "signaling NaN first",
      "quiet NaN second",
      "signaling NaN second",
      "two NaNs"
  };
  string mm_names[MM_CLASSES] = '{
      "-0 and +0",
      "equal values",
      "old value NaN",
      "operand NaN",
      "signaling NaN and a number",
      "two NaNs",
      "opposite signs",
      "two negative values",
      "infinity",
      "subnormal"
  };
  string size_names[3] = '{"binary32 low half", "binary32 high half", "binary64"};

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUTS
  logic                 add_valid;
  logic                 add_double;
  logic [OPERAND_W-1:0] add_a;
  logic [OPERAND_W-1:0] add_b;
  logic                 sum_valid;
  logic [OPERAND_W-1:0] sum;

  rpf_atm_fpadd u_fpadd (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (add_valid),
      .i_double(add_double),
      .i_a     (add_a),
      .i_b     (add_b),
      .o_valid (sum_valid),
      .o_sum   (sum)
  );

  logic         [OPERAND_W-1:0] alu_word;
  logic                         alu_high;
  atomic_op_e                   alu_aop;
  atomic_size_e                 alu_asize;
  logic         [OPERAND_W-1:0] alu_operand;
  logic         [OPERAND_W-1:0] alu_compare;
  logic         [OPERAND_W-1:0] alu_old;
  logic         [OPERAND_W-1:0] alu_new;

  rpf_atm_alu u_alu (
      .i_word   (alu_word),
      .i_high   (alu_high),
      .i_aop    (alu_aop),
      .i_asize  (alu_asize),
      .i_operand(alu_operand),
      .i_compare(alu_compare),
      .o_old    (alu_old),
      .o_word   (alu_new)
  );

  // FAILURES
  int unsigned failures;
  int unsigned add_failures, float_alu_failures, integer_alu_failures;

  function automatic void fail(string message);
    failures++;
    if (failures <= MAX_REPORTS) $display("FAIL %s", message);
  endfunction

  function automatic string format_name(bit is_double);
    return is_double ? "binary64" : "binary32";
  endfunction

  // CLASS COUNTS
  int unsigned add_count[2][ADD_CLASSES];
  int unsigned mm_count[2][3][MM_CLASSES];  // FMIN or FMAX, binary32 low, high, binary64
  logic [ADD_CLASSES-1:0] add32_hit, add64_hit;
  logic [MM_CLASSES-1:0] fmin32_hit, fmin64_hit, fmax32_hit, fmax64_hit;
  int unsigned add_checked[2];
  int unsigned mm_checked[2][3];
  int unsigned int_checked;

  // ADDER
  // The pair presented in one cycle is checked against o_valid and o_sum in the next.
  typedef struct {
    bit          valid;
    bit          reset;
    bit          is_double;
    logic [63:0] a;
    logic [63:0] b;
  } add_case_t;

  add_case_t presented;

  function automatic void check_add();
    logic [63:0] want;
    int hit;
    add32_hit = '0;
    add64_hit = '0;
    if (sum_valid !== (presented.valid && !presented.reset)) begin
      fail($sformatf("adder o_valid %b, expected %b", sum_valid,
                     presented.valid && !presented.reset));
      return;
    end
    if (!sum_valid) return;
    want = fpu_add(presented.a, presented.b, int'(presented.is_double));
    if (sum !== want) begin
      add_failures++;
      fail($sformatf(
           "add %s a %016h b %016h expected %016h seen %016h",
           format_name(
               presented.is_double
           ),
           presented.a,
           presented.b,
           want,
           sum
           ));
    end
    hit = fpu_add_classes(presented.a, presented.b, int'(presented.is_double));
    for (int item = 0; item < ADD_CLASSES; item++)
      if (hit[item]) add_count[presented.is_double][item]++;
    if (presented.is_double) add64_hit = ADD_CLASSES'(hit);
    else add32_hit = ADD_CLASSES'(hit);
    add_checked[presented.is_double]++;
  endfunction

  function automatic void present_add(bit valid, bit reset, bit is_double, logic [63:0] a,
                                      logic [63:0] b);
    // Bits [63:32] of binary32 operands carry noise, which the adder must ignore.
    if (!is_double) begin
      a[63:32] = 32'(fpu_random_bits());
      b[63:32] = 32'(fpu_random_bits());
    end
    presented.valid = valid;
    presented.reset = reset;
    presented.is_double = is_double;
    presented.a = a;
    presented.b = b;
    add_valid = valid;
    add_double = is_double;
    add_a = a;
    add_b = b;
    rst_n = !reset;
  endfunction

  // ALU
  typedef struct {
    logic [3:0]  aop;
    logic        asize;
    logic        high;
    logic [63:0] word;
    logic [63:0] operand;
    logic [63:0] compare;
  } alu_case_t;

  alu_case_t alu_case;

  // Integer results of the specification's atomics table
  function automatic logic [63:0] integer_result(logic [3:0] aop, logic asize, logic [63:0] old,
                                                 logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    logic signed [63:0] old_signed, operand_signed;
    mask = asize ? '1 : 64'hFFFF_FFFF;
    old_signed = asize ? $signed(old) : 64'($signed(old[31:0]));
    operand_signed = asize ? $signed(operand) : 64'($signed(operand[31:0]));
    old = old & mask;
    operand = operand & mask;
    compare = compare & mask;
    case (aop)
      4'd0: return (old + operand) & mask;
      4'd1: return operand_signed < old_signed ? operand : old;
      4'd2: return operand_signed > old_signed ? operand : old;
      4'd3: return operand < old ? operand : old;
      4'd4: return operand > old ? operand : old;
      4'd5: return old & operand;
      4'd6: return old | operand;
      4'd7: return old ^ operand;
      4'd8: return operand;
      default: return old == compare ? operand : old;
    endcase
  endfunction

  function automatic void check_alu();
    logic [63:0] old;
    logic [63:0] result;
    logic [63:0] want_word;
    int size;
    int hit;
    fmin32_hit = '0;
    fmin64_hit = '0;
    fmax32_hit = '0;
    fmax64_hit = '0;
    if (alu_case.asize) old = alu_case.word;
    else old = {32'd0, alu_case.high ? alu_case.word[63:32] : alu_case.word[31:0]};
    size = alu_case.asize ? 2 : int'(alu_case.high);
    case (alu_case.aop)
      4'd11: result = fpu_min(old, alu_case.operand, int'(alu_case.asize));
      4'd12: result = fpu_max(old, alu_case.operand, int'(alu_case.asize));
      default:
      result = integer_result(alu_case.aop, alu_case.asize, old, alu_case.operand, alu_case.compare);
    endcase
    if (alu_case.asize) want_word = result;
    else if (alu_case.high) want_word = {result[31:0], alu_case.word[31:0]};
    else want_word = {alu_case.word[63:32], result[31:0]};

    if (alu_old !== old || (alu_case.aop != 4'd10 && alu_new !== want_word)) begin
      if (alu_case.aop == 4'd11 || alu_case.aop == 4'd12) float_alu_failures++;
      else integer_alu_failures++;
    end
    if (alu_old !== old)
      fail($sformatf(
           "alu aop %0d %s word %016h operand %016h o_old expected %016h seen %016h",
           alu_case.aop,
           size_names[size],
           alu_case.word,
           alu_case.operand,
           old,
           alu_old
           ));
    // The adder supplies the new word of a float add, so the ALU's is not checked.
    if (alu_case.aop != 4'd10 && alu_new !== want_word)
      fail($sformatf(
           "alu aop %0d %s word %016h operand %016h compare %016h expected %016h seen %016h",
           alu_case.aop,
           size_names[size],
           alu_case.word,
           alu_case.operand,
           alu_case.compare,
           want_word,
           alu_new
           ));

    if (alu_case.aop == 4'd11 || alu_case.aop == 4'd12) begin
      int op;
      op  = alu_case.aop == 4'd12 ? 1 : 0;
      hit = fpu_min_max_classes(old, alu_case.operand, int'(alu_case.asize));
      for (int item = 0; item < MM_CLASSES; item++) if (hit[item]) mm_count[op][size][item]++;
      case ({
        op[0], alu_case.asize
      })
        2'b00: fmin32_hit = MM_CLASSES'(hit);
        2'b01: fmin64_hit = MM_CLASSES'(hit);
        2'b10: fmax32_hit = MM_CLASSES'(hit);
        default: fmax64_hit = MM_CLASSES'(hit);
      endcase
      mm_checked[op][size]++;
    end else begin
      int_checked++;
    end
  endfunction

  function automatic void present_alu(logic [3:0] aop, int size, logic [63:0] old,
                                      logic [63:0] operand, logic [63:0] compare);
    logic [63:0] noise;
    noise = fpu_random_bits();
    alu_case.aop = aop;
    alu_case.asize = size == 2;
    alu_case.high = size == 1;
    alu_case.operand = operand;
    alu_case.compare = compare;
    case (size)
      0: alu_case.word = {noise[63:32], old[31:0]};
      1: alu_case.word = {old[31:0], noise[31:0]};
      default: alu_case.word = old;
    endcase
    // A binary32 operand carries noise in [63:32], which the ALU must ignore.
    if (size != 2) alu_case.operand[63:32] = noise[47:16];
    alu_word = alu_case.word;
    alu_high = alu_case.high;
    alu_aop = atomic_op_e'(alu_case.aop);
    alu_asize = atomic_size_e'(alu_case.asize);
    alu_operand = alu_case.operand;
    alu_compare = alu_case.compare;
  endfunction

  // A random ALU case: mostly FMIN and FMAX on biased pairs, and an integer operation or
  // a float add one time in eight
  function automatic void random_alu();
    logic [63:0] old, operand, noise;
    int size;
    logic [3:0] aop;
    size  = int'(fpu_random_bits() % 3);
    noise = fpu_random_bits();
    fpu_random_pair(size == 2 ? 1 : 0, old, operand);
    case (noise[7:4])
      4'd0: operand = old;
      4'd1: operand = old ^ (size == 2 ? 64'h8000_0000_0000_0000 : 64'h8000_0000);
      default: ;
    endcase
    if (noise[2:0] == 3'd0) begin
      aop = 4'(noise[63:60] % 11);
      old = fpu_random_bits();
      operand = fpu_random_bits();
      present_alu(aop, size, old, operand, noise[8] ? old : fpu_random_bits());
    end else begin
      present_alu(noise[3] ? 4'd12 : 4'd11, size, old, operand, fpu_random_bits());
    end
  endfunction

  // CYCLE STEP
  // Every step checks what the previous one presented and presents the next pair.
  task automatic step(bit valid, bit reset, bit is_double, logic [63:0] a, logic [63:0] b);
    @(negedge clk);
    check_add();
    check_alu();
    present_add(valid, reset, is_double, a, b);
  endtask

  // PHASES
  task automatic reset_phase();
    for (int cycle = 0; cycle < 4; cycle++) begin
      @(negedge clk);
      present_add(1'b1, 1'b1, 1'b0, 64'h3F80_0000, 64'h3F80_0000);
      present_alu(4'd11, 2, 64'd0, 64'd0, 64'd0);
    end
  endtask

  task automatic directed_phase();
    logic [63:0] a, b;
    int pairs;
    for (int is_double = 0; is_double < 2; is_double++) begin
      pairs = fpu_directed_count(is_double);
      for (int index = 0; index < pairs; index++) begin
        fpu_directed_pair(index, is_double, a, b);
        step(1'b1, 1'b0, 1'(is_double), a, b);
      end
    end
    // Minimum and maximum of every directed pair in both halves and both sizes
    for (int size = 0; size < 3; size++) begin
      pairs = fpu_directed_count(size == 2 ? 1 : 0);
      for (int index = 0; index < pairs; index++) begin
        for (int op = 11; op <= 12; op++) begin
          fpu_directed_pair(index, size == 2 ? 1 : 0, a, b);
          @(negedge clk);
          check_add();
          check_alu();
          present_add(1'b0, 1'b0, 1'b0, 64'd0, 64'd0);
          present_alu(4'(op), size, a, b, 64'd0);
        end
      end
    end
  endtask

  // Random pairs in both formats, one a cycle, with a cycle without operands now and then
  // and one reset in the middle
  task automatic random_phase(int unsigned count);
    logic [63:0] a, b, noise;
    bit is_double;
    bit reset_done;
    int unsigned sent[2];
    sent = '{0, 0};
    reset_done = 1'b0;
    while (sent[0] < count || sent[1] < count) begin
      noise = fpu_random_bits();
      is_double = sent[0] >= count ? 1'b1 : sent[1] >= count ? 1'b0 : noise[0];
      fpu_random_pair(int'(is_double), a, b);
      @(negedge clk);
      check_add();
      check_alu();
      if (noise[5:1] == 5'd0) begin
        present_add(1'b0, 1'b0, is_double, a, b);
      end else begin
        if (!reset_done && sent[0] + sent[1] == count) begin
          present_add(1'b1, 1'b1, is_double, a, b);
          reset_done = 1'b1;
        end else begin
          present_add(1'b1, 1'b0, is_double, a, b);
          sent[is_double]++;
        end
      end
      random_alu();
    end
  endtask

  // COVER POINTS OF THE OPERAND CLASSES
  // One point per class, format and operation, sampled in the cycle after the check
  c_add32_zero_same : cover property (@(posedge clk) add32_hit[0]);
  c_add32_zero_opposite : cover property (@(posedge clk) add32_hit[1]);
  c_add32_cancel_zero : cover property (@(posedge clk) add32_hit[2]);
  c_add32_subnormal_both : cover property (@(posedge clk) add32_hit[3]);
  c_add32_subnormal_one : cover property (@(posedge clk) add32_hit[4]);
  c_add32_subnormal_result : cover property (@(posedge clk) add32_hit[5]);
  c_add32_min_normal : cover property (@(posedge clk) add32_hit[6]);
  c_add32_max_normal : cover property (@(posedge clk) add32_hit[7]);
  c_add32_tie_down : cover property (@(posedge clk) add32_hit[8]);
  c_add32_tie_up : cover property (@(posedge clk) add32_hit[9]);
  c_add32_round_carry : cover property (@(posedge clk) add32_hit[10]);
  c_add32_massive_0 : cover property (@(posedge clk) add32_hit[11]);
  c_add32_massive_1 : cover property (@(posedge clk) add32_hit[12]);
  c_add32_sticky : cover property (@(posedge clk) add32_hit[13]);
  c_add32_overflow : cover property (@(posedge clk) add32_hit[14]);
  c_add32_inf_inf : cover property (@(posedge clk) add32_hit[15]);
  c_add32_inf_minus_inf : cover property (@(posedge clk) add32_hit[16]);
  c_add32_inf_finite : cover property (@(posedge clk) add32_hit[17]);
  c_add32_qnan_a : cover property (@(posedge clk) add32_hit[18]);
  c_add32_snan_a : cover property (@(posedge clk) add32_hit[19]);
  c_add32_qnan_b : cover property (@(posedge clk) add32_hit[20]);
  c_add32_snan_b : cover property (@(posedge clk) add32_hit[21]);
  c_add32_nan_both : cover property (@(posedge clk) add32_hit[22]);
  c_add64_zero_same : cover property (@(posedge clk) add64_hit[0]);
  c_add64_zero_opposite : cover property (@(posedge clk) add64_hit[1]);
  c_add64_cancel_zero : cover property (@(posedge clk) add64_hit[2]);
  c_add64_subnormal_both : cover property (@(posedge clk) add64_hit[3]);
  c_add64_subnormal_one : cover property (@(posedge clk) add64_hit[4]);
  c_add64_subnormal_result : cover property (@(posedge clk) add64_hit[5]);
  c_add64_min_normal : cover property (@(posedge clk) add64_hit[6]);
  c_add64_max_normal : cover property (@(posedge clk) add64_hit[7]);
  c_add64_tie_down : cover property (@(posedge clk) add64_hit[8]);
  c_add64_tie_up : cover property (@(posedge clk) add64_hit[9]);
  c_add64_round_carry : cover property (@(posedge clk) add64_hit[10]);
  c_add64_massive_0 : cover property (@(posedge clk) add64_hit[11]);
  c_add64_massive_1 : cover property (@(posedge clk) add64_hit[12]);
  c_add64_sticky : cover property (@(posedge clk) add64_hit[13]);
  c_add64_overflow : cover property (@(posedge clk) add64_hit[14]);
  c_add64_inf_inf : cover property (@(posedge clk) add64_hit[15]);
  c_add64_inf_minus_inf : cover property (@(posedge clk) add64_hit[16]);
  c_add64_inf_finite : cover property (@(posedge clk) add64_hit[17]);
  c_add64_qnan_a : cover property (@(posedge clk) add64_hit[18]);
  c_add64_snan_a : cover property (@(posedge clk) add64_hit[19]);
  c_add64_qnan_b : cover property (@(posedge clk) add64_hit[20]);
  c_add64_snan_b : cover property (@(posedge clk) add64_hit[21]);
  c_add64_nan_both : cover property (@(posedge clk) add64_hit[22]);
  c_fmin32_zeros : cover property (@(posedge clk) fmin32_hit[0]);
  c_fmin32_equal : cover property (@(posedge clk) fmin32_hit[1]);
  c_fmin32_nan_old : cover property (@(posedge clk) fmin32_hit[2]);
  c_fmin32_nan_operand : cover property (@(posedge clk) fmin32_hit[3]);
  c_fmin32_snan : cover property (@(posedge clk) fmin32_hit[4]);
  c_fmin32_nan_both : cover property (@(posedge clk) fmin32_hit[5]);
  c_fmin32_mixed_sign : cover property (@(posedge clk) fmin32_hit[6]);
  c_fmin32_both_negative : cover property (@(posedge clk) fmin32_hit[7]);
  c_fmin32_inf : cover property (@(posedge clk) fmin32_hit[8]);
  c_fmin32_subnormal : cover property (@(posedge clk) fmin32_hit[9]);
  c_fmin64_zeros : cover property (@(posedge clk) fmin64_hit[0]);
  c_fmin64_equal : cover property (@(posedge clk) fmin64_hit[1]);
  c_fmin64_nan_old : cover property (@(posedge clk) fmin64_hit[2]);
  c_fmin64_nan_operand : cover property (@(posedge clk) fmin64_hit[3]);
  c_fmin64_snan : cover property (@(posedge clk) fmin64_hit[4]);
  c_fmin64_nan_both : cover property (@(posedge clk) fmin64_hit[5]);
  c_fmin64_mixed_sign : cover property (@(posedge clk) fmin64_hit[6]);
  c_fmin64_both_negative : cover property (@(posedge clk) fmin64_hit[7]);
  c_fmin64_inf : cover property (@(posedge clk) fmin64_hit[8]);
  c_fmin64_subnormal : cover property (@(posedge clk) fmin64_hit[9]);
  c_fmax32_zeros : cover property (@(posedge clk) fmax32_hit[0]);
  c_fmax32_equal : cover property (@(posedge clk) fmax32_hit[1]);
  c_fmax32_nan_old : cover property (@(posedge clk) fmax32_hit[2]);
  c_fmax32_nan_operand : cover property (@(posedge clk) fmax32_hit[3]);
  c_fmax32_snan : cover property (@(posedge clk) fmax32_hit[4]);
  c_fmax32_nan_both : cover property (@(posedge clk) fmax32_hit[5]);
  c_fmax32_mixed_sign : cover property (@(posedge clk) fmax32_hit[6]);
  c_fmax32_both_negative : cover property (@(posedge clk) fmax32_hit[7]);
  c_fmax32_inf : cover property (@(posedge clk) fmax32_hit[8]);
  c_fmax32_subnormal : cover property (@(posedge clk) fmax32_hit[9]);
  c_fmax64_zeros : cover property (@(posedge clk) fmax64_hit[0]);
  c_fmax64_equal : cover property (@(posedge clk) fmax64_hit[1]);
  c_fmax64_nan_old : cover property (@(posedge clk) fmax64_hit[2]);
  c_fmax64_nan_operand : cover property (@(posedge clk) fmax64_hit[3]);
  c_fmax64_snan : cover property (@(posedge clk) fmax64_hit[4]);
  c_fmax64_nan_both : cover property (@(posedge clk) fmax64_hit[5]);
  c_fmax64_mixed_sign : cover property (@(posedge clk) fmax64_hit[6]);
  c_fmax64_both_negative : cover property (@(posedge clk) fmax64_hit[7]);
  c_fmax64_inf : cover property (@(posedge clk) fmax64_hit[8]);
  c_fmax64_subnormal : cover property (@(posedge clk) fmax64_hit[9]);

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned pairs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 1000000;
    if (fpu_model_init(int'(seed)) == 0) $fatal(1, "the host's float arithmetic cannot serve as the model");
    add32_hit = '0;
    add64_hit = '0;
    fmin32_hit = '0;
    fmin64_hit = '0;
    fmax32_hit = '0;
    fmax64_hit = '0;
    presented = '{1'b0, 1'b1, 1'b0, 64'd0, 64'd0};
    rst_n = 1'b0;
    add_valid = 1'b0;
    reset_phase();

    directed_phase();
    random_phase(pairs);
    step(1'b0, 1'b0, 1'b0, 64'd0, 64'd0);
    step(1'b0, 1'b0, 1'b0, 64'd0, 64'd0);

    // Every class must have been seen in every format, operation and half
    for (int is_double = 0; is_double < 2; is_double++)
      for (int item = 0; item < ADD_CLASSES; item++)
        if (add_count[is_double][item] == 0)
          fail($sformatf("class not hit: add %s, %s", format_name(1'(is_double)), add_names[item]));
    for (int op = 0; op < 2; op++)
      for (int size = 0; size < 3; size++)
        for (int item = 0; item < MM_CLASSES; item++)
          if (mm_count[op][size][item] == 0)
            fail($sformatf("class not hit: %s %s, %s", op != 0 ? "FMAX" : "FMIN", size_names[size],
                           mm_names[item]));

    $display("adds checked: %0d binary32, %0d binary64", add_checked[0], add_checked[1]);
    $display("minimum and maximum checked: FMIN %0d/%0d/%0d FMAX %0d/%0d/%0d (%s, %s, %s)",
             mm_checked[0][0], mm_checked[0][1], mm_checked[0][2], mm_checked[1][0],
             mm_checked[1][1], mm_checked[1][2], size_names[0], size_names[1], size_names[2]);
    $display("integer and float add ALU cases checked: %0d", int_checked);
    for (int item = 0; item < ADD_CLASSES; item++)
      $display("class add %-40s %8d %8d", add_names[item], add_count[0][item], add_count[1][item]);
    for (int op = 0; op < 2; op++)
      for (int item = 0; item < MM_CLASSES; item++)
        $display("class %s %-40s %8d %8d %8d", op != 0 ? "FMAX" : "FMIN", mm_names[item],
                 mm_count[op][0][item], mm_count[op][1][item], mm_count[op][2][item]);
    $display("failures: %0d adds, %0d FMIN and FMAX, %0d integer ALU, %0d in all", add_failures,
             float_alu_failures, integer_alu_failures, failures);
    if (failures != 0) $fatal(1, "float unit test FAIL seed %0d, %0d failures", seed, failures);
    $display("float unit test PASS seed %0d", seed);
    $finish;
  end

endmodule
