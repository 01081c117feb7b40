BUILD ?= build
PYTHON ?= python3
LAYOUT_OUT = $(BUILD)/pnr
LAYOUT_CORES ?= 4
LAYOUT_CFG ?= ysr_pkg::YsrLayoutCfg
# units that take a configuration of their own, as top=configuration
LAYOUT_UNIT_CFGS ?= ysr_gram=ysr_pkg::YsrLayoutGramCfg
LAYOUT_EXE ?= $(shell command -v laypnr)
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LAYOUT_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM

# units placed and routed, as top:filelist, the longest first so that a parallel run ends soonest
LAYOUT_UNITS ?= ysr_eigensolver:rtl/jacobi.f ysr_pd:rtl/svd.f ysr_gram:rtl/svd.f ysr_bf_datapath:rtl/bf_datapath.f \
  ysr_delay_gen:rtl/delay_gen.f ysr_dma:rtl/dma.f ysr_regs:rtl/regs.f ysr_compound:rtl/compound.f \
  ysr_rf_store:rtl/rf_ingress.f ysr_svd_sched:rtl/svd.f ysr_fire_sched:rtl/fire_sched.f \
  ysr_rf_ingress:rtl/rf_ingress.f

# units that keep a target of their own but are left out of make pnr; ysr_eigensolver lays out the solver
# with its store, whose port bits are internal nets there
LAYOUT_OWN_UNITS ?= ysr_jacobi:rtl/jacobi.f

# the libraries that the platform reads at its slow corner, and the macros last
LAYOUT_SLOW_LIBS = $(foreach kind,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(LAYOUT_LIB_DIR)/asap7sc7p5t_$(kind))
LAYOUT_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
LAYOUT_MACRO_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(LAYOUT_LIB_DIR)/$(macro).lib)
LAYOUT_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
LAYOUT_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

layout_list = $(word 2,$(subst :, ,$(filter $(1):%,$(LAYOUT_UNITS) $(LAYOUT_OWN_UNITS))))
layout_cfg = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(LAYOUT_UNIT_CFGS))),$(LAYOUT_CFG))
layout_flow = $(MAKE) --no-print-directory --no-keep-going -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(LAYOUT_OUT)/$(1)/flow) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) \
  LAYOUT_TOP=$(1) LAYOUT_NETLIST=$(abspath $(LAYOUT_OUT)/$(1)/synth/$(1).v) LAYOUT_DIR=$(abspath pnr)

.PHONY: pnr pnr-synth-% pnr-flow-% pnr-check-% pnr-equiv-% pnr-reset-% pnr-unit-%
pnr: $(foreach unit,$(LAYOUT_UNITS),pnr-unit-$(firstword $(subst :, ,$(unit))))

# a unit's steps run in turn even under make -j, because each reads what the one before wrote
pnr-unit-%:
	$(MAKE) -j1 --no-print-directory -k -f tools/pnr.mk pnr-synth-$* pnr-flow-$* pnr-check-$* pnr-equiv-$* \
	  pnr-reset-$* BUILD=$(BUILD)

# synthesis of the reduced build, with the stages that guide the equivalence check
pnr-synth-%:
	@test -n "$(call layout_list,$*)" || (echo "pnr: $* is in neither LAYOUT_UNITS nor LAYOUT_OWN_UNITS"; exit 1)
	@rm -rf $(LAYOUT_OUT)/$*/synth $(LAYOUT_OUT)/$*/equiv $(LAYOUT_OUT)/$*/reset
	@mkdir -p $(LAYOUT_OUT)/$*/synth $(LAYOUT_OUT)/$*/equiv/in
	gatesyn --top $* -G Cfg=$(call layout_cfg,$*) $(foreach lib,$(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS),--lib $(lib)) \
	  --sdc pnr/constraint.sdc $(foreach cell,$(LAYOUT_DONT_USE),--dont-use '$(cell)') \
	  --threads $(LAYOUT_CORES) --same-polarity --stages $(LAYOUT_OUT)/$*/equiv/in/stages \
	  --stat $(LAYOUT_OUT)/$*/synth/$*.stat -o $(LAYOUT_OUT)/$*/synth/$*.v \
	  -f $(call layout_list,$*) -f rtl/macros.f > $(LAYOUT_OUT)/$*/synth/$*.log 2>&1 \
	  || (tail -20 $(LAYOUT_OUT)/$*/synth/$*.log; exit 1)
	@grep "FLOW-04[026]" $(LAYOUT_OUT)/$*/synth/$*.log || (echo "pnr: no timing note in the synthesis log"; exit 1)

