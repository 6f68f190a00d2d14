BUILD ?= build/model
THREADS ?= 0
MODELS := gr_sched_pipe gr_msg

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS):
	@mkdir -p $(BUILD)
	rumur --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$@.c $@.m
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout 300 $(BUILD)/$@
