// Packs every port flit of the package from separate fields for the codec check
module tb_codec
  import rpf_pkg::*;
(
  // Every flit takes its fields from the low bits of the same random words
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [ 63:0] i_a,
  input  logic [ 63:0] i_b,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [ 63:0] i_c,
  input  logic [255:0] i_data,
  output sreq_t        o_sreq,
  output srsp_t        o_srsp,
  output ssnp_t        o_ssnp,
  output ssnp_rsp_t    o_ssnp_rsp,
  output freq_t        o_freq,
  output ftxrsp_t      o_ftxrsp,
  output fdat_t        o_fdat,
  output fsnp_t        o_fsnp,
  output frxrsp_t      o_frxrsp
);

  // Fields are cut from i_a, i_b and i_c in order, so the harness can predict them
  always_comb begin
    o_sreq             = '0;
    o_sreq.op          = sreq_op_e'(i_a[2:0]);
    o_sreq.txn         = i_a[10:3];
    o_sreq.addr        = i_b[47:0];
    o_sreq.aop         = atomic_op_e'(i_a[14:11]);
    o_sreq.asize       = atomic_size_e'(i_a[15]);
    o_sreq.stream      = i_a[19:16];
    o_sreq.fence_kind  = fence_kind_e'(i_a[20]);
    o_sreq.fence_scope = fence_scope_e'(i_a[21]);
    o_sreq.beat        = i_a[22];
    o_sreq.poison      = i_a[26:23];
    o_sreq.data        = i_data;

    o_srsp        = '0;
    o_srsp.op     = srsp_op_e'(i_a[2:0]);
    o_srsp.txn    = i_a[10:3];
    o_srsp.state  = gstate_e'(i_a[12:11]);
    o_srsp.beat   = i_a[13];
    o_srsp.last   = i_a[14];
    o_srsp.poison = i_a[18:15];
    o_srsp.data   = i_data;

    o_ssnp         = '0;
    o_ssnp.op      = ssnp_op_e'(i_a[1:0]);
    o_ssnp.id      = i_a[11:2];
    o_ssnp.granule = i_b[41:0];

    o_ssnp_rsp        = '0;
    o_ssnp_rsp.id     = i_a[9:0];
    o_ssnp_rsp.state  = gstate_e'(i_a[11:10]);
    o_ssnp_rsp.dirty  = i_a[12];
    o_ssnp_rsp.beat   = i_a[13];
    o_ssnp_rsp.poison = i_a[17:14];
    o_ssnp_rsp.data   = i_data;

    o_freq             = '0;
    o_freq.op          = freq_op_e'(i_a[2:0]);
    o_freq.txn         = i_a[10:3];
    o_freq.addr        = i_b[47:0];
    o_freq.allow_retry = i_a[11];
    o_freq.aop         = atomic_op_e'(i_a[15:12]);
    o_freq.asize       = atomic_size_e'(i_a[16]);
    o_freq.operand     = i_c;
    o_freq.compare     = i_data[63:0];
    o_freq.parity      = i_a[17];

    o_ftxrsp        = '0;
    o_ftxrsp.op     = ftxrsp_op_e'(i_a[0]);
    o_ftxrsp.txn    = i_a[8:1];
    o_ftxrsp.state  = gstate_e'(i_a[10:9]);
    o_ftxrsp.parity = i_a[11];

    o_fdat             = '0;
    o_fdat.op          = fdat_op_e'(i_a[1:0]);
    o_fdat.txn         = i_a[9:2];
    o_fdat.dbid        = i_a[17:10];
    o_fdat.state       = gstate_e'(i_a[19:18]);
    o_fdat.data_valid  = i_a[20];
    o_fdat.beat        = i_a[21];
    o_fdat.hdr_parity  = i_a[22];
    o_fdat.poison      = i_a[26:23];
    o_fdat.data        = i_data;
    o_fdat.data_parity = i_a[30:27];

    o_fsnp         = '0;
    o_fsnp.op      = fsnp_op_e'(i_a[1:0]);
    o_fsnp.txn     = i_a[9:2];
    o_fsnp.granule = i_b[41:0];
    o_fsnp.parity  = i_a[10];

    o_frxrsp               = '0;
    o_frxrsp.op            = frxrsp_op_e'(i_a[2:0]);
    o_frxrsp.txn           = i_a[10:3];
    o_frxrsp.dbid          = i_a[18:11];
    o_frxrsp.pcrd_type     = pcrd_type_e'(i_a[20:19]);
    o_frxrsp.result        = i_c;
    o_frxrsp.result_poison = i_a[21];
    o_frxrsp.parity        = i_a[22];
  end

endmodule
