# Added to the makefile of each Verilator build of the testbench (make test, make converge)

# The testbench's initial block, with every test task inlined into it, becomes coroutines of
# 50,000 lines and more that Verilator cannot split. gcc took over 30 minutes on them at -Os and
# over 20 at -O1. We compile every file that defines nothing but such coroutines and their
# trigger helpers at -O0, which takes a few minutes and leaves the RTL's code at the build's own
# level. Such a file cannot use the precompiled header of the other files, whose options differ.
TB_COROUTINE_OBJS := $(patsubst %.cpp,%.o,$(shell \
  for file in $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)___024root__*.cpp)); do \
    grep -E '^[A-Za-z].*[{]$$' $$file | grep -qvE '___eval_initial__TOP__Vtiming|____VbeforeTrig_' && continue; \
    grep -qE '___eval_initial__TOP__Vtiming' $$file && echo $$file; \
  done))

$(TB_COROUTINE_OBJS): private override OPT_FAST = -O0
$(TB_COROUTINE_OBJS): private override VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
