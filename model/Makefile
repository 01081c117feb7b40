# protocol models; run outside CI with `make model` at the root
BUILD ?= ../build/model
CC ?= cc
CFLAGS = -O2 -mcx16

.PHONY: all descriptor credit credit-preempt credit-short credit-stuck

all: descriptor credit credit-preempt credit-short credit-stuck

$(BUILD):
	mkdir -p $(BUILD)

descriptor: | $(BUILD)
	rumur descriptor.m -o $(BUILD)/descriptor.c
	$(CC) $(CFLAGS) -o $(BUILD)/descriptor $(BUILD)/descriptor.c -lpthread
	$(BUILD)/descriptor

credit: | $(BUILD)
	rumur credit.m -o $(BUILD)/credit.c
	$(CC) $(CFLAGS) -o $(BUILD)/credit $(BUILD)/credit.c -lpthread
	$(BUILD)/credit

# a ring below one ensemble must deadlock; the model has to find it
credit-short: | $(BUILD)
	sed -e 's/^  RING: .*/  RING: 1;/' -e 's/^  STOPS: .*/  STOPS: false;/' -e 's/^  KILLS: .*/  KILLS: false;/' \
	  credit.m > $(BUILD)/credit_short.m
	rumur $(BUILD)/credit_short.m -o $(BUILD)/credit_short.c
	$(CC) $(CFLAGS) -o $(BUILD)/credit_short $(BUILD)/credit_short.c -lpthread
	! $(BUILD)/credit_short > $(BUILD)/credit_short.log
	grep -q -i deadlock $(BUILD)/credit_short.log

# a ring of N + H frames with suspended jobs and neither stops nor kills, which would end any stall
credit-preempt: | $(BUILD)
	sed -e 's/^  STOPS: .*/  STOPS: false;/' -e 's/^  KILLS: .*/  KILLS: false;/' credit.m > $(BUILD)/credit_preempt.m
	rumur $(BUILD)/credit_preempt.m -o $(BUILD)/credit_preempt.c
	$(CC) $(CFLAGS) -o $(BUILD)/credit_preempt $(BUILD)/credit_preempt.c -lpthread
	$(BUILD)/credit_preempt

# a suspended job that is selected only beside a ready ensemble of its own must starve; the model has to find it
credit-stuck: | $(BUILD)
	sed -e 's/^  STOPS: .*/  STOPS: false;/' -e 's/^  KILLS: .*/  KILLS: false;/' \
	  -e 's/^  SUSPENDED_SELECTABLE: .*/  SUSPENDED_SELECTABLE: false;/' credit.m > $(BUILD)/credit_stuck.m
	rumur $(BUILD)/credit_stuck.m -o $(BUILD)/credit_stuck.c
	$(CC) $(CFLAGS) -o $(BUILD)/credit_stuck $(BUILD)/credit_stuck.c -lpthread
	! $(BUILD)/credit_stuck > $(BUILD)/credit_stuck.log
	grep -q 'liveness property "ensembles get filtered" violated' $(BUILD)/credit_stuck.log
