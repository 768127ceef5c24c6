// Hsiao SECDED decoder and corrector
module rpf_secded_dec #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned CODE_W = DATA_W + rpf_secded_pkg::secded_check_bits(DATA_W)
) (
    input  logic [       CODE_W-1:0] i_code,
    output logic [       DATA_W-1:0] o_data,
    output logic [CODE_W-DATA_W-1:0] o_syndrome,
    output logic                     o_single_err,
    output logic                     o_double_err
);

  localparam int unsigned CHECK_W = CODE_W - DATA_W;

  // COLUMN TABLE
  typedef rpf_secded_pkg::column_t column_t;

  function automatic column_t [DATA_W-1:0] column_table();
    column_t [DATA_W-1:0] columns;
    column_t column;
    column = rpf_secded_pkg::first_column();
    for (int unsigned index = 0; index < DATA_W; index++) begin
      columns[index] = column;
      column = rpf_secded_pkg::next_column(column, CHECK_W);
    end
    return columns;
  endfunction

  localparam column_t [DATA_W-1:0] COLUMNS = column_table();

  // SYNDROME
  logic [ DATA_W-1:0] data;
  // The data half of the re-encoded word is a copy of the input and is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ CODE_W-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHECK_W-1:0] syndrome;

  assign data = i_code[DATA_W-1:0];

  rpf_secded_enc #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
  ) u_recode (
      .i_data(data),
      .o_code(recoded)
  );

  assign syndrome = recoded[CODE_W-1:DATA_W] ^ i_code[CODE_W-1:DATA_W];

  // CORRECTION
  logic [DATA_W-1:0] flip;

  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    assign flip[index] = (syndrome == COLUMNS[index][CHECK_W-1:0]);
  end

  logic check_bit_err;

  assign check_bit_err = $onehot(syndrome);

  assign o_data = data ^ flip;
  assign o_syndrome = syndrome;
  assign o_single_err = (|flip) | check_bit_err;
  assign o_double_err = (|syndrome) & ~o_single_err;

  // ASSERTIONS
  if (CHECK_W != rpf_secded_pkg::secded_check_bits(DATA_W)) begin : g_bad_code_w
    $error("rpf_secded_dec: CODE_W must be DATA_W + secded_check_bits(DATA_W)");
  end

  // An unknown code word passes, so a four-state simulator does not fail on X before reset.
  always_comb begin
    assert final ($isunknown(i_code) || !(o_single_err && o_double_err));
    assert final ($isunknown(i_code) || $onehot0(flip));
    assert final ($isunknown(i_code) || (syndrome != '0) == (o_single_err || o_double_err));
  end

endmodule
