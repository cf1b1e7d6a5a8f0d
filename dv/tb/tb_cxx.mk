# read after the generated makefile of the top-level and engine testbench models

# design code
OPT_FAST := -O1
OPT_SLOW := -O0

# Every test task is inlined into one initial-block coroutine of some 270,000 lines, which g++
# takes many minutes to optimize. The files that hold testbench processes are built without
# optimization, which costs little run time because the design's evaluation lies elsewhere.
TB_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l -F '___eval_initial__TOP__Vtiming' \
  $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null))

$(TB_PROCESS_OBJS): OPT_FAST := -O0
$(TB_PROCESS_OBJS): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
