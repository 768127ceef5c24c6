[tasks]
n3
n4
n5

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
n3: read_slang -D FORMAL --top rpf_rr_arb_formal -G N=3 rpf_pick_first.sv rpf_rr_arb.sv rr_arb_formal.sv
n4: read_slang -D FORMAL --top rpf_rr_arb_formal -G N=4 rpf_pick_first.sv rpf_rr_arb.sv rr_arb_formal.sv
n5: read_slang -D FORMAL --top rpf_rr_arb_formal -G N=5 rpf_pick_first.sv rpf_rr_arb.sv rr_arb_formal.sv
prep -top rpf_rr_arb_formal

[files]
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/common/rpf_rr_arb.sv
rr_arb_formal.sv
