# Bushbaby build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export JOBS
export TMPDIR := /tmp

# Compiler cache of the Verilator builds, shared with the mutant copies under the build folder.
# The model's objects use a precompiled header, which ccache caches only with these sloppiness
# settings, and the headers are written just before each compile.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

RTL_F := rtl/bb_l1d.f
CHECKERS_F := rtl/bb_l1d_checkers.f
HOME_RTL_F := rtl/bb_home.f
HOME_CHECKERS_F := rtl/bb_home_checkers.f
HOME_MACROS := RM_IHPSG13_2P_512x32_c2_bm_bist
SRAM_V := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2
STDCELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

# Shipped builds and their parameters
BUILDS := default noamo nofilter
PARAMS_default :=
PARAMS_noamo := -GAMO_EN=0
PARAMS_nofilter := -GSNOOP_FILTER_EN=0

VERILATOR ?= verilator
VFLAGS := --timing --assert -Wall -Wno-fatal -j $(JOBS) -O2 --x-assign unique --x-initial unique
VFLAGS_TB := $(VFLAGS) -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-DECLFILENAME

.PHONY: all lint lint-verilator lint-slang elab test model model-full mutants clean

all: lint elab test

lint: lint-verilator lint-slang

# Lint every shipped build with Verilator
lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module bb_l1d -f $(RTL_F) -f $(CHECKERS_F) \
	    $(PARAMS_$$b) || exit 1; \
	done
	@echo "lint: verilator bb_home"
	@$(VERILATOR) --lint-only -Wall --top-module bb_home -f $(HOME_RTL_F) -f $(HOME_CHECKERS_F)
	@echo "lint: verilator clean on $(BUILDS) and bb_home"

# Lint every shipped build with slang
lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang $$b"; \
	  slang --top bb_l1d -f $(RTL_F) -f $(CHECKERS_F) $(PARAMS_$$b) -Wextra -Werror || exit 1; \
	done
	@echo "lint: slang bb_home"
	@slang --top bb_home -f $(HOME_RTL_F) -f $(HOME_CHECKERS_F) -Wextra -Werror
	@echo "lint: slang clean on $(BUILDS) and bb_home"

