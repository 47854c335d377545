# Humpback-BP lint, elaboration and simulation flow

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_INCLUDE := rtl/include
TOP_LIST := rtl/hb_top.f
ENG_LIST := rtl/hb_eng.f
LINT_WAIVERS := dv/lint/hb_waivers.vlt

# source lists are read from the shipped build lists, so they stay in one place
list_sources = $(filter %.v %.sv,$(shell cat $(1) 2>/dev/null))
TOP_RTL := $(call list_sources,$(TOP_LIST))
ENG_RTL := $(call list_sources,$(ENG_LIST))
HEADERS := $(wildcard $(RTL_INCLUDE)/*.vh)

# unit checkers bind to the module of their name, so a build takes those whose
# module it compiles
UNIT_CHECKERS := $(filter-out dv/sva/hb_axis_chk.sv dv/sva/hb_axil_chk.sv,$(wildcard dv/sva/hb_*_chk.sv))
checkers_for = $(foreach checker,$(UNIT_CHECKERS), \
  $(if $(filter %/$(patsubst dv/sva/%_chk.sv,%,$(checker)).v,$(1)),$(checker)))
ENG_CHECKERS := $(call checkers_for,$(ENG_RTL))
TOP_CHECKERS := $(call checkers_for,$(TOP_RTL))

TB_COMMON := dv/tb/hb_tb_pkg.sv
ENG_TB := $(TB_COMMON) $(ENG_CHECKERS) dv/tb/hb_eng_tb.sv
TOP_TB := $(TB_COMMON) $(TOP_CHECKERS) dv/tb/hb_top_if.sv dv/tb/hb_top_trace.sv dv/tb/hb_load_chk.sv \
          dv/tb/hb_top_pkg.sv \
          dv/sva/hb_axis_chk.sv dv/sva/hb_axil_chk.sv dv/tb/hb_top_bind.sv dv/tb/hb_sched_trace.sv \
          dv/tb/hb_top_tb.sv

# Simulation builds keep warnings visible in the build log without stopping,
# because the lint target is where RTL warnings are judged.
# Every generated class keeps its own C++ file (no output groups), so that the
# compiler cache serves all files that a one-line change leaves alone.
SIM_VLT := dv/tb/hb_sim.vlt
SIM_FLAGS := --binary --timing --assert --x-initial unique --timescale 1ns/1ps -Wno-fatal \
             -j $(JOBS) --output-groups 0 -I$(RTL_INCLUDE) $(SIM_VLT)

# Compiler cache for the testbench builds, used when ccache is installed. The
# base directory keeps cached objects valid in the mutant copies of the tree.
OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR := $(CURDIR)
CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_SLOPPINESS

ENG_BIN := $(BUILD)/eng_tb/Vhb_eng_tb
TOP_BIN := $(BUILD)/top_tb/Vhb_top_tb

.PHONY: all lint lint-verilator lint-slang elab test mutants sim-build list-checkers clean \
        synth perf perf-fairness perf-overload perf-accuracy

all: lint test elab

# lint

lint: lint-verilator lint-slang

lint-verilator: | $(BUILD)/lint
	@status=0; \
	for pair in $(TOP_LIST):hb_top $(ENG_LIST):hb_eng; do \
	  list=$${pair%%:*}; top=$${pair##*:}; \
	  echo "lint: verilator -Wall $$list"; \
	  if [ ! -f "$$list" ]; then echo "lint: build list $$list is missing"; status=1; continue; fi; \
	  $(VERILATOR) --lint-only -Wall -I$(RTL_INCLUDE) $(LINT_WAIVERS) -f "$$list" \
	    --top-module "$$top" 2>&1 | tee $(BUILD)/lint/verilator_$$top.log || status=1; \
	done; \
	exit $$status

lint-slang: | $(BUILD)/lint
	@status=0; \
	for pair in $(TOP_LIST):hb_top $(ENG_LIST):hb_eng; do \
	  list=$${pair%%:*}; top=$${pair##*:}; \
	  echo "lint: slang $$list"; \
	  if [ ! -f "$$list" ]; then echo "lint: build list $$list is missing"; status=1; continue; fi; \
	  $(SLANG) -q -Werror -I $(RTL_INCLUDE) -f "$$list" --top "$$top" 2>&1 \
	    | tee $(BUILD)/lint/slang_$$top.log || status=1; \
	done; \
	exit $$status

# elaboration

ELAB_SCRIPT := read_slang -I $(RTL_INCLUDE) -f $(TOP_LIST) --top hb_top; \
               hierarchy -check -top hb_top; proc; flatten; \
               select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
               check -assert

elab: | $(BUILD)/elab
	@test -f $(TOP_LIST) || { echo "elab: build list $(TOP_LIST) is missing"; exit 1; }
	@echo "elab: yosys read_slang hb_top"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1 \
	  || { grep -m 20 -E "ERROR|Warning|rror:" $(BUILD)/elab/yosys.log; \
	       echo "elab: failed, see $(BUILD)/elab/yosys.log"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

# simulation

sim-build: $(ENG_BIN) $(TOP_BIN)

$(ENG_BIN): $(ENG_TB) $(ENG_RTL) $(HEADERS) $(ENG_LIST) $(SIM_VLT)
	@test -f $(ENG_LIST) || { echo "test: build list $(ENG_LIST) is missing"; exit 1; }
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/eng_tb --top-module hb_eng_tb -o Vhb_eng_tb \
	  -f $(ENG_LIST) $(ENG_TB) > $(BUILD)/eng_tb.build.log 2>&1 \
	  || { tail -40 $(BUILD)/eng_tb.build.log; exit 1; }

$(TOP_BIN): $(TOP_TB) $(TOP_RTL) $(HEADERS) $(TOP_LIST) $(SIM_VLT)
	@test -f $(TOP_LIST) || { echo "test: build list $(TOP_LIST) is missing"; exit 1; }
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/top_tb --top-module hb_top_tb -o Vhb_top_tb \
	  -f $(TOP_LIST) $(TOP_TB) > $(BUILD)/top_tb.build.log 2>&1 \
	  || { tail -40 $(BUILD)/top_tb.build.log; exit 1; }

test: sim-build
	@rm -f $(BUILD)/test_results.json
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --eng-bin $(ENG_BIN) --top-bin $(TOP_BIN) --results $(BUILD)/test_results.json

# mutants

# Each unit's share of dv/mutants/mutants.tsv runs once the unit's own tests
# have passed in the last make test.
MUTANT_SCRATCH ?= $(BUILD)/mutants

mutants: sim-build
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD) --scratch $(MUTANT_SCRATCH) \
	  --jobs $(JOBS)

# long runs of the deadline, fairness and accuracy targets, outside CI

ACCURACY_WINDOWS ?= 2000

perf: perf-fairness perf-overload perf-accuracy

perf-fairness perf-overload: $(TOP_BIN)
	$(PYTHON) dv/run_tests.py --build $(BUILD) --eng-bin $(ENG_BIN) --top-bin $(TOP_BIN) \
	  --perf $(subst perf-,,$@)

perf-accuracy: $(ENG_BIN)
	$(PYTHON) dv/model/hb_accuracy.py --eng-bin $(ENG_BIN) --build $(BUILD)/perf \
	  --jobs $(JOBS) --windows $(ACCURACY_WINDOWS)

# synthesis and timing with the OpenROAD flow, not part of CI

SYN_WORK ?= $(BUILD)/syn

synth:
	bash syn/synth_all.sh $(SYN_WORK)

$(BUILD)/lint $(BUILD)/elab:
	mkdir -p $@

$(ENG_BIN) $(TOP_BIN): | $(BUILD)/.dir

$(BUILD)/.dir:
	mkdir -p $(BUILD) && touch $@

list-checkers:
	@echo "engine testbench: $(strip $(ENG_CHECKERS))"
	@echo "top testbench: $(strip $(TOP_CHECKERS))"

clean:
	rm -rf $(BUILD)
