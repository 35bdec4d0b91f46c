BUILD ?= build/ci
JOBS ?= $(shell nproc)
TESTS ?=

ASAP7_CELLS := $(basename $(notdir $(shell cat rtl/lib/asap7/models.f)))
WAIVERS := $(wildcard rtl/lint_waivers.vlt)

# the library wrappers stand in as tops until the file list holds the top level
TOPS ?= $(if $(shell grep -s 'mk_emb\.sv' rtl/mk_emb.f),mk_emb,mk_ram_1rw mk_ram_1r1w mk_clock_gate mk_sync_2ff)

FILES_design := -f rtl/mk_emb.f
FILES_simulation := -f rtl/mk_emb.f -f rtl/mk_emb_chk.f
FILES_asap7 := +define+MK_ASAP7 -f rtl/mk_emb.f -f rtl/lib/asap7/models.f

ELAB_CHECKS := hierarchy -check; proc; \
	select -assert-none t:$$*latch* A:src=*mk_clock_gate.sv:* %d; \
	flatten; check -assert

FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD))/flow

.PHONY: ci lint elab test model synth pnr clean

ci: lint elab test

lint:
	@set -e; $(foreach top,$(TOPS),$(foreach build,design simulation asap7, \
	  echo "lint $(top) $(build)"; \
	  verilator --lint-only --quiet -Wall $(WAIVERS) --top-module $(top) $(FILES_$(build)); \
	  slang -q -Werror --top $(top) $(FILES_$(build));))

# slang reports unassigned variables because read_slang ties them to x
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; $(foreach top,$(TOPS), \
	  echo "elab $(top)"; \
	  slang -q -Werror -Wunassigned-variable -Wundriven-port --top $(top) $(FILES_design); \
	  yosys -q -l $(BUILD)/elab/$(top).log \
	    -p 'read_slang --keep-hierarchy --top $(top) $(FILES_design); $(ELAB_CHECKS)'; \
	  yosys -q -l $(BUILD)/elab/$(top)_asap7.log \
	    -p 'read_slang --keep-hierarchy --top $(top) $(FILES_asap7) \
	        $(addprefix --blackboxed-module ,$(ASAP7_CELLS)); $(ELAB_CHECKS)';)

test:
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(TESTS),--tests '$(TESTS)')

model:
	@mkdir -p $(BUILD)/model
	@set -e; for name in read_protocol pipeline; do \
	  rumur --output $(BUILD)/model/$$name.c model/$$name.m; \
	  cc -std=gnu11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

synth:
	$(FLOW) synth

pnr:
	$(FLOW)

clean:
	rm -rf $(BUILD)

-include dv/tb/Makefile.inc
