# Compile options of the Verilator top-level testbench

# Compile the processes of the tests without optimization. Verilator inlines every helper task
# into each test that calls it, so these files hold most of the code, and each runs once in a
# run. Files that also hold a part of the design's evaluation keep the optimization. The
# precompiled header must match the optimization, so these files take the one of the cold code.
test_objects := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine Vtb_tb___eval_initial__' Vtb_tb__[0-9]*.cpp 2>/dev/null | xargs -r grep -L '^void Vtb_tb___\(nba\|act\|ico\)_'))
$(test_objects): override OPT_FAST = $(OPT_SLOW)
$(test_objects): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(test_objects): Vtb__pch.h.slow.gch
