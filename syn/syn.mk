BUILD ?= build/ci

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_WORK = $(abspath $(BUILD))/flow
SYN_RESULTS = $(SYN_WORK)/results/asap7/mk_emb/base
SYN_TIMING = $(abspath $(BUILD))/timing
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(SYN_WORK)
SYN_FLOW_VALUE = $$($(SYN_FLOW) -s print-$(1) | sed -n 's/^$(1): //p')

# yosys runs ABC on this many modules at once, and OpenROAD takes NUM_CORES from syn/config.mk
export YOSYS_MAX_THREADS ?= 3
export TMPDIR ?= /tmp

# The whole block does not fit in memory for layout, so make pnr lays out the units that carry
# the timing risk, one after another. UNIT picks one of them.
PNR_UNITS := mk_fp_fma mk_row_cache mk_fp_dequant mk_ctl_axi mk_job_engine
PNR_SELECTED = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

.PHONY: synth timing pnr pnr_report gate gate_synth

synth:
	@mkdir -p $(abspath $(BUILD))
	@start=$$(date +%s); \
	$(SYN_FLOW) synth || exit 1; \
	echo "synth: $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory -f $(SYN_ROOT)/syn/syn.mk BUILD=$(BUILD) timing

timing:
	@test -f $(SYN_RESULTS)/1_2_yosys.v || { echo "timing: no netlist, run make synth"; exit 1; }
	@mkdir -p $(SYN_TIMING)
	@start=$$(date +%s); \
	MK_SLOW_LIBS="$(call SYN_FLOW_VALUE,WC_LIB_FILES)" \
	MK_FAST_LIBS="$(call SYN_FLOW_VALUE,BC_LIB_FILES)" \
	MK_NETLIST=$(SYN_RESULTS)/1_2_yosys.v MK_TOP=mk_emb DESIGN_NAME=mk_emb \
	MK_SDC=$(SYN_ROOT)/syn/constraint.sdc \
	sta -no_init -no_splash -exit $(SYN_ROOT)/syn/timing.tcl < /dev/null > $(SYN_TIMING)/timing.log 2>&1 \
	  || { tail -20 $(SYN_TIMING)/timing.log; exit 1; }; \
	python3 $(SYN_ROOT)/syn/timing_report.py $(SYN_TIMING)/timing.log > $(SYN_TIMING)/summary.txt \
	  || exit 1; \
	cat $(SYN_TIMING)/summary.txt; \
	echo "timing: $$(( $$(date +%s) - start )) s"

pnr:
	@mkdir -p $(abspath $(BUILD))
	@for unit in $(PNR_SELECTED); do \
	  start=$$(date +%s); \
	  echo "pnr $$unit: log in $(abspath $(BUILD))/pnr_$$unit.log"; \
	  $(SYN_FLOW) UNIT=$$unit > $(abspath $(BUILD))/pnr_$$unit.log 2>&1 \
	    || { tail -20 $(abspath $(BUILD))/pnr_$$unit.log; echo "pnr $$unit: flow failed"; }; \
	  echo "pnr $$unit: $$(( $$(date +%s) - start )) s"; \
	done
	@python3 $(SYN_ROOT)/syn/pnr_report.py $(SYN_WORK) $(PNR_SELECTED)

pnr_report:
	@python3 $(SYN_ROOT)/syn/pnr_report.py $(SYN_WORK) $(PNR_SELECTED)

# gate-level checks of each laid-out unit: its unit bench on the netlist, and reset from X
gate:
	@python3 $(SYN_ROOT)/syn/gate/gate.py --work $(SYN_WORK) --build $(abspath $(BUILD))/gate \
	  $(PNR_SELECTED)

# reset from X in Icarus on the netlist of make synth or its units (UNIT), in memory and time limits
GATE_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
GATE_SECONDS ?= 2400
GATE_MEMORY_GIB ?= 14

gate_synth:
	@python3 $(SYN_ROOT)/syn/gate/gate.py --build $(abspath $(BUILD))/gate --netlist $(GATE_NETLIST) \
	  --top $(if $(UNIT),$(UNIT),mk_emb) --seconds $(GATE_SECONDS) --memory-gib $(GATE_MEMORY_GIB)
