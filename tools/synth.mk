# full-size synthesis and timing at the slow corner
BUILD ?= build
OUT = $(BUILD)/synth
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*))
MACRO_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
TOP ?= ysr_top
LIST ?= rtl/ysr_top.f

.PHONY: synth
synth:
	@mkdir -p $(OUT)
	@test -n "$(SLOW_LIBS)" || (echo "synth: no slow-corner libraries under $(PLATFORM_DIR)"; exit 1)
	gatesyn --top $(TOP) $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) --sdc syn/$(TOP).sdc \
	  --threads $(SYNTH_THREADS) --same-polarity --stat $(OUT)/$(TOP).stat -o $(OUT)/$(TOP).v \
	  -f $(LIST) -f rtl/macros.f > $(OUT)/$(TOP).log 2>&1 || (tail -40 $(OUT)/$(TOP).log; exit 1)
	@grep -E "FLOW-04[0-9]" $(OUT)/$(TOP).log || (echo "synth: no timing note in the log"; exit 1)

SYNTH_THREADS ?= 8
