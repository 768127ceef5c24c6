// SECDED: every single-bit error corrected and every double-bit error detected
module rpf_secded_formal #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned CODE_W = DATA_W + rpf_secded_pkg::secded_check_bits(DATA_W),
    parameter int unsigned POS_W = $clog2(CODE_W)
) (
    input logic              i_clk,
    input logic [DATA_W-1:0] i_data,
    input logic [ POS_W-1:0] i_first,
    input logic [ POS_W-1:0] i_second
);

  // CODE WORDS
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] single_code;
  logic [CODE_W-1:0] double_code;

  rpf_secded_enc #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_enc (
      .i_data(i_data),
      .o_code(code)
  );

  assign single_code = code ^ (CODE_W'(1) << i_first);
  assign double_code = single_code ^ (CODE_W'(1) << i_second);

  // DECODERS
  logic [DATA_W-1:0] clean_data;
  logic [DATA_W-1:0] single_data;
  logic [DATA_W-1:0] double_data;
  logic [CODE_W-DATA_W-1:0] clean_syndrome;
  logic [CODE_W-DATA_W-1:0] single_syndrome;
  logic [CODE_W-DATA_W-1:0] double_syndrome;
  logic [2:0] single_err;
  logic [2:0] double_err;

  rpf_secded_dec #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_dec_clean (
      .i_code      (code),
      .o_data      (clean_data),
      .o_syndrome  (clean_syndrome),
      .o_single_err(single_err[0]),
      .o_double_err(double_err[0])
  );

  rpf_secded_dec #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_dec_single (
      .i_code      (single_code),
      .o_data      (single_data),
      .o_syndrome  (single_syndrome),
      .o_single_err(single_err[1]),
      .o_double_err(double_err[1])
  );

  rpf_secded_dec #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_dec_double (
      .i_code      (double_code),
      .o_data      (double_data),
      .o_syndrome  (double_syndrome),
      .o_single_err(single_err[2]),
      .o_double_err(double_err[2])
  );

  // PROPERTIES
  // The positions are any two distinct bits of the code word, so the proof covers every data
  // value with every single and double error.
  logic positions_ok;
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign positions_ok = (32'(i_first) < CODE_W) && (32'(i_second) < CODE_W) && (i_first != i_second);
  assign clean_ok = (clean_data == i_data) && (clean_syndrome == '0) && !single_err[0]
      && !double_err[0];
  assign single_ok = (single_data == i_data) && single_err[1] && !double_err[1];
  assign double_ok = double_err[2] && !single_err[2];

`ifdef FORMAL
  always_comb begin
    assume (positions_ok);
    f_clean : assert (clean_ok);
    f_single : assert (single_ok);
    f_double : assert (double_ok);
  end
`else
  a_clean :
  assert property (@(posedge i_clk) positions_ok |-> clean_ok);

  a_single :
  assert property (@(posedge i_clk) positions_ok |-> single_ok);

  a_double :
  assert property (@(posedge i_clk) positions_ok |-> double_ok);
`endif

endmodule
