# Verilator cannot split one function over files, so the testbench's initial blocks become one
# coroutine of several megabytes. It runs only between test steps, so it is compiled like the slow
# files, which takes minutes off the build and adds little to the run.
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +4M))

ifneq ($(LARGE_OBJS),)
$(LARGE_OBJS): override OPT_FAST := $(OPT_SLOW)
$(LARGE_OBJS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(LARGE_OBJS): $(VK_PCH_H).slow.gch
endif
