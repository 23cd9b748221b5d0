# Extra rules of a Verilator build, read after its generated makefile

# Compile the long initial processes of the testbench top at the level of the
# slow files, with their own precompiled header. Verilator inlines every
# module task that waits on the clock into its process, and GCC takes many
# minutes to optimize such a function of 80,000 lines, which runs once per
# test.
TB_PROCESS_LINES ?= 5000
TB_PROCESS_OBJS := $(shell awk -v limit=$(TB_PROCESS_LINES) \
  '/^VlCoroutine [A-Za-z0-9_]+___eval_initial__TOP__.*\{$$/ { start = FNR } \
   start && /^}$$/ { if (FNR - start > limit) print FILENAME; start = 0 }' \
  $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null | sort -u | sed 's/\.cpp$$/.o/')

$(TB_PROCESS_OBJS): override OPT_FAST = $(OPT_SLOW)
$(TB_PROCESS_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_PROCESS_OBJS): $(VK_PCH_H).slow.gch
