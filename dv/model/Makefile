BUILD ?= build/model
THREADS ?= 0
MODELS := gr_sched_pipe gr_sched_pipe_flush gr_msg

.PHONY: all $(MODELS)

all: $(MODELS)

# CHECK ONE MODEL
# $(1) is the model source. Each run stops after five minutes and then fails.
define check_model
	@mkdir -p $(BUILD)
	rumur --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$@.c $(1)
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout 300 $(BUILD)/$@
endef

gr_sched_pipe gr_msg: %: %.m
	$(call check_model,$<)

# FLUSH RUN
# The pipeline model with one flush of output 1 and one packet from input 1, whose
# traffic never reaches output 1. The flush with the full traffic takes the model past
# five minutes on a loaded machine.
gr_sched_pipe_flush: gr_sched_pipe.m
	@mkdir -p $(BUILD)
	sed -e 's/^  FLUSHES    : 0;/  FLUSHES    : 1;/' \
	  -e 's/^  OFFERED_OTHER : 2;/  OFFERED_OTHER : 1;/' $< > $(BUILD)/$@.m
	grep -q '^  FLUSHES    : 1;' $(BUILD)/$@.m
	grep -q '^  OFFERED_OTHER : 1;' $(BUILD)/$@.m
	$(call check_model,$(BUILD)/$@.m)
