# Read after the makefile that Verilator writes for the testbench.

# The design code is compiled at -O1. On one 2 MB file gcc took 11 s of CPU time at -O1, and
# more than 3 minutes at -Os (the default).
OPT_FAST := -O1

# The initial processes and test tasks of the testbench are coroutines, which Verilator cannot
# split. The files made mostly of them are compiled as the slow (construction) code is, without
# optimization and with its precompiled header. That takes minutes where -Os took most of half an
# hour, and the testbench code is a small part of the run time.
define COV_INITIAL_AWK
/^[A-Za-z].*[)] [{]$$/ { initial = /___eval_initial|^VlCoroutine / }
{ lines[FILENAME]++; if (initial) tb[FILENAME]++ }
END { for (f in lines) if (2 * tb[f] > lines[f]) { sub(/[.]cpp$$/, ".o", f); print f } }
endef

COV_INITIAL_OBJS := $(shell awk '$(COV_INITIAL_AWK)' $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)_*__[0-9]*.cpp)))

$(COV_INITIAL_OBJS): OPT_FAST := $(OPT_SLOW)
$(COV_INITIAL_OBJS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(COV_INITIAL_OBJS): $(VK_PCH_H).slow.gch
