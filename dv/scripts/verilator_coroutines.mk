# Read by the Verilator model's make after its own makefile

# The burst tests become coroutines of up to 130,000 lines each, and
# gcc's early inliner makes -Og spend most of their compile time on SSA updates.
# We turn it off for the files that define nothing but coroutines. The design's
# code keeps it, because the runs are about four times slower without it.
FUNCTION_START := ^[A-Za-z].*) {$$
COROUTINE_CPP := $(shell for file in $(VM_PREFIX)___024root__*.cpp; do \
  grep -q '^VlCoroutine .*{$$' $$file 2> /dev/null \
  && ! grep -v '^VlCoroutine' $$file | grep -q '$(FUNCTION_START)' && echo $$file; done)
$(COROUTINE_CPP:.cpp=.o): CXXFLAGS += -fno-early-inlining
