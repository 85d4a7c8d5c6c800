# Additions to the Verilator makefile of a testbench

# Compile the test sequence of the top-level testbench without optimization. Its initial blocks
# become coroutines of over 100,000 lines, which take most of the build time at -Os and run only
# between the events they wait for. The testbench is built with --output-groups 0, so every file
# is compiled on its own and a file is picked when each function it defines belongs to the initial
# blocks. A file that also holds other code keeps the optimization of the design.
SEQUENCE_START := ^VlCoroutine .*_tb_itz_gnss___eval_initial__
FUNCTION_START := ^[A-Za-z].*) {$$
SEQUENCE_OBJS := $(patsubst %.cpp,%.o,$(shell \
  for file in $$(grep -l '$(SEQUENCE_START)' *.cpp 2>/dev/null); do \
    grep '$(FUNCTION_START)' $$file | grep -qv '_eval_initial__' || echo $$file; \
  done))
ifneq ($(SEQUENCE_OBJS),)
$(SEQUENCE_OBJS): private OPT_FAST = -O0
$(SEQUENCE_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
endif

# Compile the design of the top-level testbench at -O2. Split into small functions, it runs
# about 14 % faster than at -Os and still compiles in a few minutes.
ifeq ($(VM_PREFIX),Vtb_itz_gnss)
OPT_FAST := -O2

# Compile the run-time library at -O2 too, and link a position-dependent binary, because the
# scheduler and assertion control calls of the library run several times a cycle
OPT_GLOBAL := -O2
CPPFLAGS += -fno-pie
LDFLAGS += -no-pie
endif
