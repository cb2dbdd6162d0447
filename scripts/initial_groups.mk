# Read by the make of a Verilator build after the generated makefile. The fast groups that
# hold nothing but the testbench's initial blocks are compiled like the run-once code.
INITIAL_GROUPS := $(shell python3 $(dir $(lastword $(MAKEFILE_LIST)))initial_groups.py $(VM_PREFIX))

$(INITIAL_GROUPS:%=%.o): override OPT_FAST = $(OPT_SLOW)
$(INITIAL_GROUPS:%=%.o): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(INITIAL_GROUPS:%=%.o): $(VK_PCH_H).slow.gch
