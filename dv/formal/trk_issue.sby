[tasks]
n4
n5
n8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
n4: read_slang -D FORMAL --top rpf_trk_issue_formal -G N=4 rpf_trk_issue.sv trk_issue_formal.sv
n5: read_slang -D FORMAL --top rpf_trk_issue_formal -G N=5 rpf_trk_issue.sv trk_issue_formal.sv
n8: read_slang -D FORMAL --top rpf_trk_issue_formal -G N=8 rpf_trk_issue.sv trk_issue_formal.sv
prep -top rpf_trk_issue_formal

[files]
../../build/formal/rtl/trk/rpf_trk_issue.sv
trk_issue_formal.sv
