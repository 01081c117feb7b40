# tool bindings of the flow; the Makefile at the root includes this file and never names a tool itself

GATE_LINT = gatesyn lint --rules chip --no-latches --ours syn/macro_cells.sv --empty-blackboxes
SYNTH = gatesyn
SYNTH_THREADS ?= 8
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_SLOW_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/*RVT_SS*.lib*))

# gate-level lint: latches, loops, undriven and multiply driven nets are refused
define gate_lint
	$(GATE_LINT) --top $(1) -f $(2) -f rtl/macros.f > $(3) 2>&1 || (cat $(3); exit 1)
	@grep -q "^generated-by: gatesyn" $(3) || (echo "elab: no verdict in $(3)"; exit 1)
endef

SIM_TOOL_VERSION = $(shell gatesyn --version 2>/dev/null | head -1)

# the unit and top-level suites on the team simulator; the default goal stays the Makefile's
flow_goal := $(.DEFAULT_GOAL)
.PHONY: test-team-sim
test-team-sim:
	$(PYTHON) dv/run.py --sim poppy
.DEFAULT_GOAL := $(flow_goal)
