# Layout of vy_l1t_top or of one of its units, from the synthesized netlist.
# DESIGN_NAME picks the top module; WORK_HOME holds the run and the netlist.

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= vy_l1t_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/synth/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)vy_l1t.sdc

# CORNERS
# Setup is closed at the slow corner and hold at the fast one. The flow
# repairs and reports both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# PINS
# Several units still have thousands of port bits (the menu takes 6,624 bits
# of settings alone), so pins may go on every track of four layers.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# A small margin on both sides, so the extracted figures of the final report
# stay at or above zero after routing.
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10

# The jet finder's input registers and the spy buffer's macro address pins
# sit right behind their ports, and with the minimum input delay of the SDC
# the routed hold slack there ends within a few picoseconds of zero. A larger
# repair margin keeps it positive. In the pair-mass engine the extracted
# wires took back the whole margin (-4.7 ps at the fast corner with 10 ps,
# 0.0 ps with 20 ps), so it is repaired to 30 ps. The record output took back
# the whole 10 ps in the same way (-3.7 ps) once the record format field came
# in, and the tower conditioner (-0.6 ps) once its arrays grew to 64 rows, so
# both are repaired to 20 ps. The candidate unit is repaired to 20 ps as well,
# because the routed hold slack of its row control delay line input ended at
# -6.5 ps with 10 ps. The aligner's ORBIT input path ended at -0.6 ps with
# 20 ps, so the aligner is repaired to 30 ps as well.
ifneq ($(filter vy_jet_finder vy_spy vy_jet_out vy_tower_cond vy_cluster,$(DESIGN_NAME)),)
  export HOLD_SLACK_MARGIN = 20
endif
ifneq ($(filter vy_pair_mass vy_aligner,$(DESIGN_NAME)),)
  export HOLD_SLACK_MARGIN = 30
endif
export TNS_END_PERCENT = 100

# HOOKS
# Reset pins and port delays change before clock tree synthesis, hold is
# repaired again after it, and the final report writes the per-corner summary.
export PRE_CTS_TCL = $(SYN_DIR)pre_cts.tcl
export POST_CTS_TCL = $(SYN_DIR)post_cts.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)layout_report.tcl
