# Stock OpenROAD flow settings for Ermine-HN in ASAP7 (read by $FLOW_HOME/Makefile through
# DESIGN_CONFIG). syn/run_synth.sh sets EHN_CONFIG (a name in rtl/top/configs/) and the work
# folder. EHN_TOP, EHN_FLIST and EHN_PARAMS_F may be overridden to synthesize one unit as the
# top from the same settings and SDC; by default the top is ehn_top from rtl/ehn_top.f.

EHN_ROOT     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
EHN_CONFIG   ?= soc-cluster
EHN_TOP      ?= ehn_top
EHN_FLIST    ?= rtl/ehn_top.f
EHN_PARAMS_F ?= $(EHN_ROOT)/rtl/top/configs/$(EHN_CONFIG).f

export PLATFORM    = asap7
export DESIGN_NAME = $(EHN_TOP)

# File lists: "-f list" is read recursively, "+incdir+dir" adds an include folder, other lines
# are source files; paths are relative to the repository root. rtl/common/common_sim.f (the
# macro simulation models) is never read: the macros are black boxes from their liberty files.
# (The flow expands every variable once without arguments, hence the $(if $(1),...) guard.)
ehn_f_words = $(if $(1),$(shell sed -e 's://.*$$::' \
  -e 's:^[[:space:]]*-f[[:space:]][[:space:]]*:-f=:' $(EHN_ROOT)/$(1)))
ehn_f_files = $(foreach w,$(call ehn_f_words,$(1)),$(if $(filter -f=%,$(w)),$(call \
  ehn_f_files,$(patsubst -f=%,%,$(w))),$(if $(filter +%,$(w)),,$(EHN_ROOT)/$(w))))
ehn_f_incs  = $(foreach w,$(call ehn_f_words,$(1)),$(if $(filter -f=%,$(w)),$(call \
  ehn_f_incs,$(patsubst -f=%,%,$(w))),$(patsubst +incdir+%,$(EHN_ROOT)/%,$(filter \
  +incdir+%,$(w)))))

export VERILOG_FILES        := $(call ehn_f_files,$(EHN_FLIST))
export VERILOG_INCLUDE_DIRS := $(sort $(EHN_ROOT)/rtl/include $(call ehn_f_incs,$(EHN_FLIST)))

ifneq ($(filter %common_sim.f %_model.v,$(VERILOG_FILES)),)
  $(error syn/config.mk: simulation models in VERILOG_FILES: $(filter %_model.v,$(VERILOG_FILES)))
endif

# Configuration parameters: each "-GNAME=VALUE" line becomes "NAME VALUE".
export VERILOG_TOP_PARAMS := $(shell sed -n \
  -e 's:^[[:space:]]*-G\([A-Za-z_0-9]*\)=\([^[:space:]]*\).*$$:\1 \2:p' $(EHN_PARAMS_F))

export SDC_FILE = $(EHN_ROOT)/syn/constraints.sdc

# Synthesis: slang front end; -noabc drops Yosys' generic ABC pass (the flow still maps with ABC
# against the liberty files); no adder map file, so adders go through the flow's default
# mapping.
export SYNTH_HDL_FRONTEND = slang
# EHN_ASAP7 selects the ASAP7 cells inside the technology wrappers (ehn_clk_gate).
export VERILOG_DEFINES    = -D EHN_ASAP7
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The flow refuses an inferred memory over this size. ehn_ram_1p/ehn_ram_2p map larger arrays
# onto macros; an inferred memory over the limit is a design error, never a reason to raise it.
export SYNTH_MEMORY_MAX_BITS = 4096

# Corners: WC (SS, 0.63 V, 100 C) for setup, BC (FF, 0.77 V, 25 C) for hold. The macro
# liberty files are single-corner and are added to both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro the RAM tile wrappers can instantiate (ehn_ram_1p/ehn_ram_2p pick one per array
# at elaboration): the module names instantiated in the tile files.
EHN_TILE_FILES := $(wildcard $(EHN_ROOT)/rtl/common/tech/asap7/ehn_asap7_ram_*_tile.v)
EHN_MACROS     := $(sort $(shell sed -n \
  -e 's:^[[:space:]]*\(fake[a-z0-9_]*\)[[:space:]][[:space:]]*u_macro.*:\1:p' $(EHN_TILE_FILES)))
ifeq ($(EHN_MACROS),)
  $(error syn/config.mk: no macro instances found in rtl/common/tech/asap7/)
endif
export ADDITIONAL_LEFS = $(foreach m,$(EHN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EHN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# Placement halo around each macro (um); also assumed by the RAM wrappers' footprint choice.
export MACRO_PLACE_HALO = 2 2

export NUM_CORES := $(shell nproc)