# place and route from the netlist above; every run starts again from the floorplan
pnr-flow-%:
	@test -n "$(LAYOUT_EXE)" || (echo "pnr: laypnr is not on PATH"; exit 1)
	@test -f "$(FLOW_HOME)/Makefile" || (echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1)
	@rm -rf $(LAYOUT_OUT)/$*/flow
	@mkdir -p $(LAYOUT_OUT)/$*/flow
	@date +%s > $(LAYOUT_OUT)/$*/flow/start
	$(call layout_flow,$*) PRE_FLOORPLAN_TCL=$(abspath tools/align_port_clocks.tcl) finish \
	  > $(LAYOUT_OUT)/$*/flow/make.log 2>&1 || (tail -30 $(LAYOUT_OUT)/$*/flow/make.log; exit 1)
	@date +%s > $(LAYOUT_OUT)/$*/flow/end

pnr-check-%:
	$(PYTHON) pnr/check_layout.py $(LAYOUT_OUT)/$*/flow $* --out $(LAYOUT_OUT)/$*/layout.json

# equivalence of the routed netlist; the checker wants its inputs one folder below where it runs
pnr-equiv-%:
	@mkdir -p $(LAYOUT_OUT)/$*/equiv/in
	gatesyn ref --top $* -G Cfg=$(call layout_cfg,$*) $(foreach lib,$(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS),--lib $(lib)) \
	  --findings $(LAYOUT_OUT)/$*/equiv/in/findings.txt -o $(LAYOUT_OUT)/$*/equiv/in/ref.v \
	  -f $(call layout_list,$*) -f rtl/macros.f > $(LAYOUT_OUT)/$*/equiv/ref.log 2>&1 \
	  || (tail -20 $(LAYOUT_OUT)/$*/equiv/ref.log; exit 1)
	cp $(LAYOUT_OUT)/$*/flow/results/asap7/$*/base/6_final.v $(LAYOUT_OUT)/$*/equiv/in/routed.v
	$(PYTHON) tools/eqcheck_job.py $* $(LAYOUT_OUT)/$*/equiv $(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS)
	cd $(LAYOUT_OUT)/$*/equiv && eqcheck --config job.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; echo "equivalence $*: exit $$status"; test $$status -eq 0

# the routed netlist from an unknown state through reset, on the cell models without timing; RESET_NETLIST
# takes another netlist of the unit
reset_netlist = $(or $(RESET_NETLIST),$(LAYOUT_OUT)/$(1)/equiv/in/routed.v)

pnr-reset-%:
	@mkdir -p $(LAYOUT_OUT)/$*/reset
	$(PYTHON) pnr/reset_probe.py testbench $* $(call reset_netlist,$*) $(LAYOUT_OUT)/$*/reset/probe_tb.sv
	poppy sim -nospecify --top reset_probe_tb $(LAYOUT_OUT)/$*/reset/probe_tb.sv \
	  $(call reset_netlist,$*) pnr/macro_models.sv $(LAYOUT_CELL_MODELS) \
	  > $(LAYOUT_OUT)/$*/reset/sim.log 2>&1 || (tail -20 $(LAYOUT_OUT)/$*/reset/sim.log; exit 1)
	$(PYTHON) pnr/reset_probe.py check $* $(call reset_netlist,$*) $(LAYOUT_OUT)/$*/reset/sim.log

# the reduced top as a whole, from its synthesized netlist, which is too large to lay out
TOP_OUT = $(LAYOUT_OUT)/ysr_top
TOP_NETLIST = $(TOP_OUT)/synth/ysr_top.v
TOP_CORES ?= 3
TOP_TEST ?= EndToEnd
TOP_TEST_MINUTES ?= 120
TOP_TEST_MEMORY_GB ?= 16
TOP_PROGRESS_CYCLES ?= 1000
TOP_RATE_CYCLES ?= 20000

.PHONY: pnr-top pnr-top-synth pnr-top-reset pnr-top-rate pnr-top-test pnr-top-record pnr-top-replay-rtl \
  pnr-top-replay
pnr-top:
	$(MAKE) -j1 --no-print-directory -k -f tools/pnr.mk pnr-top-synth pnr-top-reset pnr-top-rate pnr-top-record \
	  pnr-top-replay-rtl pnr-top-replay BUILD=$(BUILD)

pnr-top-synth:
	$(MAKE) --no-print-directory -f tools/pnr.mk pnr-synth-ysr_top LAYOUT_UNITS=ysr_top:rtl/ysr_top.f \
	  LAYOUT_CORES=$(TOP_CORES) BUILD=$(BUILD)

