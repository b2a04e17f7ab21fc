# Read by the Verilator model's make after its own makefile

# Each test procedure becomes a coroutine (up to 130,000 lines in the burst testbench),
# which runs once and takes little of the run time. We compile the files that define nothing but coroutines
# at -O0, which takes about half the time of -Og even without early inlining. The
# design's code keeps OPT_FAST, because the runs are about four times slower without it.
FUNCTION_START := ^[A-Za-z].*) {$$
COROUTINE_CPP := $(shell for file in $(VM_PREFIX)___024root__*.cpp; do \
  grep -q '^VlCoroutine .*{$$' $$file 2> /dev/null \
  && ! grep -v '^VlCoroutine' $$file | grep -q '$(FUNCTION_START)' && echo $$file; done)
COROUTINE_PCH := $(VM_PREFIX)__pch.h.coroutine

# gcc takes a precompiled header only from a compile with the same optimization, so the
# coroutine files get one of their own. The -O0 rides on the header's option, which only
# their compile reads, because a target's CXXFLAGS would also reach the shared header.
$(COROUTINE_CPP:.cpp=.o): VK_PCH_I_FAST = -O0 $(CFG_CXXFLAGS_PCH_I) $(COROUTINE_PCH)
$(COROUTINE_CPP:.cpp=.o): $(COROUTINE_PCH).gch

$(COROUTINE_PCH).gch: $(VK_PCH_H)
	$(CXX) $(OPT_FAST) $(CXXFLAGS) -O0 $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@
