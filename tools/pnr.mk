BUILD ?= build
PYTHON ?= python3
LAYOUT_OUT = $(BUILD)/pnr
LAYOUT_CORES ?= 4
LAYOUT_CFG ?= ysr_pkg::YsrLayoutCfg
LAYOUT_EXE ?= $(shell command -v laypnr)
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LAYOUT_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM

# units placed and routed, as top:filelist
LAYOUT_UNITS ?= ysr_rf_ingress:rtl/rf_ingress.f ysr_fire_sched:rtl/fire_sched.f ysr_svd_sched:rtl/svd.f \
  ysr_compound:rtl/compound.f ysr_regs:rtl/regs.f ysr_bf_datapath:rtl/bf_datapath.f ysr_dma:rtl/dma.f \
  ysr_delay_gen:rtl/delay_gen.f ysr_rf_store:rtl/rf_ingress.f ysr_pd:rtl/svd.f ysr_gram:rtl/svd.f \
  ysr_jacobi:rtl/jacobi.f

# the libraries that the platform reads at its slow corner, and the macros last
LAYOUT_SLOW_LIBS = $(foreach kind,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(LAYOUT_LIB_DIR)/asap7sc7p5t_$(kind))
LAYOUT_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64
LAYOUT_MACRO_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(LAYOUT_LIB_DIR)/$(macro).lib)
LAYOUT_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
LAYOUT_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

layout_list = $(word 2,$(subst :, ,$(filter $(1):%,$(LAYOUT_UNITS))))
layout_flow = $(MAKE) --no-print-directory --no-keep-going -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(LAYOUT_OUT)/$(1)/flow) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(LAYOUT_CORES) \
  LAYOUT_TOP=$(1) LAYOUT_NETLIST=$(abspath $(LAYOUT_OUT)/$(1)/synth/$(1).v) LAYOUT_DIR=$(abspath pnr)

.PHONY: pnr pnr-synth-% pnr-flow-% pnr-check-% pnr-equiv-% pnr-reset-% pnr-unit-%
pnr: $(foreach unit,$(LAYOUT_UNITS),pnr-unit-$(firstword $(subst :, ,$(unit))))

pnr-unit-%:
	$(MAKE) --no-print-directory -k -f tools/pnr.mk pnr-synth-$* pnr-flow-$* pnr-check-$* pnr-equiv-$* \
	  pnr-reset-$* BUILD=$(BUILD)

# synthesis of the reduced build, with the stages that guide the equivalence check
pnr-synth-%:
	@test -n "$(call layout_list,$*)" || (echo "pnr: $* is not in LAYOUT_UNITS"; exit 1)
	@rm -rf $(LAYOUT_OUT)/$*/synth $(LAYOUT_OUT)/$*/equiv $(LAYOUT_OUT)/$*/reset
	@mkdir -p $(LAYOUT_OUT)/$*/synth $(LAYOUT_OUT)/$*/equiv/in
	gatesyn --top $* -G Cfg=$(LAYOUT_CFG) $(foreach lib,$(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS),--lib $(lib)) \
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
	gatesyn ref --top $* -G Cfg=$(LAYOUT_CFG) $(foreach lib,$(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS),--lib $(lib)) \
	  --findings $(LAYOUT_OUT)/$*/equiv/in/findings.txt -o $(LAYOUT_OUT)/$*/equiv/in/ref.v \
	  -f $(call layout_list,$*) -f rtl/macros.f > $(LAYOUT_OUT)/$*/equiv/ref.log 2>&1 \
	  || (tail -20 $(LAYOUT_OUT)/$*/equiv/ref.log; exit 1)
	cp $(LAYOUT_OUT)/$*/flow/results/asap7/$*/base/6_final.v $(LAYOUT_OUT)/$*/equiv/in/routed.v
	$(PYTHON) tools/eqcheck_job.py $* $(LAYOUT_OUT)/$*/equiv $(LAYOUT_SLOW_LIBS) $(LAYOUT_MACRO_LIBS)
	cd $(LAYOUT_OUT)/$*/equiv && eqcheck --config job.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; echo "equivalence $*: exit $$status"; test $$status -eq 0

# the routed netlist from an unknown state through reset, on the cell models without timing
pnr-reset-%:
	@mkdir -p $(LAYOUT_OUT)/$*/reset
	$(PYTHON) pnr/reset_probe.py testbench $* $(LAYOUT_OUT)/$*/equiv/in/routed.v $(LAYOUT_OUT)/$*/reset/probe_tb.sv
	poppy sim -nospecify --top reset_probe_tb $(LAYOUT_OUT)/$*/reset/probe_tb.sv \
	  $(LAYOUT_OUT)/$*/equiv/in/routed.v pnr/macro_models.sv $(LAYOUT_CELL_MODELS) \
	  > $(LAYOUT_OUT)/$*/reset/sim.log 2>&1 || (tail -20 $(LAYOUT_OUT)/$*/reset/sim.log; exit 1)
	$(PYTHON) pnr/reset_probe.py check $* $(LAYOUT_OUT)/$*/equiv/in/routed.v $(LAYOUT_OUT)/$*/reset/sim.log
