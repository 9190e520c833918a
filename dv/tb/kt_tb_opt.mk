# TEST PROCESS OBJECTS
# Read by the make that compiles the Verilator build of the top-level testbench, in its output
# folder. A generated file that holds nothing but coroutines holds only timed processes of the
# testbench, because the design has no timing control. Such files are compiled like Verilator's
# slow files, with OPT_SLOW and the slow precompiled header, which takes a third of the time of
# OPT_FAST on the largest of them. The design's own files keep OPT_FAST. The testbench module is
# not inlined into the root, so every generated file is read, not only the root's.
KT_TB_TIMED_ONLY := function done() { if (all && all == timed) print name } \
                    FNR == 1 { done(); name = FILENAME; all = 0; timed = 0 } \
                    /^[A-Za-z].*\) \{$$/ { all++; if ($$1 == "VlCoroutine") timed++ } \
                    END { done() }

KT_TB_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(shell awk '$(KT_TB_TIMED_ONLY)' \
                        $(filter-out %Slow.cpp,$(wildcard $(VM_PREFIX)_*.cpp))))

$(KT_TB_PROCESS_OBJS): $(VK_PCH_H).slow.gch
# an override, because the coverage build sets OPT_FAST on the command line
$(KT_TB_PROCESS_OBJS): override OPT_FAST := $(OPT_SLOW)
$(KT_TB_PROCESS_OBJS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
