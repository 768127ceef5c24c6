[tasks]
data64
data31

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
data64: read_slang -D FORMAL --top rpf_secded_formal -G DATA_W=64 rpf_secded_pkg.sv rpf_secded_enc.sv rpf_secded_dec.sv secded_formal.sv
data31: read_slang -D FORMAL --top rpf_secded_formal -G DATA_W=31 rpf_secded_pkg.sv rpf_secded_enc.sv rpf_secded_dec.sv secded_formal.sv
prep -top rpf_secded_formal

[files]
../../build/formal/rtl/common/rpf_secded_pkg.sv
../../build/formal/rtl/common/rpf_secded_enc.sv
../../build/formal/rtl/common/rpf_secded_dec.sv
secded_formal.sv
