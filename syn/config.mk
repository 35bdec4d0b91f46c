MK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MK_MACROS := $(filter fake%,$(basename $(notdir $(shell cat $(MK_ROOT)/rtl/lib/asap7/models.f))))

export PLATFORM = asap7
export DESIGN_NAME ?= mk_emb
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(MK_ROOT)/,$(filter %.sv %.v,$(shell cat $(MK_ROOT)/rtl/mk_emb.f)))
export VERILOG_DEFINES = -D MK_ASAP7
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(MK_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# fsm extraction crashes Yosys (signal 11) on this design, and the state encodings are kept as written
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE :=

# the read tracker's burst table (16 IDs x 16 bursts x 38 bits) is a flop table read in the
# same cycle, and every larger array sits behind the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 10240

# macro views, one corner only
export ADDITIONAL_LEFS = $(foreach macro,$(MK_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MK_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export NUM_CORES ?= $(shell nproc)
