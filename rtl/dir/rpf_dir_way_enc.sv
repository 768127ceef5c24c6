// Check bits of one directory way, the tag codeword written twice
module rpf_dir_way_enc
  import rpf_pkg::*;
  import rpf_dir_pkg::*;
(
    input  dir_entry_t i_entry,
    output way_code_t  o_code
);

  logic [STATE_CODE_W-1:0] state_code;
  logic [  TAG_CODE_W-1:0] tag_code;

  rpf_secded_enc #(
      .DATA_W(STATE_DATA_W),
      .CODE_W(STATE_CODE_W)
  ) u_state_enc (
      .i_data(i_entry.gstates),
      .o_code(state_code)
  );

  rpf_secded_enc #(
      .DATA_W(TAG_DATA_W),
      .CODE_W(TAG_CODE_W)
  ) u_tag_enc (
      .i_data({i_entry.valid, i_entry.tag}),
      .o_code(tag_code)
  );

  assign o_code = {tag_code, tag_code, state_code};

endmodule
