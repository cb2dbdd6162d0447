# Read by the make of a Verilator build after the generated makefile. The fast groups that
# hold nothing but the testbench's initial blocks are compiled like the run-once code.
TND_SCRIPTS := $(dir $(lastword $(MAKEFILE_LIST)))
INITIAL_GROUPS := $(shell python3 $(TND_SCRIPTS)initial_groups.py $(VM_PREFIX))

$(INITIAL_GROUPS:%=%.o): override OPT_FAST = $(OPT_SLOW)
$(INITIAL_GROUPS:%=%.o): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(INITIAL_GROUPS:%=%.o): $(VK_PCH_H).slow.gch

# runtime objects come from the run's cache when TND_RUNTIME_CACHE names one
ifneq ($(TND_RUNTIME_CACHE),)
$(VK_GLOBAL_OBJS): %.o: %.cpp
	$(TND_SCRIPTS)shared_object.sh $(TND_RUNTIME_CACHE) $@ $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<
endif
