# read after the generated makefile of the engine testbench model

# The test processes are coroutines of some 50,000 lines in all, which g++ takes minutes to
# optimize while the rest of the model compiles beside it. Their files are built without
# optimization, which costs little run time because the design's evaluation lies elsewhere.
ENGINE_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l -F '___eval_initial__TOP__Vtiming' \
  $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null))

$(ENGINE_PROCESS_OBJS): OPT_FAST := -O0
$(ENGINE_PROCESS_OBJS): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
