# Synthesis and layout with the OpenROAD flow

BUILD      ?= build
SYN_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_CONFIG := $(SYN_DIR)/config.mk
SYN_WORK   := $(abspath $(BUILD))/syn
SYN_TOP    ?= bb_l1d
SYN_CORES  ?= 3
SYN_ENV     = $(SYN_WORK)/$(SYN_TOP).env
SYN_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
                WORK_HOME=$(SYN_WORK) SYN_TOP=$(SYN_TOP) NUM_CORES=$(SYN_CORES)
SYN_VARS   := SLOW_LIB_FILES FAST_LIB_FILES RESULTS_DIR REPORTS_DIR RCX_RULES
SYN_PROGRESS := ^(Running|Elapsed time)|ERROR

.PHONY: syn-env synth pnr

# Export the flow's own paths and Liberty lists for the timing script
syn-env:
	@mkdir -p $(SYN_WORK)
	@$(SYN_FLOW) $(addprefix print-,$(SYN_VARS)) \
	  | sed -n "s/^\([A-Z_]*\): \(.*\)/export \1='\2'/p" > $(SYN_ENV)
	@for var in $(SYN_VARS); do \
	  grep -q "^export $$var='..*'" $(SYN_ENV) || { echo "syn: flow variable $$var is empty"; exit 1; }; \
	done

# Synthesize, then time the netlist at both corners
synth: syn-env
	@echo "synth: $(SYN_TOP) with the OpenROAD flow, log in $(SYN_WORK)/$(SYN_TOP)_synth.log"
	@set -o pipefail; $(SYN_FLOW) synth 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_synth.log \
	  | { grep --line-buffered -E "$(SYN_PROGRESS)" || true; } \
	  || { echo "synth: flow failed"; exit 1; }
	@echo "synth: timing the netlist with OpenSTA"
	@set -o pipefail; source $(SYN_ENV) && \
	  TIMING_STAGE=synth TIMING_TOP=$(SYN_TOP) TIMING_NETLIST=$$RESULTS_DIR/1_2_yosys.v \
	  TIMING_SDC=$$RESULTS_DIR/1_synth.sdc TIMING_REPORT_DIR=$$REPORTS_DIR/timing \
	  sta -no_init -no_splash -exit $(SYN_DIR)/timing.tcl 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_synth_timing.log

# Place and route, then check routing and timing at both corners
pnr: syn-env
	@echo "pnr: $(SYN_TOP) from floorplan to route, log in $(SYN_WORK)/$(SYN_TOP)_pnr.log"
	@set -o pipefail; $(SYN_FLOW) route 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_pnr.log \
	  | { grep --line-buffered -E "$(SYN_PROGRESS)" || true; } \
	  || { echo "pnr: flow failed"; exit 1; }
	@echo "pnr: checking routing and timing"
	@set -o pipefail; source $(SYN_ENV) && \
	  TIMING_STAGE=route TIMING_ODB=$$RESULTS_DIR/5_route.odb TIMING_SDC=$$RESULTS_DIR/5_route.sdc \
	  TIMING_DRC_REPORT=$$REPORTS_DIR/5_route_drc.rpt TIMING_REPORT_DIR=$$REPORTS_DIR/timing \
	  openroad -no_init -no_splash -exit $(SYN_DIR)/timing.tcl 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_pnr_timing.log
