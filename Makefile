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
# SIM_EXTRA takes further Verilator options (the mutant copies use it).
SIM_VLT := dv/tb/hb_sim.vlt
SIM_EXTRA ?=
SIM_FLAGS := --binary --timing --assert --x-initial unique --timescale 1ns/1ps -Wno-fatal \
             -j $(JOBS) --output-groups 0 -I$(RTL_INCLUDE) $(SIM_EXTRA) $(SIM_VLT)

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
        synth pnr gls perf perf-fairness perf-overload perf-overload-quiet perf-accuracy \
        perf-accuracy-soft formal coverage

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

# coverage

# Cover points bind to the unit of their name, as the checkers do, and a bind
# file that reaches inside the unit goes with them.
COV_BUILD := $(BUILD)/cov
# Port toggles are counted by generated cover points (dv/cov/gen_port_cov.py)
# rather than Verilator's toggle coverage, which would instrument every signal.
COV_FLAGS := --coverage-line --coverage-user
COV_VLT := dv/cov/hb_cov.vlt
# the top-level build leaves the engine units' lines and branches to the
# engine build
COV_TOP_VLT := dv/cov/hb_cov_top.vlt
ENG_PORT_COV := $(COV_BUILD)/hb_eng_port_cov.sv
TOP_PORT_COV := $(COV_BUILD)/hb_top_port_cov.sv
# own simulation loop, which writes the coverage of a failing run too
COV_MAIN := dv/cov/hb_cov_main.h
COV_SIM_FLAGS := $(filter-out --binary,$(SIM_FLAGS)) --cc --exe --build $(COV_FLAGS) $(COV_VLT)
COV_EXCLUSIONS := dv/cov/exclusions.txt
COVER_POINTS := $(wildcard dv/cov/hb_*_cov.sv)
covers_for = $(foreach cover,$(COVER_POINTS), \
  $(if $(filter %/$(patsubst dv/cov/%_cov.sv,%,$(cover)).v,$(1)),$(cover) $(wildcard $(cover:.sv=_bind.sv))))
ENG_COV_TB := $(filter-out dv/tb/hb_eng_tb.sv,$(ENG_TB)) $(call covers_for,$(ENG_RTL)) \
              $(ENG_PORT_COV) dv/tb/hb_eng_tb.sv
TOP_COV_TB := $(filter-out dv/tb/hb_top_tb.sv,$(TOP_TB)) $(call covers_for,$(TOP_RTL)) \
              $(ENG_PORT_COV) $(TOP_PORT_COV) dv/tb/hb_top_tb.sv
COV_ENG_BIN := $(BUILD)/cov_eng_tb/Vhb_eng_tb
COV_TOP_BIN := $(BUILD)/cov_top_tb/Vhb_top_tb

$(ENG_PORT_COV): rtl/eng/hb_eng.v dv/cov/gen_port_cov.py
	$(PYTHON) dv/cov/gen_port_cov.py $< $@

$(TOP_PORT_COV): rtl/top/hb_top.v dv/cov/gen_port_cov.py
	$(PYTHON) dv/cov/gen_port_cov.py $< $@

$(COV_ENG_BIN): $(ENG_COV_TB) $(ENG_RTL) $(HEADERS) $(ENG_LIST) $(SIM_VLT) $(COV_VLT) $(COV_MAIN) \
                dv/cov/hb_eng_cov_main.cpp
	@test -f $(ENG_LIST) || { echo "coverage: build list $(ENG_LIST) is missing"; exit 1; }
	$(VERILATOR) $(COV_SIM_FLAGS) -Mdir $(BUILD)/cov_eng_tb --top-module hb_eng_tb \
	  -o Vhb_eng_tb dv/cov/hb_eng_cov_main.cpp \
	  -f $(ENG_LIST) $(ENG_COV_TB) > $(BUILD)/cov_eng_tb.build.log 2>&1 \
	  || { tail -40 $(BUILD)/cov_eng_tb.build.log; exit 1; }

