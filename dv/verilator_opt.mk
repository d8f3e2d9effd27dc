# -----------------------------------------------------------------------------
# verilator_opt.mk : optimization of the system testbench's Verilator build
# -----------------------------------------------------------------------------

# Read by the model's own make after its generated makefile. The model runs
# about six times faster at -O1 than at -O0. Each of the two sequential
# functions of the VMEM macros fills a file of over 50 MB, which took several
# minutes at -O1 and little of the run time, so the files above 20 MB stay
# at -O0. They include the header itself, because a precompiled header is
# refused under other optimization options.
override OPT_FAST := -O1

LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +20M))

$(LARGE_OBJS): override OPT_FAST := -O0
$(LARGE_OBJS): VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
