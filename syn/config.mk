export PLATFORM = asap7
export DESIGN_NAME ?= amu_top
export DESIGN_NICKNAME ?= amu

# SOURCES
# The RTL list is read from rtl/amu.f, so a new file needs no change here.
export AMU_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
export VERILOG_FILES ?= $(addprefix $(AMU_ROOT)/,$(filter %.sv %.v,$(shell cat $(AMU_ROOT)/rtl/amu.f))) \
  $(AMU_ROOT)/syn/amu_always_on.sv $(AMU_ROOT)/syn/amu_datapath.sv
export VERILOG_INCLUDE_DIRS = $(AMU_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(AMU_ROOT)/syn/constraints.sdc

# make pnr names the unit in DESIGN_NAME and passes its reduced sizes here,
# as name and value pairs.
export VERILOG_TOP_PARAMS ?=

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Each module is mapped by its own ABC run with the area script. The flow's
# mapping ABC runs whatever -noabc says, and on the flat design, or with the
# speed script, its choice computation takes over 20 minutes on the line
# directory's tag compares and slot decoders. The units laid out at reduced
# sizes, and the gate-level netlist, are synthesized flat. For the whole top
# level that takes about 4 minutes and gives 14 % fewer cells.
export SYNTH_HIERARCHICAL ?= 1
export ABC_AREA = 1
# The platform adder map is left out, so that Yosys maps the adders itself.
export ADDER_MAP_FILE :=

# RAM MACROS
# The line store and the table RAMs are built from this register file.
export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
# The macro has no GDS in the platform.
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
# A unit laid out on its own has up to 3,300 ports on a core sized for its
# cells, so pins may sit on neighbouring tracks.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export TNS_END_PERCENT = 100

# HOLD REPAIR
# Hold is repaired after clock tree synthesis from estimated wires. On the
# routed coherent requester a macro read address driven straight from a
# pointer flop then missed hold by 2.3 ps at the fast corner, so the repair
# keeps 20 ps in hand.
export HOLD_SLACK_MARGIN = 20

# PIN PLACEMENT
export PRE_IO_PLACEMENT_TCL = $(AMU_ROOT)/syn/io_pins.tcl
