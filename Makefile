SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

RTL_DIR ?= rtl
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

# The goals named on one command line run one after another even under -j, so
# the proofs never share the machine with builds or tests. Each step sizes its
# own parallel runs from JOBS in a sub-make.
ifeq ($(MAKELEVEL),0)
.NOTPARALLEL:
endif

# Feature builds covered by lint, elab and test. Each is FP_EN,SYNC_EN.
FEATURE_BUILDS ?= 1,1 1,0 0,1 0,0

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_LIST := $(BUILD_DIR)/rtl.f
HN_RTL_LIST := $(BUILD_DIR)/hn_rtl.f
SYS_RTL_LIST := $(BUILD_DIR)/sys_rtl.f

# Home node builds covered by lint, elab and test. The small build forces
# back-invalidations, Retries and full pools.
HN_BUILDS ?= default small
HN_PARAMS_default :=
HN_PARAMS_small := -GSF_SETS=16 -GSF_WAYS=2 -GSF_BANKS=2 -GREQ_TRACKERS=8 -GWB_TRACKERS=4 \
  -GBI_TRACKERS=2 -GWRITE_SLOTS=4 -GRESERVE_SLOTS=4

# Every test binary counts line, branch and cover-point hits, so make coverage
# reads what make test leaves and builds nothing of its own. COVERAGE=0 drops
# the counters, as the mutant runs do.
COVERAGE ?= 1
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/scope.vlt)
# The C++ files are compiled in two groups, because a compile per file took
# about 1.6 times the processor time.
SIM_FLAGS := --main --exe --timing --assert -Wno-fatal -x-assign unique -x-initial unique \
  -O2 --output-groups 2 $(COV_FLAGS)

# Verilator always hands its own make a job count, which would leave the
# jobserver, so each build is verilated first and then compiled by a make of
# ours. Builds run side by side, and all their compiles share JOBS slots.
# Arguments: the output folder, the top module and the verilator options.
define verilate
$(VERILATOR) $(SIM_FLAGS) --top-module $(2) $(3) -Mdir $(1) > $(1).log 2>&1 || \
  { tail -40 $(1).log; exit 1; }
$(MAKE) --no-print-directory -C $(1) -f V$(2).mk >> $(1).log 2>&1 || { tail -40 $(1).log; exit 1; }
endef

.PHONY: all lint hn-lint elab test hn-test sys-test test-one sim unit coverage model formal mutants synth synth-sync pnr
.PHONY: pnr-unit hn-synth
.PHONY: pnr-report gls-synth gls gls-rtl clean
all: lint test elab

# The file list is rewritten so that a mutant's copy of rtl/ can stand in.
$(RTL_LIST): rtl/amu.f FORCE
	@mkdir -p $(BUILD_DIR)
	@sed -e 's#^+incdir+rtl#+incdir+$(RTL_DIR)#' -e 's#^rtl/#$(RTL_DIR)/#' rtl/amu.f > $@.tmp
	@cmp -s $@.tmp $@ || mv $@.tmp $@
	@rm -f $@.tmp
FORCE:

# Both blocks for the system test, each shared file once.
$(SYS_RTL_LIST): $(RTL_LIST) $(HN_RTL_LIST)
	@cat $(RTL_LIST) $(HN_RTL_LIST) | awk '!seen[$$0]++' > $@.tmp
	@cmp -s $@.tmp $@ || mv $@.tmp $@
	@rm -f $@.tmp

# The home node's own file list, rewritten the same way.
$(HN_RTL_LIST): rtl/amu_hn.f FORCE
	@mkdir -p $(BUILD_DIR)
	@sed -e 's#^+incdir+rtl#+incdir+$(RTL_DIR)#' -e 's#^rtl/#$(RTL_DIR)/#' rtl/amu_hn.f > $@.tmp
	@cmp -s $@.tmp $@ || mv $@.tmp $@
	@rm -f $@.tmp

# A change of build flags, or of the coverage scope, rebuilds every binary.
$(BUILD_DIR)/flags: FORCE
	@mkdir -p $(BUILD_DIR)
	@{ echo "$(SIM_FLAGS)"; cat $(filter %.vlt,$(COV_FLAGS)) /dev/null; } > $@.tmp
	@cmp -s $@.tmp $@ || mv $@.tmp $@
	@rm -f $@.tmp

