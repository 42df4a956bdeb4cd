export PLATFORM = asap7

# UNIT
# Every unit of the three blocks is laid out from this file. PNR_UNIT names it
# (frontend, walker, axi, mul_array, topk, softmax and output of the engine,
# kvq_frontend, kvq_reader, kvq_buffer, kvq_quant and kvq_writer of the
# quantizer, topp_frontend, topp_reader, topp_buffer, topp_lanes, topp_hist
# and topp_select of the sampler) and SYNTH_NETLIST_FILES its netlist.
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NICKNAME = $(PNR_UNIT)
export DESIGN_NAME = shr_$(PNR_UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(abspath $(PNR_DIR)/../shr_attn.sdc)

# The constraints give a unit's ports the budgets between other units' flops.
export SHR_UNIT_PORTS = 1

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
ifneq ($(filter kvq_%,$(PNR_UNIT)),)
PNR_MACROS = fakeram7_64x256
else ifneq ($(filter topp_%,$(PNR_UNIT)),)
PNR_MACROS = fakeram7_256x256 fakeregfile_128x64
else
PNR_MACROS = fakeram7_256x256 fakeram7_128x64
endif
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The multiply array is spread out: at 50% (53% after repair) the first pass
# of the detailed router left some 41,000 metal-spacing violations on M2, and
# at 40% it routes clean. A reduced build keeps every port of the full unit on
# a smaller die, which has too few pin sites at every second track, so the
# pins of this unit may take every track.
ifeq ($(PNR_UNIT),mul_array)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The sampler's histogram holds sixteen register files, whose pins stand at
# every third M4 track on one long edge, beside the ends of the macro's own M4
# power rails. With the macro placer's arrangements the router left 1,700 to
# 1,900 violations at the pin edges of a few files, with halos of 2 and 5 um.
# The files are placed in four columns instead, each pin edge facing a wide
# channel of cells. On the core that 50% gives the histogram's current
# netlist the columns left about 880 violations at the pin edges of the first
# column, whose edge fell 3 nm from an M5 track. At 54% the core is the size
# on which the columns first routed clean, and with the two files of each
# pair abutting exactly, 2 violations are left (see the README's known
# issues).
ifeq ($(PNR_UNIT),topp_hist)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/topp_hist_macros.tcl
export CORE_UTILIZATION = 54
endif

# TIMING REPAIR
# Hold is repaired on estimated wires, and the extracted routes of the final
# timing come out a few picoseconds shorter at the fast corner.
export HOLD_SLACK_MARGIN = 20

# HOOKS
export PRE_CTS_TCL = $(PNR_DIR)/reset_tree.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/unit_report.tcl