$(COV_TOP_BIN): $(TOP_COV_TB) $(TOP_RTL) $(HEADERS) $(TOP_LIST) $(SIM_VLT) $(COV_VLT) $(COV_TOP_VLT) \
                $(COV_MAIN) dv/cov/hb_top_cov_main.cpp
	@test -f $(TOP_LIST) || { echo "coverage: build list $(TOP_LIST) is missing"; exit 1; }
	$(VERILATOR) $(COV_SIM_FLAGS) $(COV_TOP_VLT) -Mdir $(BUILD)/cov_top_tb --top-module hb_top_tb \
	  -o Vhb_top_tb dv/cov/hb_top_cov_main.cpp \
	  -f $(TOP_LIST) $(TOP_COV_TB) > $(BUILD)/cov_top_tb.build.log 2>&1 \
	  || { tail -40 $(BUILD)/cov_top_tb.build.log; exit 1; }

# CI's test step. The scenarios of make test run on the coverage builds with
# their verdicts checked, and the report runs even when a test fails. The
# report fails a unit under 90% of lines or branches and a bin that the test
# plan does not expect to miss.
coverage: $(COV_ENG_BIN) $(COV_TOP_BIN)
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/test_results.json
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(COV_BUILD) --jobs $(JOBS) --eng-bin $(COV_ENG_BIN) \
	  --top-bin $(COV_TOP_BIN) --coverage $(COV_BUILD)/data \
	  --results $(COV_BUILD)/test_results.json || status=1; \
	$(PYTHON) dv/cov/cov_report.py --data $(COV_BUILD)/data --exclusions $(COV_EXCLUSIONS) \
	  --out $(COV_BUILD) || status=1; \
	exit $$status

# mutants

# Each unit's share of dv/mutants/mutants.tsv runs once the unit's own tests
# have passed in the later of the last make test and the last make coverage.
# The mutant copies build their own testbenches without coverage.
MUTANT_SCRATCH ?= $(BUILD)/mutants

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD) --runs $(BUILD) $(COV_BUILD) \
	  --scratch $(MUTANT_SCRATCH) --jobs $(JOBS)

# long runs of the deadline, fairness and accuracy targets, outside CI

ACCURACY_WINDOWS ?= 2000
# soft input at 3% data error and a readout separation of 3.76 sigma, which
# flips 3% of the measurements, so that both decoders have failures to count
ACCURACY_SOFT_P ?= 0.03
ACCURACY_SOFT_SEPARATION ?= 3.76

perf: perf-fairness perf-overload perf-overload-quiet perf-accuracy perf-accuracy-soft

# The quiet run repeats the deadline run with the overloaded stream's windows
# ending at once. It compares its misses with the frames that the last make
# perf-overload left on the same testbench build, so that run comes first.
perf-fairness perf-overload perf-overload-quiet: $(TOP_BIN)
	$(PYTHON) dv/run_tests.py --build $(BUILD) --eng-bin $(ENG_BIN) --top-bin $(TOP_BIN) \
	  --perf $(subst -,_,$(subst perf-,,$@))

perf-accuracy: $(ENG_BIN)
	$(PYTHON) dv/model/hb_accuracy.py --eng-bin $(ENG_BIN) --build $(BUILD)/perf \
	  --jobs $(JOBS) --windows $(ACCURACY_WINDOWS)

perf-accuracy-soft: $(ENG_BIN)
	$(PYTHON) dv/model/hb_accuracy.py --eng-bin $(ENG_BIN) --build $(BUILD)/perf_soft \
	  --jobs $(JOBS) --windows $(ACCURACY_WINDOWS) --p $(ACCURACY_SOFT_P) \
	  --separation $(ACCURACY_SOFT_SEPARATION) --name accuracy_soft

# formal proofs of the small units, each with a random run of its properties
# as concurrent assertions

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD) --jobs $(JOBS)

# synthesis and timing with the OpenROAD flow, not part of CI

SYN_WORK ?= $(BUILD)/syn

synth:
	bash syn/synth_all.sh $(SYN_WORK)

# layout of hb_cnu, of the syndrome ingest with its SRAM and of the scheduler,
# not part of CI

PNR_WORK ?= $(BUILD)/pnr
PNR_BLOCKS ?= hb_cnu hb_ing_ram hb_sched

pnr:
	@mkdir -p $(PNR_WORK)
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  echo "pnr: $$block, log in $(PNR_WORK)/$$block.log"; \
	  bash syn/run_pnr.sh $$block $(PNR_WORK)/$$block > $(PNR_WORK)/$$block.log 2>&1 \
	    || { tail -20 $(PNR_WORK)/$$block.log; echo "pnr: $$block failed"; status=1; }; \
	done; \
	$(PYTHON) syn/summarize_pnr.py $(PNR_WORK) $(PNR_BLOCKS) || status=1; \
	exit $$status