# LINT
lint: $(RTL_LIST)
	@for b in $(FEATURE_BUILDS); do \
	  fp=$${b%,*}; sy=$${b#*,}; \
	  echo "lint: verilator FP_EN=$$fp SYNC_EN=$$sy"; \
	  $(VERILATOR) --lint-only -Wall lint/waivers.vlt -f $(RTL_LIST) --top-module amu_top \
	    -GFP_EN=$$fp -GSYNC_EN=$$sy; \
	  echo "lint: slang FP_EN=$$fp SYNC_EN=$$sy"; \
	  $(SLANG) -q -j $(JOBS) -f $(RTL_LIST) --top amu_top -G FP_EN=$$fp -G SYNC_EN=$$sy; \
	done
	@$(MAKE) --no-print-directory hn-lint

hn-lint: $(HN_RTL_LIST)
	@$(foreach b,$(HN_BUILDS), \
	  echo "lint: verilator home node $(b)"; \
	  $(VERILATOR) --lint-only -Wall lint/hn_waivers.vlt -f $(HN_RTL_LIST) --top-module amu_hn_top \
	    $(HN_PARAMS_$(b)); \
	  echo "lint: slang home node $(b)"; \
	  $(SLANG) -q -j $(JOBS) -f $(HN_RTL_LIST) --top amu_hn_top $(subst -G,-G ,$(HN_PARAMS_$(b)));)

# ELAB
elab: $(RTL_LIST) $(HN_RTL_LIST)
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(FEATURE_BUILDS); do \
	  fp=$${b%,*}; sy=$${b#*,}; \
	  echo "elab: yosys FP_EN=$$fp SYNC_EN=$$sy"; \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/yosys_$$fp$$sy.log \
	    -p "read_verilog -sv syn/macros_blackbox.v" \
	    -p "read_slang -DSYNTHESIS -f $(RTL_LIST) --top amu_top -G FP_EN=$$fp -G SYNC_EN=$$sy" \
	    -p "hierarchy -check -top amu_top" \
	    -p "proc" \
	    -p "flatten" \
	    -p "opt_clean" \
	    -p "check -assert" \
	    -p "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done
	@$(foreach b,$(HN_BUILDS), \
	  echo "elab: yosys home node $(b)"; \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/yosys_hn_$(b).log \
	    -p "read_verilog -sv syn/macros_blackbox.v" \
	    -p "read_slang -DSYNTHESIS -f $(HN_RTL_LIST) --top amu_hn_top $(subst -G,-G ,$(HN_PARAMS_$(b)))" \
	    -p "hierarchy -check -top amu_hn_top" \
	    -p "proc" \
	    -p "flatten" \
	    -p "opt_clean" \
	    -p "check -assert" \
	    -p "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr";)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# SIMULATION BUILDS
# One testbench binary per build named in dv/tests.list. The default build
# takes the top-level parameter defaults, the others override them.
SMALL_SIZES := -GLINES=16 -GENTRIES=16 -GFETCH_SLOTS=4 -GWB_IDS=4 -GEVICT_LOW_WATER=4 -GBARRIERS=16 \
  -GMONITOR_KEYS=4
BUILD_PARAMS_default :=
BUILD_PARAMS_small := $(SMALL_SIZES)
BUILD_PARAMS_nofp := -GFP_EN=0
BUILD_PARAMS_nosync := -GSYNC_EN=0
BUILD_PARAMS_base := -GFP_EN=0 -GSYNC_EN=0
SIM_BUILDS := $(sort $(shell awk '!/^[[:space:]]*(#|$$)/ { print $$2 }' dv/tests.list))
SIM_BINS := $(foreach b,$(SIM_BUILDS),$(BUILD_DIR)/sim_$(b)/Vamu_tb)
SIM_DEPS := $(RTL_LIST) $(filter-out $(RTL_DIR)/amu_hn_%,$(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh)) \
  $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/tb.f $(BUILD_DIR)/flags

# The home node's benches carry no coverage counters yet. Its top-level bench
# compiles a file per module through ccache where the machine has it, so a
# mutant's build recompiles only the modules that its fault changes.
HN_SIM_FLAGS := $(filter-out --coverage-line --coverage-user $(filter %.vlt,$(COV_FLAGS)),$(SIM_FLAGS))
HN_CACHED_FLAGS := $(filter-out --output-groups 2,$(HN_SIM_FLAGS))
OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
HN_SIM_BUILDS := $(sort $(shell awk '!/^[[:space:]]*(#|$$)/ { print $$2 }' dv/hn_tests.list 2>/dev/null))
HN_SIM_BINS := $(foreach b,$(HN_SIM_BUILDS),$(BUILD_DIR)/hn_sim_$(b)/Vamu_hn_tb)
HN_SIM_DEPS := $(HN_RTL_LIST) $(wildcard $(RTL_DIR)/amu_hn_*.sv $(RTL_DIR)/amu_ram_*.sv $(RTL_DIR)/*.svh) \
  $(wildcard dv/hn_tb/*.sv dv/hn_tb/*.svh) dv/hn_tb.f
# The system test joins both blocks. Its evict build gives the AMU 16 lines, so
# its evictor runs against the home node.
SYS_PARAMS_default :=
SYS_PARAMS_evict := -GAMU_LINES=16 -GAMU_EVICT_LOW_WATER=6
SYS_SIM_BUILDS := $(sort $(shell awk '!/^[[:space:]]*(#|$$)/ { print $$2 }' dv/sys_tests.list 2>/dev/null))
SYS_SIM_BINS := $(foreach b,$(SYS_SIM_BUILDS),$(BUILD_DIR)/sys_sim_$(b)/Vamu_sys_tb)
SYS_SIM_DEPS := $(SYS_RTL_LIST) $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh dv/sys_tb/*.sv dv/sys_tb/*.svh) dv/sys_tb.f

HN_UNIT_BINS := $(BUILD_DIR)/hn_sf_unit/Vamu_hn_sf_tb $(BUILD_DIR)/hn_periph_unit/Vamu_hn_periph_tb \
  $(BUILD_DIR)/hn_tracker_unit/Vamu_hn_tracker_tb

UNIT_BINS := $(BUILD_DIR)/exec_unit/Vamu_exec_tb $(BUILD_DIR)/exec_unit_macro/Vamu_exec_tb \
  $(BUILD_DIR)/fp_add_unit/Vamu_fp_add_tb

sim:
	@$(MAKE) --no-print-directory -j $(JOBS) $(SIM_BINS)

$(BUILD_DIR)/sim_%/Vamu_tb: $(SIM_DEPS)
	$(call verilate,$(BUILD_DIR)/sim_$*,amu_tb,-I$(RTL_DIR) -Idv/tb -f $(RTL_LIST) -f dv/tb.f $(BUILD_PARAMS_$*))

# Home node builds, verilated with the same flags less coverage.
define hn_verilate
$(VERILATOR) $(HN_SIM_FLAGS) --top-module $(2) $(3) -Mdir $(1) > $(1).log 2>&1 || \
  { tail -40 $(1).log; exit 1; }
$(MAKE) --no-print-directory -C $(1) -f V$(2).mk >> $(1).log 2>&1 || { tail -40 $(1).log; exit 1; }
endef

define hn_verilate_cached
$(VERILATOR) $(HN_CACHED_FLAGS) --top-module $(2) $(3) -Mdir $(1) > $(1).log 2>&1 || \
  { tail -40 $(1).log; exit 1; }
$(MAKE) --no-print-directory -C $(1) -f V$(2).mk OBJCACHE=$(OBJCACHE) >> $(1).log 2>&1 || \
  { tail -40 $(1).log; exit 1; }
endef

$(BUILD_DIR)/hn_sim_%/Vamu_hn_tb: $(HN_SIM_DEPS)
	$(call hn_verilate_cached,$(BUILD_DIR)/hn_sim_$*,amu_hn_tb,-I$(RTL_DIR) -Idv/hn_tb -f $(HN_RTL_LIST) -f dv/hn_tb.f \
	  $(HN_PARAMS_$*))

$(BUILD_DIR)/hn_sf_unit/Vamu_hn_sf_tb: $(HN_RTL_LIST) $(HN_SIM_DEPS) $(wildcard dv/unit/hn_sf/*.sv) dv/unit/hn_sf/tb.f
	$(call hn_verilate,$(BUILD_DIR)/hn_sf_unit,amu_hn_sf_tb,-I$(RTL_DIR) -f $(HN_RTL_LIST) -f dv/unit/hn_sf/tb.f)

$(BUILD_DIR)/sys_sim_%/Vamu_sys_tb: $(SYS_SIM_DEPS)
	$(call hn_verilate,$(BUILD_DIR)/sys_sim_$*,amu_sys_tb,-I$(RTL_DIR) -Idv/sys_tb -f $(SYS_RTL_LIST) -f dv/sys_tb.f \
	  $(SYS_PARAMS_$*))

# The tracker bench brings its own model of amu_hn_flow, so it takes its own
# file list, rewritten like the others.
$(BUILD_DIR)/hn_tracker_unit/Vamu_hn_tracker_tb: $(HN_SIM_DEPS) $(wildcard dv/unit/hn_tracker/*.sv) dv/unit/hn_tracker/tb.f
	@mkdir -p $(BUILD_DIR)
	@sed -e 's#^+incdir+rtl#+incdir+$(RTL_DIR)#' -e 's#^rtl/#$(RTL_DIR)/#' dv/unit/hn_tracker/tb.f \
	  > $(BUILD_DIR)/hn_tracker_unit.f
	$(call hn_verilate,$(BUILD_DIR)/hn_tracker_unit,amu_hn_tracker_tb,-I$(RTL_DIR) -f $(BUILD_DIR)/hn_tracker_unit.f)

# The ports, registers, line buffer and memory units on one bench.
$(BUILD_DIR)/hn_periph_unit/Vamu_hn_periph_tb: $(HN_SIM_DEPS) $(wildcard dv/unit/hn_periph/*.sv dv/unit/hn_periph/*.svh) \
  dv/unit/hn_periph/tb.f
	$(call hn_verilate,$(BUILD_DIR)/hn_periph_unit,amu_hn_periph_tb,--timescale 1ns/100ps -I$(RTL_DIR) \
	  -f $(HN_RTL_LIST) -f dv/unit/hn_periph/tb.f)

$(BUILD_DIR)/exec_unit/Vamu_exec_tb: $(RTL_LIST) $(BUILD_DIR)/flags $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh dv/unit/exec/*.sv) dv/unit/exec/tb.f dv/tb/amu_tb_fp.svh
	$(call verilate,$(BUILD_DIR)/exec_unit,amu_exec_tb,-I$(RTL_DIR) -f $(RTL_LIST) -f dv/unit/exec/tb.f)

# The same bench on the RAM macro tiles and their simulation model.
$(BUILD_DIR)/exec_unit_macro/Vamu_exec_tb: $(RTL_LIST) $(BUILD_DIR)/flags $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh dv/unit/exec/*.sv) dv/unit/exec/tb.f syn/models/fakeregfile_128x64.v \
  dv/tb/amu_tb_fp.svh
	$(call verilate,$(BUILD_DIR)/exec_unit_macro,amu_exec_tb,-DSYNTHESIS -I$(RTL_DIR) \
	  syn/models/fakeregfile_128x64.v -f $(RTL_LIST) -f dv/unit/exec/tb.f)

# The FP adder against the FADD vector files.
FP_VECTORS := $(CURDIR)/dv/tests/cases
$(BUILD_DIR)/fp_add_unit/Vamu_fp_add_tb: $(RTL_LIST) $(BUILD_DIR)/flags $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*.svh dv/unit/fp_add/*.sv) dv/unit/fp_add/tb.f dv/tb/amu_tb_fp.svh
	$(call verilate,$(BUILD_DIR)/fp_add_unit,amu_fp_add_tb,-I$(RTL_DIR) -f $(RTL_LIST) -f dv/unit/fp_add/tb.f \
	  '-DAMU_FP_VECTORS="$(FP_VECTORS)"')

unit:
	@$(MAKE) --no-print-directory -j $(JOBS) $(UNIT_BINS)

# TEST
# Runs every line of dv/tests.list and the unit benches. Tests named in
# dv/known_issues.list may fail without failing the target.
test:
	@$(MAKE) --no-print-directory -j $(JOBS) $(SIM_BINS) $(UNIT_BINS) $(HN_SIM_BINS) $(HN_UNIT_BINS) $(SYS_SIM_BINS)
	@status=0; \
	scripts/run_tests.sh $(BUILD_DIR) $(JOBS) || status=1; \
	TEST_SET=hn scripts/run_tests.sh $(BUILD_DIR) $(JOBS) || status=1; \
	TEST_SET=sys scripts/run_tests.sh $(BUILD_DIR) $(JOBS) || status=1; \
	exit $$status

sys-test:
	@$(MAKE) --no-print-directory -j $(JOBS) $(SYS_SIM_BINS)
	@TEST_SET=sys scripts/run_tests.sh $(BUILD_DIR) $(JOBS)

hn-test:
	@$(MAKE) --no-print-directory -j $(JOBS) $(HN_SIM_BINS) $(HN_UNIT_BINS)
	@TEST_SET=hn scripts/run_tests.sh $(BUILD_DIR) $(JOBS)

# COVERAGE
# Merges the data of every run of make test, then reports line and branch
# figures per unit over rtl/ and fails on any cover point that was not hit.
coverage: test
	@scripts/coverage.sh $(BUILD_DIR)

# One test against the build in BUILD_DIR, for the mutant runs. Only the
# build of the test's first line in dv/tests.list is made.
TEST_BUILD = $(shell awk '$$1 == "$(TEST)" { print $$2; exit }' dv/tests.list)
HN_TEST_BUILD = $(shell awk '$$1 == "$(TEST)" { print $$2; exit }' dv/hn_tests.list 2>/dev/null)
test-one: $(RTL_LIST) $(HN_RTL_LIST)
	@if [ "$(TEST)" = hn_sf_unit ] || [ "$(TEST)" = hn_periph_unit ] || [ "$(TEST)" = hn_tracker_unit ]; then \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/$(TEST)/V$(subst _unit,,amu_$(TEST))_tb \
	    RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR); \
	elif [ -n "$(HN_TEST_BUILD)" ]; then \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/hn_sim_$(HN_TEST_BUILD)/Vamu_hn_tb \
	    RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR); \
	elif [ "$(TEST)" = exec_unit ] || [ "$(TEST)" = exec_unit_macro ]; then \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/$(TEST)/Vamu_exec_tb RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR); \
	elif [ "$(TEST)" = fp_add_unit ]; then \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/fp_add_unit/Vamu_fp_add_tb \
	    RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR); \
	else \
	  $(MAKE) --no-print-directory $(BUILD_DIR)/sim_$(TEST_BUILD)/Vamu_tb \
	    RTL_DIR=$(RTL_DIR) BUILD_DIR=$(BUILD_DIR); \
	fi
	@if [ "$(TEST)" = hn_sf_unit ] || [ "$(TEST)" = hn_periph_unit ] || [ "$(TEST)" = hn_tracker_unit ] || \
	  [ -n "$(HN_TEST_BUILD)" ]; then \
	  TEST_SET=hn scripts/run_tests.sh $(BUILD_DIR) 1 $(TEST); \
	else \
	  scripts/run_tests.sh $(BUILD_DIR) 1 $(TEST); \
	fi

# FORMAL
# Every task of formal/amu.sby is a sby run of its own with one process at a
# time, JOBS runs at once and the longest first. A task's time-out then counts
# from its own start and not from its wait for a free core. A task that fails,
# times out or stays undecided fails the target.
SBY ?= sby
FORMAL_TASKS ?= snoop_held order reach_ownership snoop_fill reach_order ownership reach_snoop \
  reach_responses responses
FORMAL_RUNS := $(foreach task,$(FORMAL_TASKS),$(BUILD_DIR)/formal/$(task).run)

formal: $(RTL_LIST)
	@mkdir -p $(BUILD_DIR)/formal
	@start=$$(date +%s); rc=0; \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_RUNS) || rc=$$?; \
	for task in $(FORMAL_TASKS); do \
	  grep -hE "DONE|summary: (Elapsed clock|engine_0 .*(returned|reached))|ERROR" \
	    $(BUILD_DIR)/formal/amu_$$task/logfile.txt 2>/dev/null || echo "formal: $$task left no log"; \
	done; \
	echo "formal: $$(( $$(date +%s) - start )) s wall, $(JOBS) tasks at once, make exit $$rc"; \
	exit $$rc

# The jobserver of the make above is hidden from sby, which would otherwise
# take a slot from it for every process of a task.
$(BUILD_DIR)/formal/%.run: FORCE
	@MAKEFLAGS= $(SBY) -f -j 1 -d $(BUILD_DIR)/formal/amu_$* formal/amu.sby $* \
	  > $(BUILD_DIR)/formal/$*.log 2>&1

# PROTOCOL MODELS (outside CI)
# A model that runs past five minutes fails.
MODELS ?= amu_protocol amu_pipeline amu_hn_protocol amu_hn_pipeline

model:
	@mkdir -p $(BUILD_DIR)/model
	@for m in $(MODELS); do \
	  echo "model: $$m"; \
	  rumur --pack-state off --threads 4 --output $(BUILD_DIR)/model/$$m.c model/$$m.m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$m $(BUILD_DIR)/model/$$m.c -lpthread || exit 1; \
	  start=$$(date +%s); rc=0; \
	  timeout 300 $(BUILD_DIR)/model/$$m > $(BUILD_DIR)/model/$$m.log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 124 ]; then echo "model: $$m stopped at the 300 s limit"; exit 1; fi; \
	  if [ $$rc -ne 0 ]; then tail -30 $(BUILD_DIR)/model/$$m.log; \
	    echo "model: $$m failed after $$seconds s"; exit 1; fi; \
	  grep -q "No error found" $(BUILD_DIR)/model/$$m.log || \
	    { echo "model: $$m gave no result"; exit 1; }; \
	  echo "model: $$m $$(grep -E '^[[:space:]]*[0-9]+ states, ' $(BUILD_DIR)/model/$$m.log | tail -1 | \
	    sed 's/^[[:space:]]*//; s/\.$$//'), no error, $$seconds s wall clock"; \
	done

# SYNTHESIS AND LAYOUT (outside CI)
# make synth takes the default sizes. At the reduced sizes below the whole top
# level is far over what the flow lays out in one piece, so make pnr lays out
# each unit on its own, with the same config and SDC and its share of the
# sizes, in a work area of its own. Two blocks in syn/, for layout only,
# group units: one holds the always-on units, and the datapath block holds the
# execute unit and the line store. In the datapath block the macros' write
# address, enable and mask come from the E5 flops on the same clock tree, as in
# the top level, and not from ports whose minimum delay ignores the tree.
PNR_SIZES := FP_EN 1 SYNC_EN 1 LINES 8 ENTRIES 8 FETCH_SLOTS 2 WB_IDS 2 EVICT_LOW_WATER 4 \
  FILL_BUFS 2 BARRIERS 2 MONITOR_KEYS 2
PNR_UNITS := datapath always_on ingress req_table sync line_dir coh_req
PNR_PARAMS_datapath := LINES 8 FP_EN 1 SYNC_EN 1
PNR_PARAMS_always_on := FP_EN 1 SYNC_EN 1 FILL_BUFS 2
PNR_PARAMS_ingress := FP_EN 1 SYNC_EN 1 BARRIERS 2
PNR_PARAMS_req_table := ENTRIES 8
PNR_PARAMS_sync := LINES 8 ENTRIES 8 BARRIERS 2 MONITOR_KEYS 2
PNR_PARAMS_line_dir := LINES 8 EVICT_LOW_WATER 4 FP_EN 1
PNR_PARAMS_coh_req := LINES 8 FETCH_SLOTS 2 WB_IDS 2 FILL_BUFS 2
# The eight register-file macros only tile in a larger core. The line store
# alone needed 25 %, a 95 um core. At 30 % the datapath block gets about 108 um.
PNR_UTILIZATION_datapath := 30
# Units with inputs from the chip ports, whose hold repair at the ideal clock
# edge needs more buffers than the flow allows (syn/cts_repair.tcl).
PNR_CTS_REPAIR := coh_req always_on
PNR_WORK := $(CURDIR)/$(BUILD_DIR)/pnr
FLOW_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
SYNTH_FLOW = $(FLOW_MAKE) WORK_HOME=$(CURDIR)/$(BUILD_DIR)/flow
UNIT_FLOW = $(FLOW_MAKE) WORK_HOME=$(PNR_WORK)/$(UNIT) DESIGN_NAME=amu_$(UNIT) \
  VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(UNIT))" SYNTH_HIERARCHICAL=0 \
  $(addprefix CORE_UTILIZATION=,$(PNR_UTILIZATION_$(UNIT))) \
  $(if $(filter $(UNIT),$(PNR_CTS_REPAIR)),SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL=$(CURDIR)/syn/cts_repair.tcl)

synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta_synth.tcl

# The home node at full size, from its own config and SDC.
HN_SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/hn_config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/hn_flow

hn-synth:
	$(HN_SYNTH_FLOW) synth
	$(HN_SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/hn_sta_synth.tcl

# The sync engine alone at full size, from the same config and SDC, for its area.
synth-sync:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD_DIR)/flow_sync DESIGN_NAME=amu_sync DESIGN_NICKNAME=amu_sync synth

# Every unit runs, and the target fails if any of them misses.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-unit:
	$(UNIT_FLOW)
	rm -f $(PNR_WORK)/$(UNIT)/reports/asap7/amu/base/amu_signoff.rpt
	$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta_final.tcl

pnr-report:
	@scripts/pnr_report.py $(foreach unit,$(PNR_UNITS),$(unit)=$(PNR_WORK)/$(unit)) | \
	  tee $(BUILD_DIR)/pnr_results.md

# GATE-LEVEL RUN (outside CI)
# The whole top level at the reduced sizes, synthesized only, runs in Icarus
# from unknown state. gls-rtl runs the same bench on the RTL in Verilator,
# because Icarus cannot read the RTL.
GLS_WORK := $(PNR_WORK)/top
GLS_NETLIST := $(GLS_WORK)/results/asap7/amu/base/1_2_yosys.v
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_PARAMS := $(shell echo $(PNR_SIZES) | awk '{ for (i = 1; i < NF; i += 2) printf "-G%s=%s ", $$i, $$(i + 1) }')

gls-synth:
	$(FLOW_MAKE) WORK_HOME=$(GLS_WORK) VERILOG_TOP_PARAMS="$(PNR_SIZES)" SYNTH_HIERARCHICAL=0 synth

gls: gls-synth dv/gls/amu_gls_tb.sv syn/models/fakeregfile_128x64.v
	@mkdir -p $(BUILD_DIR)/gls
	iverilog -g2012 -DAMU_GLS_NETLIST -s amu_gls_tb -o $(BUILD_DIR)/gls/amu_gls.vvp \
	  dv/gls/amu_gls_tb.sv syn/models/fakeregfile_128x64.v $(GLS_NETLIST) $(GLS_CELLS) \
	  2> $(BUILD_DIR)/gls/iverilog.log || { tail -20 $(BUILD_DIR)/gls/iverilog.log; exit 1; }
	vvp -n $(BUILD_DIR)/gls/amu_gls.vvp | tee $(BUILD_DIR)/gls/amu_gls.log
	@grep -q "^amu_gls_tb: PASS" $(BUILD_DIR)/gls/amu_gls.log

gls-rtl: $(RTL_LIST) dv/gls/amu_gls_tb.sv
	$(call verilate,$(BUILD_DIR)/gls_rtl,amu_gls_tb,-I$(RTL_DIR) -f $(RTL_LIST) dv/gls/amu_gls_tb.sv \
	  $(filter-out -GFP_EN=% -GSYNC_EN=%,$(GLS_PARAMS)))
	$(BUILD_DIR)/gls_rtl/Vamu_gls_tb +verilator+rand+reset+2 +verilator+seed+1 | tee $(BUILD_DIR)/gls_rtl/amu_gls.log
	@grep -q "^amu_gls_tb: PASS" $(BUILD_DIR)/gls_rtl/amu_gls.log

# MUTANTS
MUTANT_JOBS ?= $(JOBS)
mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants.sh

clean:
	rm -rf $(BUILD_DIR)
