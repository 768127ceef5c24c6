// Decode and correction of one directory way: state codeword and both tag copies
module rpf_dir_way_dec
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  way_code_t        i_code,
    output dir_entry_t       o_entry,
    output logic             o_state_err,     // any error in the state codeword
    output logic             o_state_double,
    output logic             o_tag_err,       // any error in either tag copy
    output logic             o_fatal,         // both tag copies uncorrectable
    output syndrome_t        o_syndrome,      // both tag copies when fatal, copy 1 in the high byte
    output logic       [1:0] o_codeword       // 0 state, 1 tag copy 0, 2 tag copy 1
);

  // STATE CODEWORD
  gvec_t                     state_data;
  logic  [STATE_CHECK_W-1:0] state_syndrome;
  logic                      state_single;
  logic                      state_double;

  rpf_secded_dec #(
      .DATA_W(STATE_DATA_W),
      .CODE_W(STATE_CODE_W)
  ) u_state_dec (
      .i_code      (i_code[STATE_LSB+:STATE_CODE_W]),
      .o_data      (state_data),
      .o_syndrome  (state_syndrome),
      .o_single_err(state_single),
      .o_double_err(state_double)
  );

  // TAG COPIES
  logic [ TAG_DATA_W-1:0] tag_data    [2];
  logic [TAG_CHECK_W-1:0] tag_syndrome[2];
  logic [            1:0] tag_single;
  logic [            1:0] tag_double;

  for (genvar copy = 0; copy < 2; copy++) begin : g_tag
    rpf_secded_dec #(
        .DATA_W(TAG_DATA_W),
        .CODE_W(TAG_CODE_W)
    ) u_tag_dec (
        .i_code      (i_code[TAG0_LSB+copy*TAG_CODE_W+:TAG_CODE_W]),
        .o_data      (tag_data[copy]),
        .o_syndrome  (tag_syndrome[copy]),
        .o_single_err(tag_single[copy]),
        .o_double_err(tag_double[copy])
    );
  end

  // SELECTION
  // Copy 1 names the region only when copy 0 cannot be corrected.
  logic [TAG_DATA_W-1:0] tag_pick;

  assign tag_pick = tag_double[0] ? tag_data[1] : tag_data[0];

  assign o_entry = '{valid: tag_pick[VALID_BIT], tag: tag_pick[TAG_W-1:0], gstates: state_data};
  assign o_state_err = state_single || state_double;
  assign o_state_double = state_double;
  assign o_tag_err = (|tag_single) || (|tag_double);
  assign o_fatal = &tag_double;

  always_comb begin
    if (o_fatal) begin
      o_syndrome = {8'(tag_syndrome[1]), 8'(tag_syndrome[0])};
      o_codeword = 2'd1;
    end else if (o_state_err) begin
      o_syndrome = SYNDROME_W'(state_syndrome);
      o_codeword = 2'd0;
    end else if (tag_single[0] || tag_double[0]) begin
      o_syndrome = SYNDROME_W'(tag_syndrome[0]);
      o_codeword = 2'd1;
    end else begin
      o_syndrome = SYNDROME_W'(tag_syndrome[1]);
      o_codeword = 2'd2;
    end
  end

endmodule
