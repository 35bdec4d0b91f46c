POWER_BUILD := $(BUILD)/power
POWER_FLOW_ARGS ?=
POWER_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(POWER_BUILD))/flow $(POWER_FLOW_ARGS)
POWER_NETLIST := $(POWER_BUILD)/flow/results/asap7/mk_emb/base/1_2_yosys.v
POWER_TB := $(POWER_BUILD)/tb/Vmk_emb
POWER_CYCLES ?= 2000

.PHONY: power power_netlist power_activity

power: power_netlist power_activity
	$(POWER_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' > $(POWER_BUILD)/libs.txt
	python3 syn/power.py --build $(POWER_BUILD) --netlist $(POWER_NETLIST) \
	  --libs $(POWER_BUILD)/libs.txt --sdc syn/constraint.sdc --cycles $(POWER_CYCLES)

power_netlist:
	$(POWER_FLOW) synth

# the traced build of the harness is kept apart from the one that make test uses
$(POWER_TB): $(TB_DEPENDS) syn/power_trace.vlt
	@mkdir -p $(POWER_BUILD)/tb
	verilator --cc --exe --build -j $(JOBS) --assert --x-initial unique --x-assign unique -Wno-fatal \
	  --trace --trace-underscore --top-module mk_emb syn/power_trace.vlt $(TB_RTL) \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	  -Mdir $(POWER_BUILD)/tb/obj -o $(abspath $(POWER_TB)) $(TB_SOURCES)

# idle stretch of the idle test, steady stretch of the throughput test
power_activity: $(POWER_TB)
	$(POWER_TB) +test=idle +seed=1 +verilator+rand+reset+2 +half_period=1250 +idle_cycles=$(POWER_CYCLES) \
	  +vcd=$(abspath $(POWER_BUILD))/idle.vcd
	$(POWER_TB) +test=perf_fp16_d128 +seed=1 +verilator+rand+reset+2 +half_period=1250 +trace_cycles=$(POWER_CYCLES) \
	  +vcd=$(abspath $(POWER_BUILD))/perf_fp16_d128.vcd