# Elaborate every build in Yosys and reject latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "\
	    read_verilog -lib -DFUNCTIONAL $(foreach m,$(MACROS),$(SRAM_V)/$(m).v); \
	    read_liberty -lib $(STDCELL_LIB); \
	    read_slang -D SYNTHESIS -f $(RTL_F) --top bb_l1d $(PARAMS_$$b); \
	    hierarchy -check -top bb_l1d; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert -noinit" || { echo "elab: $$b failed, see $(BUILD)/elab/$$b.log"; exit 1; }; \
	done
	@echo "elab: yosys bb_home"
	@yosys -q -l $(BUILD)/elab/home.log -p "\
	  read_verilog -lib -DFUNCTIONAL $(foreach m,$(HOME_MACROS),$(SRAM_V)/$(m).v); \
	  read_liberty -lib $(STDCELL_LIB); \
	  read_slang -D SYNTHESIS -f $(HOME_RTL_F) --top bb_home; \
	  hierarchy -check -top bb_home; proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert -noinit" || { echo "elab: bb_home failed, see $(BUILD)/elab/home.log"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net on $(BUILDS) and bb_home"

# Unit and top-level tests
test:
	@bash dv/run_tests.sh $(BUILD)
	@bash dv/gating/run.sh $(BUILD)

# Protocol and pipeline models
# The pipeline model fires one rule per clock cycle, so rumur's own deadlock check would flag
# the drained pipeline; its liveness property checks progress instead.
model:
	@mkdir -p $(BUILD)/model
	rumur dv/model/bb_l1d_protocol.m --output $(BUILD)/model/protocol.c
	cc -O2 -mcx16 -o $(BUILD)/model/protocol $(BUILD)/model/protocol.c -lpthread
	time $(BUILD)/model/protocol
	rumur dv/model/bb_l1d_pipeline.m --threads 4 --deadlock-detection off \
	  --output $(BUILD)/model/pipeline.c
	cc -O2 -mcx16 -o $(BUILD)/model/pipeline $(BUILD)/model/pipeline.c -lpthread
	ulimit -t 600 && time $(BUILD)/model/pipeline
	@echo "model: pipeline model, three accesses with the last one a load"
	sed -e 's/^  CORE_OPS: 2;$$/  CORE_OPS: 3;/' -e 's/^  LAST_LOADS: 0;$$/  LAST_LOADS: 1;/' \
	  dv/model/bb_l1d_pipeline.m > $(BUILD)/model/pipeline3.m
	grep -q '^  CORE_OPS: 3;$$' $(BUILD)/model/pipeline3.m
	grep -q '^  LAST_LOADS: 1;$$' $(BUILD)/model/pipeline3.m
	rumur $(BUILD)/model/pipeline3.m --threads 2 --deadlock-detection off \
	  --output $(BUILD)/model/pipeline3.c
	cc -O2 -mcx16 -o $(BUILD)/model/pipeline3 $(BUILD)/model/pipeline3.c -lpthread
	ulimit -t 600 && time $(BUILD)/model/pipeline3
	@echo "model: pipeline model, three accesses with the last one a store, no peer store"
	sed -e 's/^  CORE_OPS: 2;$$/  CORE_OPS: 3;/' -e 's/^  LAST_STORES: 0;$$/  LAST_STORES: 1;/' \
	  -e 's/^  PEER_STORES: 1;$$/  PEER_STORES: 0;/' \
	  dv/model/bb_l1d_pipeline.m > $(BUILD)/model/pipeline3s.m
	grep -q '^  CORE_OPS: 3;$$' $(BUILD)/model/pipeline3s.m
	grep -q '^  LAST_STORES: 1;$$' $(BUILD)/model/pipeline3s.m
	grep -q '^  PEER_STORES: 0;$$' $(BUILD)/model/pipeline3s.m
	rumur $(BUILD)/model/pipeline3s.m --threads 2 --deadlock-detection off \
	  --output $(BUILD)/model/pipeline3s.c
	cc -O2 -mcx16 -o $(BUILD)/model/pipeline3s $(BUILD)/model/pipeline3s.c -lpthread
	ulimit -t 600 && time $(BUILD)/model/pipeline3s
	@echo "model: home directory pipeline, two requests and one eviction"
	rumur dv/model/bb_home_pipeline.m --threads 2 --deadlock-detection off \
	  --output $(BUILD)/model/home_pipeline.c
	cc -O2 -mcx16 -o $(BUILD)/model/home_pipeline $(BUILD)/model/home_pipeline.c -lpthread
	ulimit -t 600 && time $(BUILD)/model/home_pipeline
	@echo "model: home directory pipeline, three requests and no eviction"
	sed -e 's/^  REQUEST_OPS: 2;$$/  REQUEST_OPS: 3;/' -e 's/^  EVICT_OPS: 1;$$/  EVICT_OPS: 0;/' \
	  -e '/cover true "eviction leaves the way reserved for a slot";/d' \
	  dv/model/bb_home_pipeline.m > $(BUILD)/model/home_pipeline3.m
	grep -q '^  REQUEST_OPS: 3;$$' $(BUILD)/model/home_pipeline3.m
	grep -q '^  EVICT_OPS: 0;$$' $(BUILD)/model/home_pipeline3.m
	rumur $(BUILD)/model/home_pipeline3.m --threads 2 --deadlock-detection off \
	  --output $(BUILD)/model/home_pipeline3.c
	cc -O2 -mcx16 -o $(BUILD)/model/home_pipeline3 $(BUILD)/model/home_pipeline3.c -lpthread
	ulimit -t 600 && time $(BUILD)/model/home_pipeline3
	@echo "model: home node protocol model, two caches, two lines, one snoop filter way"
	@mkdir -p $(BUILD)/model_home
	rumur dv/model/bb_home_protocol.m --threads 2 --output $(BUILD)/model_home/home.c
	cc -O2 -mcx16 -o $(BUILD)/model_home/home $(BUILD)/model_home/home.c -lpthread
	ulimit -t 600 && time $(BUILD)/model_home/home
	@echo "model: home node protocol model, reset, Detach and I/O port, no evictions"
	sed -e 's/^  RESETS: 0;$$/  RESETS: 1;/' -e 's/^  DETACHES: 0;$$/  DETACHES: 1;/' \
	  -e 's/^  IO_REQUESTS: 0;$$/  IO_REQUESTS: 1;/' -e 's/^  IDLE_EVICTS: true;$$/  IDLE_EVICTS: false;/' \
	  dv/model/bb_home_protocol.m > $(BUILD)/model_home/reset_io.m
	grep -q '^  RESETS: 1;$$' $(BUILD)/model_home/reset_io.m
	grep -q '^  DETACHES: 1;$$' $(BUILD)/model_home/reset_io.m
	grep -q '^  IO_REQUESTS: 1;$$' $(BUILD)/model_home/reset_io.m
	grep -q '^  IDLE_EVICTS: false;$$' $(BUILD)/model_home/reset_io.m
	rumur $(BUILD)/model_home/reset_io.m --threads 2 --output $(BUILD)/model_home/reset_io.c
	cc -O2 -mcx16 -o $(BUILD)/model_home/reset_io $(BUILD)/model_home/reset_io.c -lpthread
	ulimit -t 600 && time $(BUILD)/model_home/reset_io
	@echo "model: home node protocol model, two resets, no evictions"
	sed -e 's/^  RESETS: 0;$$/  RESETS: 2;/' -e 's/^  IDLE_EVICTS: true;$$/  IDLE_EVICTS: false;/' \
	  dv/model/bb_home_protocol.m > $(BUILD)/model_home/reset2.m
	grep -q '^  RESETS: 2;$$' $(BUILD)/model_home/reset2.m
	grep -q '^  IDLE_EVICTS: false;$$' $(BUILD)/model_home/reset2.m
	rumur $(BUILD)/model_home/reset2.m --threads 2 --output $(BUILD)/model_home/reset2.c
	cc -O2 -mcx16 -o $(BUILD)/model_home/reset2 $(BUILD)/model_home/reset2.c -lpthread
	ulimit -t 600 && time $(BUILD)/model_home/reset2
	@echo "model: home node protocol model, two resets, one line"
	sed -e 's/^  RESETS: 0;$$/  RESETS: 2;/' -e 's/^  ADDRESS_COUNT: 2;$$/  ADDRESS_COUNT: 1;/' \
	  dv/model/bb_home_protocol.m > $(BUILD)/model_home/reset2_line.m
	grep -q '^  RESETS: 2;$$' $(BUILD)/model_home/reset2_line.m
	grep -q '^  ADDRESS_COUNT: 1;$$' $(BUILD)/model_home/reset2_line.m
	rumur $(BUILD)/model_home/reset2_line.m --threads 2 --output $(BUILD)/model_home/reset2_line.c
	cc -O2 -mcx16 -o $(BUILD)/model_home/reset2_line $(BUILD)/model_home/reset2_line.c -lpthread
	ulimit -t 600 && time $(BUILD)/model_home/reset2_line
	@echo "model: home node protocol model, three caches, one reset, no evictions"
	sed -e 's/^  CACHE_COUNT: 2;$$/  CACHE_COUNT: 3;/' -e 's/^  RESETS: 0;$$/  RESETS: 1;/' \
	  -e 's/^  IDLE_EVICTS: true;$$/  IDLE_EVICTS: false;/' \
	  dv/model/bb_home_protocol.m > $(BUILD)/model_home/caches3.m
	grep -q '^  CACHE_COUNT: 3;$$' $(BUILD)/model_home/caches3.m
	grep -q '^  RESETS: 1;$$' $(BUILD)/model_home/caches3.m
	grep -q '^  IDLE_EVICTS: false;$$' $(BUILD)/model_home/caches3.m
	rumur $(BUILD)/model_home/caches3.m --threads 2 --output $(BUILD)/model_home/caches3.c
	cc -O2 -mcx16 -o $(BUILD)/model_home/caches3 $(BUILD)/model_home/caches3.c -lpthread
	ulimit -t 600 && time $(BUILD)/model_home/caches3

# Protocol model at three addresses, which shows deadlocks across the victim buffer (about
# eleven minutes on 8 cores, so it is kept out of make model)
model-full:
	@mkdir -p $(BUILD)/model
	sed -e 's/ADDRESS_COUNT: 1;/ADDRESS_COUNT: 3;/' -e 's/VALUE_COUNT: 2;/VALUE_COUNT: 1;/' \
	  -e 's/ERROR_FILLS: true;/ERROR_FILLS: false;/' dv/model/bb_l1d_protocol.m \
	  > $(BUILD)/model/protocol_full.m
	rumur $(BUILD)/model/protocol_full.m --threads 8 --output $(BUILD)/model/protocol_full.c
	cc -O2 -mcx16 -o $(BUILD)/model/protocol_full $(BUILD)/model/protocol_full.c -lpthread
	time $(BUILD)/model/protocol_full

# Mutants of the units listed in dv/mutants/ci_units
mutants:
	@bash dv/mutants/run.sh --ci

include syn/synth.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)

soak:
	@bash dv/soak/run.sh $(BUILD)
