# Additions to the Verilator makefile of a testbench

# Compile the test sequence of the top-level testbench without optimization. Its initial blocks
# become one coroutine of over 100,000 lines, which takes most of the build time at -Os and runs
# only between the events it waits for.
SEQUENCE_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine .*_tb_itz_gnss___eval_initial__' *.cpp 2>/dev/null))
ifneq ($(SEQUENCE_OBJS),)
$(SEQUENCE_OBJS): private OPT_FAST = -O0
$(SEQUENCE_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
endif
