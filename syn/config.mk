# OpenROAD flow setup for Humpback-BP

HB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
HB_ROOT := $(abspath $(HB_SYN_DIR)/..)

export DESIGN_NAME ?= hb_top
export PLATFORM = ihp-sg13g2

# Engine units can be run alone from the engine's build list, so that a unit
# small enough to place gets a placed timing view.
HB_ENGINE_UNITS := hb_cnu hb_vnu hb_emem hb_relay

# A shared unit is laid out together with its SRAM macro through a wrapper in
# syn/ that connects them as hb_top does.
HB_LAYOUT_BLOCKS := hb_ing_ram

# Shared units without a macro are laid out as they stand.
HB_SHARED_UNITS := hb_sched

# sources from the shipped build list of the chosen top
ifneq ($(filter $(DESIGN_NAME),$(HB_ENGINE_UNITS)),)
  HB_LIST := $(HB_ROOT)/rtl/hb_eng.f
else ifneq ($(filter $(DESIGN_NAME),$(HB_LAYOUT_BLOCKS) $(HB_SHARED_UNITS)),)
  HB_LIST := $(HB_ROOT)/rtl/hb_top.f
else
  HB_LIST := $(HB_ROOT)/rtl/$(DESIGN_NAME).f
endif
HB_LIST_ITEMS := $(shell cat $(HB_LIST))

HB_SOURCES = $(addprefix $(HB_ROOT)/,$(filter %.v %.sv,$(HB_LIST_ITEMS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(HB_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(HB_LIST_ITEMS))))
export VERILOG_DEFINES = -D HB_SRAM_MACROS
export SDC_FILE = $(HB_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The cover loop nest of the code-table checker runs past the frontend's
# default of 4,000 unrolled iterations.
export SYNTH_SLANG_ARGS = --unroll-limit 65536

# The shared variant swaps the four engines for a flop stub, so the shared
# units can be synthesized and timed in minutes. The engine is timed alone.
ifeq ($(FLOW_VARIANT),shared)
  export VERILOG_FILES = $(filter-out %/hb_eng.v,$(HB_SOURCES)) $(HB_SYN_DIR)/hb_eng_stub.v
else ifneq ($(filter $(DESIGN_NAME),$(HB_LAYOUT_BLOCKS)),)
  export VERILOG_FILES = $(HB_SOURCES) $(HB_SYN_DIR)/$(DESIGN_NAME).v
else
  export VERILOG_FILES = $(HB_SOURCES)
endif

# SRAM macros behind hb_ram_1p and hb_ram_2p
HB_SRAM_DIR ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
HB_SRAM_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS += $(foreach macro,$(HB_SRAM_MACROS),$(HB_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS += $(foreach macro,$(HB_SRAM_MACROS),$(HB_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(HB_SRAM_MACROS),$(HB_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS += $(foreach macro,$(HB_SRAM_MACROS),$(HB_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(HB_SRAM_MACROS),$(HB_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# timing corners
export CORNERS = slow fast
# The ingest's ring macro data input lost about 0.21 ns of hold slack between
# the global route view and the routed, extracted one, so the ingest repairs
# hold with a wider margin after global routing (HB_LATE_REPAIR, set by
# syn/run_pnr.sh from that stage on). The wider margin at clock tree synthesis
# runs past the repair's buffer limit, so that stage keeps 0.2 ns.
ifeq ($(DESIGN_NAME)$(HB_LATE_REPAIR),hb_ing_ram1)
  export HOLD_SLACK_MARGIN = 0.4
else
  export HOLD_SLACK_MARGIN = 0.2
endif

# The scheduler's setup repair after clock tree synthesis and after global
# routing aims at 0.4 ns of slack: its detailed routing has taken up to
# 0.42 ns from the worst slack estimated after global routing.
ifeq ($(DESIGN_NAME),hb_sched)
  export SETUP_SLACK_MARGIN = 0.4
endif

# The platform's track script puts the Metal2 and Metal4 tracks at 0.42 um and
# the Metal3 and Metal5 tracks at 0.48 um, the other way round from the
# technology LEF. Tracks then miss the 0.48 um site and the 3.78 um row,
# which split hb_cnu into 2,201 unique instances for pin access instead of
# 168. We lay the tracks on the LEF pitches.
export MAKE_TRACKS = $(HB_SYN_DIR)/make_tracks.tcl

# floorplan and placement
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.55
# hb_cnu has 6,211 ports. Packed one track apart they crowd one edge, and the
# global router finds too little horizontal room beside it, so we keep them
# two tracks apart.
ifeq ($(DESIGN_NAME),hb_cnu)
  export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
else
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# layer capacities for global routing
export PRE_GLOBAL_ROUTE_TCL = $(HB_SYN_DIR)/grt_layers.tcl

# The platform's power grid leaves the macro supply pins open, so a block
# with SRAM gets its own.
ifneq ($(filter $(DESIGN_NAME),$(HB_LAYOUT_BLOCKS)),)
  export PDN_TCL = $(HB_SYN_DIR)/pdn_sram.tcl
endif
