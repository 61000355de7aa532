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
SYN_VARS   := RESULTS_DIR REPORTS_DIR LOG_DIR
SYN_PROGRESS := ^(Running|Elapsed time)|ERROR
SYN_CHECK   = tclsh $(SYN_DIR)/check_reports.tcl

# Netlist for make gates, by default the one from make synth
GATES_NETLIST ?=

.PHONY: syn-env synth pnr gates

# Export the flow's own folders for the report reader
syn-env:
	@mkdir -p $(SYN_WORK)
	@$(SYN_FLOW) $(addprefix print-,$(SYN_VARS)) \
	  | sed -n "s/^\([A-Z_]*\): \(.*\)/export \1='\2'/p" > $(SYN_ENV)
	@echo "export DESIGN_NAME='$(SYN_TOP)'" >> $(SYN_ENV)
	@for var in $(SYN_VARS); do \
	  grep -q "^export $$var='..*'" $(SYN_ENV) || { echo "syn: flow variable $$var is empty"; exit 1; }; \
	done

# Synthesize, time the netlist with the flow, then read its reports
synth: syn-env
	@echo "synth: $(SYN_TOP) with the OpenROAD flow, log in $(SYN_WORK)/$(SYN_TOP)_synth.log"
	@set -o pipefail; $(SYN_FLOW) synth synth-report 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_synth.log \
	  | { grep --line-buffered -E "$(SYN_PROGRESS)" || true; } \
	  || { echo "synth: flow failed"; exit 1; }
	@source $(SYN_ENV) && $(SYN_CHECK) synth

# Place, route and extract, then check the flow's routing and timing reports
pnr: syn-env
	@echo "pnr: $(SYN_TOP) from floorplan to the final report, log in $(SYN_WORK)/$(SYN_TOP)_pnr.log"
	@set -o pipefail; $(SYN_FLOW) finish 2>&1 | tee $(SYN_WORK)/$(SYN_TOP)_pnr.log \
	  | { grep --line-buffered -E "$(SYN_PROGRESS)" || true; } \
	  || { echo "pnr: flow failed"; exit 1; }
	@source $(SYN_ENV) && $(SYN_CHECK) route

# Run the synthesized netlist through the smoke test and the reset check
gates: syn-env
	@source $(SYN_ENV) && GATES_NETLIST="$(or $(GATES_NETLIST),$$RESULTS_DIR/1_2_yosys.v)" \
	  JOBS=$(JOBS) bash dv/gates/run.sh $(BUILD)
