BUILD ?= build/ci
JOBS ?= $(shell nproc)
TESTS ?=
MODEL_THREADS ?= 2

ASAP7_CELLS := $(basename $(notdir $(shell cat rtl/lib/asap7/models.f)))
BLACKBOXES := $(addprefix --blackboxed-module ,$(ASAP7_CELLS))
WAIVERS := $(wildcard rtl/lint_waivers.vlt)

# the library wrappers stand in as tops until the file list holds the top level
TOPS ?= $(if $(shell grep -s 'mk_emb\.sv' rtl/mk_emb.f),mk_emb,mk_ram_1rw mk_ram_1r1w mk_clock_gate mk_sync_2ff)

FILES_design := -f rtl/mk_emb.f
FILES_simulation := -f rtl/mk_emb.f -f rtl/mk_emb_chk.f
FILES_asap7 := +define+MK_ASAP7 -f rtl/mk_emb.f -f rtl/lib/asap7/models.f

ELAB_CHECKS := hierarchy -check; proc; \
	select -assert-none t:$$*latch* A:src=*mk_clock_gate.sv:* %d; \
	flatten; check -assert

# each build of each top is one job, so that lint and elab run in parallel
LINT_JOBS := $(foreach top,$(TOPS),$(foreach build,design simulation asap7,lint/$(top)/$(build)))
ELAB_JOBS := $(foreach top,$(TOPS),$(foreach build,slang design asap7,elab/$(top)/$(build)))

.PHONY: ci checks harness lint elab lint-done elab-done test coverage mutants model formal clean

# One make runs every check, and the test and mutant runners take their processes from its
# jobserver, so lint, elab and every Verilator build share the JOBS slots. The top-level
# harness build is the longest chain, so under make ci the runners start only after it. Lint,
# elab and the models run beside its verilation, and its compile then takes every slot they
# leave instead of sharing them with the proof tasks and the mutant copies. The two runners
# then bid for each free slot with the expected chain of their next job (MK_SLOT_BIDS).
ci:
	+@rm -rf $(abspath $(BUILD))/bids; MK_CI_START=$$(date +%s) MK_SLOT_BIDS=$(abspath $(BUILD))/bids \
	  $(MAKE) --no-print-directory --keep-going -j$(JOBS) --output-sync=target checks HARNESS_FIRST=harness

checks: test mutants model lint-done elab-done

test mutants: | $(HARNESS_FIRST)

# each step reports its own time and, under make ci, when it ended
STEP_START = start=$$(date +%s)
STEP_END = echo "$@: $$(( $$(date +%s) - start )) s$${MK_CI_START:+, done $$(( $$(date +%s) - MK_CI_START )) s into make ci}"

lint-done: $(LINT_JOBS)
	@echo "lint: every build passed$${MK_CI_START:+, done $$(( $$(date +%s) - MK_CI_START )) s into make ci}"

elab-done: $(ELAB_JOBS)
	@echo "elab: every build passed$${MK_CI_START:+, done $$(( $$(date +%s) - MK_CI_START )) s into make ci}"

lint:
	+@$(MAKE) --no-print-directory -j$(JOBS) $(LINT_JOBS)

elab:
	+@$(MAKE) --no-print-directory -j$(JOBS) $(ELAB_JOBS)

lint/%:
	@echo "lint $(subst /, ,$*)"
	@verilator --lint-only --quiet -Wall $(WAIVERS) --top-module $(word 1,$(subst /, ,$*)) \
	  $(FILES_$(word 2,$(subst /, ,$*)))
	@slang -q -Werror --top $(word 1,$(subst /, ,$*)) $(FILES_$(word 2,$(subst /, ,$*)))

# slang reports unassigned variables because read_slang ties them to x
elab/%/slang:
	@echo "elab $* slang"
	@slang -q -Werror -Wunassigned-variable -Wundriven-port --top $* $(FILES_design)

elab/%/design:
	@echo "elab $* design"
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang --keep-hierarchy --top $* $(FILES_design); $(ELAB_CHECKS)'

elab/%/asap7:
	@echo "elab $* asap7"
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/$*_asap7.log \
	  -p 'read_slang --keep-hierarchy --top $* $(FILES_asap7) $(BLACKBOXES); $(ELAB_CHECKS)'

# The harness with coverage, as the test runner builds it. A failed build does not hold back
# the runners, because the test runner builds it again and fails every top-level test.
harness:
	@mkdir -p $(BUILD)/logs
	+@$(STEP_START); $(MAKE) --no-print-directory tb BUILD=$(abspath $(BUILD)) TB_COVERAGE=1 \
	  > $(BUILD)/logs/harness.log 2>&1 || { tail -20 $(BUILD)/logs/harness.log; \
	  echo "harness: build failed, see $(BUILD)/logs/harness.log"; }; $(STEP_END)

# every test and unit bench runs with coverage and the check named coverage ends the run
test:
	+@$(STEP_START); python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage \
	  $(if $(TESTS),--tests '$(TESTS)') || exit 1; $(STEP_END)

coverage:
	+@$(STEP_START); python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage || exit 1; \
	  python3 dv/coverage/check.py --data $(BUILD)/coverage --annotate > /dev/null || exit 1; $(STEP_END)

mutants:
	+@$(STEP_START); python3 dv/mutants/run.py --build $(BUILD) --jobs $(JOBS) || exit 1; $(STEP_END)

model:
	@mkdir -p $(BUILD)/model
	@$(STEP_START); set -e; for name in read_protocol pipeline update_protocol update_pipeline run_protocol run_pipeline; do \
	  rumur --threads $(MODEL_THREADS) --output $(BUILD)/model/$$name.c model/$$name.m; \
	  cc -std=gnu11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || { tail -30 $(BUILD)/model/$$name.log; exit 1; }; \
	  grep -q "No error found" $(BUILD)/model/$$name.log || { tail -30 $(BUILD)/model/$$name.log; exit 1; }; \
	  grep -E "states|No error" $(BUILD)/model/$$name.log | tail -3; \
	done; $(STEP_END)

# the reorder-buffer and update-table proofs, one sby task per invariant group, their covers and a
# bounded run of the reorder buffer's rows group. make test runs the same tasks as entries
# named formal_<task> and formal_update_<task>, so that make ci runs each once.
formal:
	+@$(STEP_START); python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --tests formal || exit 1; \
	  $(STEP_END)

clean:
	rm -rf $(BUILD)

-include dv/tb/Makefile.inc
include syn/syn.mk
-include syn/power.mk
