# protocol models; run outside CI with `make model` at the root
BUILD ?= ../build/model
CC ?= cc
CFLAGS = -O2 -mcx16

.PHONY: all descriptor credit credit-short

all: descriptor credit credit-short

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
