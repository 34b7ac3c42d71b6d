# =============================================================================
# sim_opt.mk : optimization level of the test task files
# =============================================================================

# The generated files that hold the test tasks as coroutines are compiled at
# TASK_OPT. GCC takes about ten times longer on them at -Os than at -O0, and
# the simulation spends little time in them.
TASK_OPT ?=

ifneq ($(TASK_OPT),)
TASK_OBJS := $(addsuffix .o,$(basename $(shell grep -l VlCoroutine \
               $(addsuffix .cpp,$(VM_CLASSES_FAST)) 2>/dev/null)))

# GCC rejects a precompiled header built at another level, so these files
# read the plain header instead. Private, so that the precompiled header
# itself keeps the level of the other files.
$(TASK_OBJS): private override OPT_FAST := $(TASK_OPT)
$(TASK_OBJS): private VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
endif
