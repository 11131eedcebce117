export PLATFORM = asap7
export DESIGN_NAME ?= amu_hn_top
export DESIGN_NICKNAME ?= amu_hn

# SOURCES
# The RTL list is read from rtl/amu_hn.f, so a new file needs no change here.
export AMU_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
export VERILOG_FILES ?= $(addprefix $(AMU_ROOT)/,$(filter %.sv %.v,$(shell cat $(AMU_ROOT)/rtl/amu_hn.f)))
export VERILOG_INCLUDE_DIRS = $(AMU_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(AMU_ROOT)/syn/hn_constraints.sdc

# Reduced sizes as name and value pairs, for example SF_SETS 32 REQ_TRACKERS 8
export VERILOG_TOP_PARAMS ?=

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Modules are kept apart and each is mapped by its own ABC run with the area
# script, as for the AMU. At full size this takes about 19 minutes.
export SYNTH_HIERARCHICAL ?= 1
export ABC_AREA = 1
# The platform adder map is left out, so that Yosys maps the adders itself.
export ADDER_MAP_FILE :=

# RAM MACROS
# The snoop filter banks are one-port RAM macros and the line buffer and the
# snoop queue are register files.
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeram7_256x256.lef \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
# Neither macro has a GDS in the platform.
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100
export PRE_IO_PLACEMENT_TCL = $(AMU_ROOT)/syn/io_pins.tcl