# gate-level tests of the routed blocks against their RTL, after make pnr

GLS_WORK := $(BUILD)/gls
GLS_BLOCKS ?= hb_cnu hb_ing_ram hb_sched
GLS_CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
IVERILOG ?= iverilog
VVP ?= vvp

# per block: netlist (GLS_NETLIST_<block> overrides it), testbench, arguments,
# RTL and further compile options
gls_netlist = $(or $(GLS_NETLIST_$(1)),$(PNR_WORK)/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v)
GLS_TB_hb_cnu := hb_cnu_gls_tb
GLS_ARGS_hb_cnu := dv/tests/cases/gls_cnu.args
GLS_RTL_hb_cnu := rtl/eng/hb_cnu.v rtl/eng/hb_cnu_node.v
GLS_FLAGS_hb_cnu := -Irtl/eng
GLS_TB_hb_ing_ram := hb_ing_gls_tb
GLS_ARGS_hb_ing_ram := dv/tests/cases/gls_ing.args
# the RTL uses the SRAM macro too
GLS_RTL_hb_ing_ram := syn/hb_ing_ram.v $(wildcard rtl/top/hb_ing*.v) $(wildcard rtl/lib/*.v) \
  $(GLS_SRAM_MODELS)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
  $(GLS_SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
GLS_FLAGS_hb_ing_ram := -DHB_SRAM_MACROS
GLS_TB_hb_sched := hb_sched_gls_tb
GLS_ARGS_hb_sched := dv/tests/cases/gls_sched.args
GLS_RTL_hb_sched := $(wildcard rtl/top/hb_sched*.v)
GLS_FLAGS_hb_sched :=

gls:
	@status=0; \
	for block in $(GLS_BLOCKS); do \
	  $(MAKE) --no-print-directory gls-$$block || { echo "gls: $$block failed"; status=1; }; \
	done; \
	exit $$status

# The netlist module is renamed, so that the block's RTL can sit beside it.
gls-%:
	@test -f $(call gls_netlist,$*) || { echo "gls: no netlist $(call gls_netlist,$*) for $*, run make pnr"; exit 1; }
	@test -f $(GLS_CELL_MODELS)/sg13g2_stdcell.v || { echo "gls: no cell models, set PDK_ROOT"; exit 1; }
	@mkdir -p $(GLS_WORK)
	sed 's/^module $*\b/module $*_routed/' $(call gls_netlist,$*) > $(GLS_WORK)/$*_routed.v
	@grep -q '^module $*_routed' $(GLS_WORK)/$*_routed.v \
	  || { echo "gls: no module $* in $(call gls_netlist,$*)"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -I$(RTL_INCLUDE) $(GLS_FLAGS_$*) -s $(GLS_TB_$*) -o $(GLS_WORK)/$*_gls \
	  dv/tb/$(GLS_TB_$*).sv $(GLS_RTL_$*) $(GLS_WORK)/$*_routed.v \
	  $(GLS_CELL_MODELS)/sg13g2_stdcell.v $(GLS_CELL_MODELS)/sg13g2_udp.v
	$(VVP) -n $(GLS_WORK)/$*_gls $$(cat $(GLS_ARGS_$*)) | tee $(GLS_WORK)/$*.log
	@grep -q '^gls: PASS$$' $(GLS_WORK)/$*.log

$(BUILD)/lint $(BUILD)/elab:
	mkdir -p $@

$(ENG_BIN) $(TOP_BIN) $(COV_ENG_BIN) $(COV_TOP_BIN): | $(BUILD)/.dir

$(BUILD)/.dir:
	mkdir -p $(BUILD) && touch $@

list-checkers:
	@echo "engine testbench: $(strip $(ENG_CHECKERS))"
	@echo "top testbench: $(strip $(TOP_CHECKERS))"
	@echo "engine cover points: $(strip $(call covers_for,$(ENG_RTL)))"
	@echo "top cover points: $(strip $(call covers_for,$(TOP_RTL)))"

clean:
	rm -rf $(BUILD)
