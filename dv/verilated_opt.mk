# Read after the model's own makefile by the make that Verilator runs

# A generated file that defines coroutines and nothing else holds timed
# testbench code, mostly the test bodies, and never the slice's. We compile
# it like a slow-path file, at OPT_SLOW against the slow precompiled header.
# The private keeps these values off the fast header, which is one of its
# prerequisites and must be built at OPT_FAST.
SIM_DEFINITION := ^[A-Za-z].*) {$$
SIM_TIMED_OBJS := $(shell for file in $(addsuffix .cpp,$(VM_CLASSES_FAST)); do \
  if grep -q '^VlCoroutine ' $$file && ! grep '$(SIM_DEFINITION)' $$file \
    | grep -q -v '^VlCoroutine '; then echo $${file%.cpp}.o; fi; done)

ifneq ($(SIM_TIMED_OBJS),)
$(SIM_TIMED_OBJS): private OPT_FAST = $(OPT_SLOW)
$(SIM_TIMED_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(SIM_TIMED_OBJS): $(VK_PCH_H).slow.gch
endif
