# Synthesis and layout with the OpenROAD flow

BUILD      ?= build
SYN_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_CONFIG := $(SYN_DIR)/config.mk
SYN_WORK   := $(abspath $(BUILD))/syn
SYN_CORES  ?= 2
SYN_CHECK   = tclsh $(SYN_DIR)/check_reports.tcl
SYN_PROGRESS := ^(Running|Elapsed time)|ERROR

# Blocks of make synth, and the designs that make pnr lays out
# The L1D is laid out whole, so its top logic and its reset paths to the outputs are timed. The home
# is laid out unit by unit, because its top holds nothing but the units and their wiring, and the
# four cache ports are one module, laid out once.
SYN_BLOCKS := bb_l1d bb_home
HOME_UNITS := bb_home_engine bb_home_table bb_home_dir bb_home_mem bb_home_evict bb_home_regs \
              bb_home_cache_port bb_home_io_port
PNR_DESIGNS := bb_l1d $(HOME_UNITS)

# Threads of make pnr: half the jobs for the L1D, the other half for the home units, one each
PNR_L1D_CORES ?= $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))
PNR_UNIT_JOBS ?= $(shell echo $$(( $(JOBS) - $(PNR_L1D_CORES) > 1 ? $(JOBS) - $(PNR_L1D_CORES) : 1 )))

# Without SYN_TOP, make synth takes both blocks and make pnr every design above
ifeq ($(origin SYN_TOP),undefined)
SYN_ALL := 1
endif
SYN_TOP ?= bb_l1d

SYN_ENV   = $(SYN_WORK)/$(SYN_TOP).env
SYN_FLOW  = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
              WORK_HOME=$(SYN_WORK) SYN_TOP=$(SYN_TOP) NUM_CORES=$(SYN_CORES)
SYN_VARS := RESULTS_DIR REPORTS_DIR LOG_DIR

# Run one design of a list with its name before each line, and record whether it passed
SYN_EACH = mkdir -p $(SYN_WORK) && rm -f $(SYN_WORK)/$*.$(1)_result && \
  { set -o pipefail; $(MAKE) --no-print-directory $(1) SYN_TOP=$* 2>&1 | sed -u "s/^/$*: /"; } && \
  echo passed > $(SYN_WORK)/$*.$(1)_result || { echo failed > $(SYN_WORK)/$*.$(1)_result; exit 1; }

# Sum up a list, failing on any design that failed or gave no result
SYN_SUMMARY = failures=0; for design in $(2); do \
    result=$$(cat $(SYN_WORK)/$$design.$(1)_result 2>/dev/null || echo "no result"); \
    printf "$(1): %-22s %s\n" $$design "$$result"; \
    [ "$$result" = passed ] || failures=$$((failures + 1)); \
  done; \
  [ $$failures -eq 0 ] || { echo "$(1): $$failures of $(words $(2)) failed"; exit 1; }; \
  echo "$(1): all $(words $(2)) passed"

# Netlist for make gates, by default the one from make synth
GATES_NETLIST ?=

.PHONY: syn-env synth pnr gates pnr-l1d pnr-home $(SYN_BLOCKS:%=synth-each-%) $(PNR_DESIGNS:%=pnr-each-%)

$(SYN_BLOCKS:%=synth-each-%): synth-each-%:
	@$(call SYN_EACH,synth)

$(PNR_DESIGNS:%=pnr-each-%): pnr-each-%:
	@$(call SYN_EACH,pnr)

# Export the flow's own folders for the report reader
syn-env:
	@mkdir -p $(SYN_WORK)
	@$(SYN_FLOW) $(addprefix print-,$(SYN_VARS)) \
	  | sed -n "s/^\([A-Z_]*\): \(.*\)/export \1='\2'/p" > $(SYN_ENV)
	@echo "export DESIGN_NAME='$(SYN_TOP)'" >> $(SYN_ENV)
	@for var in $(SYN_VARS); do \
	  grep -q "^export $$var='..*'" $(SYN_ENV) || { echo "syn: flow variable $$var is empty"; exit 1; }; \
	done

ifdef SYN_ALL

# Synthesize both blocks side by side
synth:
	@echo "synth: $(SYN_BLOCKS), logs in $(SYN_WORK)"
	@$(MAKE) --no-print-directory -k -j2 $(SYN_BLOCKS:%=synth-each-%) || true
	@$(call SYN_SUMMARY,synth,$(SYN_BLOCKS))

# Lay out the L1D and the home units side by side
pnr:
	@echo "pnr: bb_l1d with $(PNR_L1D_CORES) threads, beside $(words $(HOME_UNITS)) home units," \
	  "$(PNR_UNIT_JOBS) at a time with one thread each, logs in $(SYN_WORK)"
	@$(MAKE) --no-print-directory -k -j2 pnr-l1d pnr-home || true
	@$(call SYN_SUMMARY,pnr,$(PNR_DESIGNS))

pnr-l1d:
	@$(MAKE) --no-print-directory pnr-each-bb_l1d SYN_CORES=$(PNR_L1D_CORES)

pnr-home:
	@$(MAKE) --no-print-directory -k -j$(PNR_UNIT_JOBS) $(HOME_UNITS:%=pnr-each-%) SYN_CORES=1

else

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

endif

# Run the synthesized netlist of the L1D through the smoke test and the reset check
gates:
	@$(MAKE) --no-print-directory syn-env SYN_TOP=bb_l1d
	@source $(SYN_WORK)/bb_l1d.env && GATES_NETLIST="$(or $(GATES_NETLIST),$$RESULTS_DIR/1_2_yosys.v)" \
	  JOBS=$(JOBS) bash dv/gates/run.sh $(BUILD)
