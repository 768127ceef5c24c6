# Layout of one unit on ASAP7, given by PNR_UNIT with its netlist and constraints

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# CORNERS
# Setup is signed off at the slow corner and hold at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Register file macros behind the RAM wrapper. They have no layout of their own in the kit.
# The halo is wider than the 2 um usual on this kit, because every pin of the macro sits on one
# edge. With 2 um the macro placer packed the line buffer's eight macros so that 212 pins faced a
# 2 um channel, and the router left hundreds of shorts there.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 6 6
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 5
export PLACE_DENSITY ?= 0.60

# HOLD
# The directory slice's 19 macros sit deep in its clock tree. Hold repaired to zero before
# routing came out 30 ps short at WC and 0.5 ps at BC after it, so that unit repairs with a margin.
ifeq ($(PNR_UNIT),rpf_dir_slice)
export HOLD_SLACK_MARGIN = 40
endif

# The line buffer and the fabric port repaired to zero came out of routing 0.8 and 1.9 ps above
# hold at BC, which leaves nothing for another seed or utilization. With 20 ps the line buffer's
# hold repair reached the flow's buffer limit and stopped 23 ps short, so it asks for less.
ifeq ($(PNR_UNIT),rpf_line_buffer)
export HOLD_SLACK_MARGIN = 8
endif
ifeq ($(PNR_UNIT),rpf_fabric_port)
export HOLD_SLACK_MARGIN = 20
endif

# The RAS unit repaired to zero came out of routing 1.2 ps short of hold at BC, on inputs of
# i_inj straight into their registers.
ifeq ($(PNR_UNIT),rpf_ras)
export HOLD_SLACK_MARGIN = 10
endif

# The crossbar repaired to zero came out of routing 4.8 ps short of hold at BC, with its ports
# timed from its own tree. With 10 ps, on the RTL that registers its ingress queue heads, it came
# out 2.1 ps short at BC from i_sreq into its ingress FIFOs (u_pin_fifo).
ifeq ($(PNR_UNIT),rpf_slice_xbar)
export HOLD_SLACK_MARGIN = 20
endif
