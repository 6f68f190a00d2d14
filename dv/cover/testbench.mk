# TESTBENCH PROCESSES AT -O0
# The timed processes of the testbench are coroutines of up to 50,000 lines of C++, which gcc
# compiles far more slowly at -O1 than the model's evaluation code.
# Each file that defines one is compiled at the slow files' level with their precompiled header.
# The settings are private, so the fast header that the pattern rule still lists keeps its own,
# and the level overrides the one that run_coverage.py gives on the make command line.
TESTBENCH_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine ' $(VK_OBJS_FAST:.o=.cpp)))

$(TESTBENCH_OBJS): private override OPT_FAST = $(OPT_SLOW)
$(TESTBENCH_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TESTBENCH_OBJS): $(VK_PCH_H).slow.gch
