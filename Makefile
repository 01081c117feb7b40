PYTHON ?= python3
BUILD ?= build
TEST_JOBS ?= $(shell nproc 2>/dev/null || echo 4)

include tools/flow.mk

# shipped builds, as top:filelist
BUILDS = ysr_top:rtl/ysr_top.f

.PHONY: all ci lint test elab model mutants mutants-draw synth coverage formal pnr pnr-top regs clean

all: lint test elab

# lint and the gate-level elaboration run beside the suites, and the coverage report and the proofs beside the
# planted faults
ci:
	$(MAKE) --no-print-directory -j3 --output-sync=line lint elab test
	$(MAKE) --no-print-directory -j3 --output-sync=line coverage formal mutants

lint:
	@mkdir -p $(BUILD)/lint
	$(PYTHON) scripts/gen_regs.py --check
	@set -e; for build in $(BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall --top-module $$top lint/waivers.vlt -f $$list; \
	  slang -q --top $$top -f $$list; \
	done

# instrumented builds, whose data and exit status make coverage reports from
COVERAGE_DATA = $(BUILD)/cov_verilator
TEST_STATUS = $(COVERAGE_DATA)/suites.status

test:
	@rm -f $(TEST_STATUS) $(COVERAGE_DATA)/*/coverage_*.dat $(COVERAGE_DATA)/*/coverage_*.tsv
	@mkdir -p $(COVERAGE_DATA)
	@$(PYTHON) dv/run.py --coverage --jobs $(TEST_JOBS) --build-root $(BUILD); \
	status=$$?; echo $$status > $(TEST_STATUS); exit $$status

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "elab $$top"; \
	  $(MAKE) --no-print-directory gate-lint TOP=$$top LIST=$$list; \
	done

gate-lint:
	$(call gate_lint,$(TOP),$(LIST),$(BUILD)/elab/$(TOP).log)

model:
	$(MAKE) -C model

mutants:
	$(PYTHON) scripts/mutants.py run --wall 1800

regs:
	$(PYTHON) scripts/gen_regs.py

synth:
	$(MAKE) -f tools/synth.mk BUILD=$(BUILD)

formal:
	$(PYTHON) formal/run.py --build $(BUILD)/formal

# place and route of the reduced build, outside the per-landing CI
pnr:
	$(MAKE) -k -f tools/pnr.mk BUILD=$(BUILD)

# the reduced top as one netlist: synthesis, reset from an unknown state and the end-to-end test replayed at
# its ports
pnr-top:
	$(MAKE) -k -f tools/pnr.mk pnr-top BUILD=$(BUILD)

# reports on the data of the last make test in the same build folder, and runs the suites first only when
# that run left no status; the report runs even when a suite fails, and fails the target then
coverage:
	@if [ ! -f $(TEST_STATUS) ]; then \
	  $(MAKE) --no-print-directory test || true; \
	fi; \
	test -f $(TEST_STATUS) || { echo "coverage: the suites left no status"; exit 1; }; \
	$(PYTHON) scripts/coverage.py --build-root $(BUILD) --tests-exit $$(cat $(TEST_STATUS))

clean:
	rm -rf $(BUILD)
