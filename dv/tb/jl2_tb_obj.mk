# ============================================================================
# jl2_tb_obj.mk : compile flags of the testbench model's test program
# ============================================================================
# Read after the Verilator makefile of a testbench build. The test program
# (jl2_tests) is about a third of the C++ of a build. It is compiled at the
# run-once level with the run-once precompiled header, which takes a third
# off the compile time of a build and costs about half again of its run time.
JL2_TESTS_OBJS = $(filter $(VM_PREFIX)_jl2_tests%,$(VK_OBJS_FAST))

$(JL2_TESTS_OBJS): override OPT_FAST := $(OPT_SLOW)
$(JL2_TESTS_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(JL2_TESTS_OBJS): $(VK_PCH_H).slow.gch
