[tasks]
depth3
depth4

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
depth3: read_slang -D FORMAL --top rpf_fifo_formal -G WIDTH=4 -G DEPTH=3 rpf_fifo.sv fifo_formal.sv
depth4: read_slang -D FORMAL --top rpf_fifo_formal -G WIDTH=4 -G DEPTH=4 rpf_fifo.sv fifo_formal.sv
prep -top rpf_fifo_formal

[files]
../../build/formal/rtl/common/rpf_fifo.sv
fifo_formal.sv
