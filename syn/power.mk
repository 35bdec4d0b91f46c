POWER_BUILD := $(BUILD)/power
POWER_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
POWER_TB := $(POWER_BUILD)/tb/Vmk_emb
POWER_CYCLES ?= 2000

# each OpenSTA run holds one part of the hierarchy of at most this many cells
POWER_PART_CELLS ?= 400000

.PHONY: power power_activity

power: power_activity
	@test -f $(POWER_NETLIST) || { echo "power: no netlist at $(POWER_NETLIST), run make synth"; exit 1; }
	python3 syn/power.py --build $(POWER_BUILD) --netlist $(POWER_NETLIST) \
	  --libs "$(call SYN_FLOW_VALUE,WC_LIB_FILES)" --sdc syn/constraint.sdc \
	  --part-cells $(POWER_PART_CELLS)

# The traced build of the harness is kept apart from the one that make test uses. It records SAIF
# (toggle counts of every signal), which stays small over any number of cycles.
$(POWER_TB): $(TB_DEPENDS) syn/power_trace.vlt syn/power_trace/verilated_vcd_c.h
	@mkdir -p $(POWER_BUILD)/tb
	verilator --cc --exe --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --trace-saif --trace-underscore --top-module mk_emb syn/power_trace.vlt $(TB_RTL) \
	  -CFLAGS "-std=c++17 -iquote $(CURDIR)/syn/power_trace -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	  -Mdir $(POWER_BUILD)/tb/obj -o $(abspath $(POWER_TB)) $(TB_SOURCES)
	$(MAKE) --no-print-directory -j $(JOBS) -C $(POWER_BUILD)/tb/obj -f Vmk_emb.mk $(TB_OPTIMIZE)

# idle stretch of the idle test, steady stretches of the gather and scatter-add throughput tests
power_activity: $(POWER_TB)
	$(POWER_TB) +test=idle +seed=1 +verilator+rand+reset+2 +half_period=1250 +idle_cycles=$(POWER_CYCLES) \
	  +vcd=$(abspath $(POWER_BUILD))/idle.saif
	$(POWER_TB) +test=perf_fp16_d128 +seed=1 +verilator+rand+reset+2 +half_period=1250 \
	  +trace_cycles=$(POWER_CYCLES) +vcd=$(abspath $(POWER_BUILD))/perf_fp16_d128.saif
	$(POWER_TB) +test=perf_scatter_fp16_d128 +seed=1 +verilator+rand+reset+2 +half_period=1250 \
	  +trace_cycles=$(POWER_CYCLES) +vcd=$(abspath $(POWER_BUILD))/perf_scatter_fp16_d128.saif