pnr-top-reset:
	$(MAKE) --no-print-directory -f tools/pnr.mk pnr-reset-ysr_top LAYOUT_UNITS=ysr_top:rtl/ysr_top.f \
	  RESET_NETLIST=$(TOP_NETLIST) BUILD=$(BUILD)

# pace of the netlist out of reset with idle inputs, from two runs that differ only in their length, so that
# the compile drops out
pnr-top-rate:
	@test -f $(TOP_NETLIST) || (echo "pnr: no netlist of ysr_top, run pnr-top-synth"; exit 1)
	@rm -rf $(TOP_OUT)/rate
	@mkdir -p $(TOP_OUT)/rate
	$(PYTHON) pnr/reset_probe.py testbench ysr_top $(TOP_NETLIST) $(TOP_OUT)/rate/short_tb.sv
	$(PYTHON) pnr/reset_probe.py testbench ysr_top $(TOP_NETLIST) $(TOP_OUT)/rate/long_tb.sv --cycles $(TOP_RATE_CYCLES)
	@set -e; for length in short long; do \
	  date +%s.%N > $(TOP_OUT)/rate/$$length.start; \
	  poppy sim -nospecify --threads $(TOP_CORES) --top reset_probe_tb $(TOP_OUT)/rate/$${length}_tb.sv \
	    $(TOP_NETLIST) pnr/macro_models.sv $(LAYOUT_CELL_MODELS) > $(TOP_OUT)/rate/$$length.log 2>&1; \
	  date +%s.%N > $(TOP_OUT)/rate/$$length.end; \
	  grep -q "probe end" $(TOP_OUT)/rate/$$length.log; \
	done
	@cat $(TOP_OUT)/rate/short.start $(TOP_OUT)/rate/short.end $(TOP_OUT)/rate/long.start $(TOP_OUT)/rate/long.end | \
	  awk -v cycles=$(TOP_RATE_CYCLES) '{ t[NR] = $$1 } END { extra = (t[4] - t[3]) - (t[2] - t[1]); \
	  printf "ysr_top netlist: short run %.1f s, long run %.1f s, %.1f cycles/s over %d idle cycles\n", \
	  t[2] - t[1], t[4] - t[3], (cycles - 2) / extra, cycles - 2 }' | tee $(TOP_OUT)/rate/rate.txt

# the top-level test on the netlist from x; the test reads its sizes from the BUILD register and checks them
# against the layout build. The address space is capped so that a run that outgrows a shared machine fails by
# itself rather than through the kernel's out-of-memory killer, which may pick another job.
pnr-top-test:
	@test -f $(TOP_NETLIST) || (echo "pnr: no netlist of ysr_top, run pnr-top-synth"; exit 1)
	@rm -rf $(TOP_OUT)/test
	@mkdir -p $(TOP_OUT)/test
	@printf '%s\n' rtl/ysr_pkg.sv dv/top/ysr_top_tb.sv $(abspath $(TOP_NETLIST)) pnr/macro_models.sv \
	  $(LAYOUT_CELL_MODELS) > $(TOP_OUT)/test/netlist_tb.f
	ulimit -v $$(( $(TOP_TEST_MEMORY_GB) * 1048576 )); \
	YSR_TOP_BUILD=layout YSR_PROGRESS_CYCLES=$(TOP_PROGRESS_CYCLES) \
	  $(PYTHON) tools/poppy_run.py top --testcase $(TOP_TEST) --filelist $(TOP_OUT)/test/netlist_tb.f \
	  --no-parameters --four-state --option=-nospecify --option=-DYSR_NETLIST --option="--threads $(TOP_CORES)" \
	  --build-dir $(TOP_OUT)/test --timeout-minutes $(TOP_TEST_MINUTES) > $(TOP_OUT)/test/verdict.txt 2>&1; \
	  status=$$?; cat $(TOP_OUT)/test/verdict.txt; grep -h "progress:" $(TOP_OUT)/test/test_*.log | tail -1; \
	  exit $$status

# EndToEnd on the RTL of the layout build in Verilator, with every port of ysr_top written once a cycle at the
# falling clock edge; the netlist is then run from this record without cocotb
TOP_RECORD = $(BUILD)/verilator/top_layout_record/end_to_end.rec
TOP_PLANTED_FIELD ?= m_axi_wdata
TOP_PLANTED_AFTER ?= 5000

