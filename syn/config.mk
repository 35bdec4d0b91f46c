MK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MK_MACROS := $(filter fake%,$(basename $(notdir $(shell cat $(MK_ROOT)/rtl/lib/asap7/models.f))))

export PLATFORM = asap7

# A unit is laid out on its own because the whole block does not fit in this machine's memory.
# Units with interface ports are laid out through a wrapper under syn/wrap that flattens them.
UNIT ?= mk_emb
MK_WRAPPED := mk_row_cache mk_ctl_axi mk_job_engine
MK_WRAPPER := $(if $(filter $(UNIT),$(MK_WRAPPED)),$(UNIT)_flat)
export DESIGN_NAME ?= $(if $(MK_WRAPPER),$(MK_WRAPPER),$(UNIT))
export DESIGN_NICKNAME ?= $(UNIT)

export VERILOG_FILES = $(addprefix $(MK_ROOT)/,$(filter %.sv %.v,$(shell cat $(MK_ROOT)/rtl/mk_emb.f))) \
	$(if $(MK_WRAPPER),$(MK_ROOT)/syn/wrap/$(MK_WRAPPER).sv)
export VERILOG_DEFINES = -D MK_ASAP7

# two of the eight cache ways, which keeps every tag bank, data macro and the fill path
MK_PARAMS_mk_row_cache := WAYS 2
export VERILOG_TOP_PARAMS ?= $(MK_PARAMS_$(UNIT))
export SDC_FILE = $(MK_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(MK_ROOT)/syn/canonicalize.tcl

# Each unique module is mapped once and instantiated by reference. ABC on the flattened design
# (128 FMA lanes, 128 dequantize lanes) ran for more than 27 minutes without finishing.
export SYNTH_HIERARCHICAL = 1

# modules below about 1,000 NAND2 equivalents are flattened into their parent, so that small
# helpers (leading-zero counters, rounders) are optimized with their surroundings
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# ABC's speed script repeats choice-based resynthesis (&synch2) five times per module, which took
# about 18 minutes on the job engine alone. The area script computes choices once, maps with a
# delay bound and still sizes the gates for delay.
export ABC_AREA = 1

# the platform maps extracted adders onto FAx1, a slow cell with one drive strength, so adders
# are left to the Kogge-Stone map and ABC
export ADDER_MAP_FILE :=

# the read tracker's burst table (16 IDs x 16 bursts x 38 bits) is a flop table read in the
# same cycle, and every larger array sits behind the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 10240

# The fakeram and fakeregfile libraries carry only the typical condition (tt, 0.7 V, 25 C) and
# are read at both corners, so macro pins are timed with the typical view at WC and at BC.
export ADDITIONAL_LEFS = $(foreach macro,$(MK_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MK_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# synthesis maps with the slow library, and setup and hold are signed off at both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export POST_FINAL_REPORT_TCL = $(MK_ROOT)/syn/corners.tcl
export DIE_AREA ?= $(MK_DIE_AREA_$(UNIT))
export CORE_AREA ?= $(MK_CORE_AREA_$(UNIT))
export CORE_UTILIZATION ?= $(if $(MK_CORE_AREA_$(UNIT)),,40)

# The cache's core is sized from its macros rather than from a utilization. The 16 data macros
# (fakeram7_64x256) take 37.25 x 50.8 um each with their halos and the 8 tag macros
# (fakeregfile_64x64) 12.36 x 32.0 um, 33,400 um2 in all, 37% of a 300 um square, which leaves
# about 56,000 um2 for roughly 6,000 um2 of standard cells.
MK_DIE_AREA_mk_row_cache := 0 0 304 304
MK_CORE_AREA_mk_row_cache := 2 2 302 302
# The cache's ports meet flops of the top level that hang on the same clock tree. The cache's
# own tree reached its flops about 0.9 ns after the clock port and its data macros 0.72 to
# 1.20 ns after it, and against an ideal port clock the port delays asked for 0.76 ns of hold
# buffering at the inputs, more than clock-tree synthesis may insert (syn/constraint.sdc).
MK_PORT_LATENCY_mk_row_cache := 900
export MK_PORT_LATENCY = $(MK_PORT_LATENCY_$(UNIT))
# The cache's cells are spread wider, because buffers in front of its data macros' pin edges
# could not be legalized at 0.60. Its timing-driven global placement diverged (GPL-0305), so it
# is placed for wire length and routability, and its timing is repaired after placement.
MK_PLACE_DENSITY_mk_row_cache := 0.45
MK_GPL_TIMING_DRIVEN_mk_row_cache := 0
export PLACE_DENSITY ?= $(if $(MK_PLACE_DENSITY_$(UNIT)),$(MK_PLACE_DENSITY_$(UNIT)),0.60)
ifneq ($(MK_GPL_TIMING_DRIVEN_$(UNIT)),)
export GPL_TIMING_DRIVEN = $(MK_GPL_TIMING_DRIVEN_$(UNIT))
endif
# Each way's clock gate drives its data macros across the core on unbuffered wires, which left
# the macros 0.87 to 1.42 ns behind the clock port and asked for 6,400 hold buffers in front of
# the latest ones, more than detailed placement legalized in its default window.
MK_LEGALIZE_mk_row_cache := $(MK_ROOT)/syn/legalize.tcl
export PRE_CTS_TCL = $(MK_LEGALIZE_$(UNIT))
export PRE_GLOBAL_ROUTE_TCL = $(MK_LEGALIZE_$(UNIT))
export MACRO_PLACE_HALO = 2 2

# the machine is shared by several builds
export NUM_CORES ?= 4
