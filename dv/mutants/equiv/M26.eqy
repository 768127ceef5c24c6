[gold]
read_slang --ignore-assertions --top rpf_recall_engine rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv rtl/common/rpf_fifo.sv rtl/rcl/rpf_rcl_pkg.sv rtl/rcl/rpf_rcl_lines.sv rtl/rcl/rpf_rcl_issue.sv rtl/rcl/rpf_rcl_slots.sv rtl/rcl/rpf_rcl_cam.sv rtl/rcl/rpf_recall_engine.sv
prep -flatten -top rpf_recall_engine
opt_clean -purge

[gate]
read_slang --ignore-assertions --top rpf_recall_engine build/mutants/M26/rtl/pkg/rpf_pkg.sv build/mutants/M26/rtl/pkg/rpf_core_pkg.sv build/mutants/M26/rtl/common/rpf_pick_first.sv build/mutants/M26/rtl/common/rpf_rr_arb.sv build/mutants/M26/rtl/common/rpf_fifo.sv build/mutants/M26/rtl/rcl/rpf_rcl_pkg.sv build/mutants/M26/rtl/rcl/rpf_rcl_lines.sv build/mutants/M26/rtl/rcl/rpf_rcl_issue.sv build/mutants/M26/rtl/rcl/rpf_rcl_slots.sv build/mutants/M26/rtl/rcl/rpf_rcl_cam.sv build/mutants/M26/rtl/rcl/rpf_recall_engine.sv
prep -flatten -top rpf_recall_engine
opt_clean -purge

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *_r

[strategy sat]
use sat
depth 2