pnr-top-record:
	$(PYTHON) dv/run.py top_layout_record --build-root $(BUILD)
	@tail -1 $(TOP_RECORD) | grep "^# end " || (echo "pnr: the record of EndToEnd has no end line"; exit 1)
	@echo "record: $$(grep -vc '^#' $(TOP_RECORD)) cycles, $$(stat -c %s $(TOP_RECORD)) bytes in $(TOP_RECORD)"

# folder, record and sources; poppy exits 1 on the replay's $$error
top_replay = /usr/bin/time -f "replay run: %e s, peak %M kB" -o $(1)/usage.txt \
  poppy sim --timescale 1ns/1ps --top ysr_top_replay_tb $(3) +ysr_record=$(abspath $(2)) > $(1)/sim.log 2>&1
TOP_REPLAY_RTL = -DYSR_LAYOUT_BUILD -f rtl/ysr_top.f dv/top/ysr_top_replay_tb.sv

# the replay against its own record on the RTL, then three broken copies of the record that must each fail:
# one recorded output changed, the end cut off, and no file at all
pnr-top-replay-rtl:
	@test -f $(TOP_RECORD) || (echo "pnr: no record of EndToEnd, run pnr-top-record"; exit 1)
	@rm -rf $(TOP_OUT)/replay_rtl
	@mkdir -p $(TOP_OUT)/replay_rtl/own $(TOP_OUT)/replay_rtl/planted $(TOP_OUT)/replay_rtl/short \
	  $(TOP_OUT)/replay_rtl/missing
	$(call top_replay,$(TOP_OUT)/replay_rtl/own,$(TOP_RECORD),$(TOP_REPLAY_RTL)) \
	  || (tail -30 $(TOP_OUT)/replay_rtl/own/sim.log; exit 1)
	@grep "^replay" $(TOP_OUT)/replay_rtl/own/sim.log; cat $(TOP_OUT)/replay_rtl/own/usage.txt
	$(PYTHON) dv/top/plant_record.py $(TOP_RECORD) $(TOP_OUT)/replay_rtl/planted/planted.rec \
	  --field $(TOP_PLANTED_FIELD) --after $(TOP_PLANTED_AFTER) | tee $(TOP_OUT)/replay_rtl/planted/planted.txt
	! $(call top_replay,$(TOP_OUT)/replay_rtl/planted,$(TOP_OUT)/replay_rtl/planted/planted.rec,$(TOP_REPLAY_RTL))
	@cycle=$$(awk '{ print $$3 }' $(TOP_OUT)/replay_rtl/planted/planted.txt); \
	  grep "^replay" $(TOP_OUT)/replay_rtl/planted/sim.log; \
	  grep -q "mismatch in cycle $$cycle on $(TOP_PLANTED_FIELD):" $(TOP_OUT)/replay_rtl/planted/sim.log \
	  || (echo "pnr: the planted change in cycle $$cycle was not reported"; exit 1)
	head -n -100 $(TOP_RECORD) > $(TOP_OUT)/replay_rtl/short/short.rec
	! $(call top_replay,$(TOP_OUT)/replay_rtl/short,$(TOP_OUT)/replay_rtl/short/short.rec,$(TOP_REPLAY_RTL))
	@grep "cut short" $(TOP_OUT)/replay_rtl/short/sim.log || (echo "pnr: the short record was not refused"; exit 1)
	! $(call top_replay,$(TOP_OUT)/replay_rtl/missing,$(TOP_OUT)/replay_rtl/missing/none.rec,$(TOP_REPLAY_RTL))
	@grep "cannot read" $(TOP_OUT)/replay_rtl/missing/sim.log || (echo "pnr: the missing record was not refused"; exit 1)

# the netlist from X on the cell models without timing
pnr-top-replay:
	@test -f $(TOP_NETLIST) || (echo "pnr: no netlist of ysr_top, run pnr-top-synth"; exit 1)
	@test -f $(TOP_RECORD) || (echo "pnr: no record of EndToEnd, run pnr-top-record"; exit 1)
	@rm -rf $(TOP_OUT)/replay
	@mkdir -p $(TOP_OUT)/replay
	$(call top_replay,$(TOP_OUT)/replay,$(TOP_RECORD),-nospecify --threads $(TOP_CORES) rtl/ysr_pkg.sv \
	  dv/top/ysr_top_replay_tb.sv $(TOP_NETLIST) pnr/macro_models.sv $(LAYOUT_CELL_MODELS)); \
	  status=$$?; grep "^replay" $(TOP_OUT)/replay/sim.log | head -25; cat $(TOP_OUT)/replay/usage.txt; \
	  test $$status -eq 0 || (tail -5 $(TOP_OUT)/replay/sim.log; exit 1)
