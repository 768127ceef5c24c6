// Hsiao SECDED encoder
module rpf_secded_enc #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned CODE_W = DATA_W + rpf_secded_pkg::secded_check_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  // Code word layout: o_code[DATA_W-1:0] is the data, o_code[CODE_W-1:DATA_W] the check bits.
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

  // PARITY ROWS
  logic [CHECK_W-1:0] check;

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    logic [DATA_W-1:0] row_mask;
    for (genvar index = 0; index < DATA_W; index++) begin : g_mask
      assign row_mask[index] = COLUMNS[index][row];
    end
    assign check[row] = ^(i_data & row_mask);
  end

  assign o_code = {check, i_data};

  // ASSERTIONS
  if (CHECK_W != rpf_secded_pkg::secded_check_bits(DATA_W)) begin : g_bad_code_w
    $error("rpf_secded_enc: CODE_W must be DATA_W + secded_check_bits(DATA_W)");
  end

endmodule
