// Directory slice sources in compile order, paths relative to this folder (read with -F)
rpf_dir_pkg.sv
rpf_plru.sv
rpf_dir_victim.sv
rpf_dir_arb.sv
rpf_dir_way_dec.sv
rpf_dir_way_enc.sv
rpf_dir_decide.sv
rpf_dir_view.sv
rpf_dir_write.sv
rpf_dir_ras.sv
rpf_dir_slice.sv
