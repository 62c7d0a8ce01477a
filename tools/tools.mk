# LIBRARIES
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS = $(basename $(notdir $(shell cat $(MACROS_F))))
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# SIMULATION
# C include folders go in SIM_FLAGS as --c-include DIR, and defines as +define+NAME=VALUE.
# Each run keeps to one simulation thread and one build thread. The tests run several at once, and the
# simulator's default threads then spend about twice the CPU time on the same run.
# $(call SIM_RUN,file list,C sources,top,seed,plusargs,random start modules)
SIM_FLAGS ?=
SIM_THREADS ?= --threads 1 --build-threads 1
# With STOP_ON_FAIL=1 the first error ends the run, and a failed concurrent assertion is one. The
# mutant runs set it, so that a killed row costs only the time to its first failure.
SIM_STOP = $(if $(filter 1,$(STOP_ON_FAIL)),--stop-after-errors 1)
SIM_RUN = poppy sim --timescale 1ns/1ps $(SIM_THREADS) $(SIM_STOP) $(SIM_FLAGS) -f $(1) $(2) --top $(3) --seed $(4) \
	$(if $(strip $(6)),--two-state=random:$(4) $(addprefix --two-state-module ,$(6))) $(5)

# A testbench can also be built once into a program of two-state simulation, which each of its
# tests then runs with its own seed and plusargs. The C sources come compiled, as objects.
# $(call SIM_BUILD,file list,C objects,top,folder,build jobs)
SIM_BUILD = poppy verilate --main --exe --build -j $(5) --timing --timescale 1ns/1ps --assert \
	-Wno-fatal -Wno-lint -Wno-style -CFLAGS -DVL_USER_FINISH --top-module $(3) -f $(1) \
	$(abspath dv/tb/bnq_tb_finish.cpp) $(abspath $(2)) -LDFLAGS -lm -Mdir $(4) -o v$(3)
# $(call SIM_EXEC,program,seed,plusargs)
SIM_EXEC = $(1) +verilator+seed+$(2) +verilator+quiet $(3)

# Netlists run without the cells' timing paths and checks, with zero delay.
GATE_SIM_FLAGS = -nospecify

# SYNTHESIS LINT
# Macro models are read as trusted black boxes so that only their pins count.
# $(call SYN_LINT,top,file list)
SYN_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
	$(foreach model,$(shell cat $(MACROS_F)),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
	-f $(2)

# SYNTHESIS
# The standard cell libraries come first because the first Liberty file sets the time unit (ps).
# $(call SYNTH,top,file list,sdc,netlist,stages folder[,parameters of the top as NAME=VALUE[,options]])
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Options of the full builds only. The RTL carries its own register copies where fanout needs them.
SYNTH_FULL_OPTIONS =
# Higher mapping effort, for a unit whose estimate misses the clock by a few ps at the default.
SYNTH_EFFORT_OPTIONS = --effort 3
# The netlist is the same at any thread count.
SYNTH_THREADS ?= 1
SYNTH = gatesyn --top $(1) --threads $(SYNTH_THREADS) \
	$(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	$(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
	--sdc $(3) --same-polarity --stages $(5) $(addprefix -G ,$(6)) $(7) -o $(4) -f $(2)

# EQUIVALENCE
# $(call EQ_REF,top,file list,reference[,parameters of the top as NAME=VALUE])
EQ_REF = gatesyn ref --top $(1) $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	$(addprefix -G ,$(4)) -o $(3) -f $(2)

# The job runs in its own folder with the reference, netlist and stages one folder below. A unit
# without a clock port gets an empty clock and a job without the clock line.
# $(call EQ_JOB,top,folder,clock) writes folder/job.yaml
define EQ_JOB
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(1)'" \
	  "verilog_design2_top: '$(1)'" \
	  "liberty_files:" \
	  $(foreach lib,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),"  - '$(lib)'") \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  $(if $(strip $(3)),"clock: ['$(strip $(3))']") \
	  "hints: ['in/stages']" \
	  "budget_wall_s: 1800" > $(2)/job.yaml
endef

# $(call EQ_RUN,folder)
EQ_RUN = cd $(1) && eqcheck --config job.yaml

# PLACE AND ROUTE
# The flow runs on the router with the synthesized netlist in place of its own synthesis. The caller
# copies the netlist and SDC into the results folder as 1_2_yosys.v and 1_2_yosys.sdc, and -o keeps
# make from building them again, which would otherwise rerun every stage on each call.
# $(call PNR_RUN,config,netlist,target,results folder)
PNR_CORES ?= 4
PNR_RUN = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
	OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(abspath $(2)) \
	NUM_CORES=$(PNR_CORES) -o $(abspath $(4))/1_2_yosys.v -o $(abspath $(4))/1_2_yosys.sdc $(3)

# SYNTHESIS LOG
# Synthesis ends with exit 0 whatever the slack, and tells an SDC line that it cannot apply or a clock
# out of reach only in its log. The check fails unless the log shows a finished run, every SDC line
# applied and the clock met, and it writes the run's cells, registers, area and slack to the summary.
# $(call SYNTH_LOG_CHECK,log,summary)
SYNTH_LOG_CHECK = python3 tools/synth_log.py $(1) $(2)

# TIMING OF PATHS BETWEEN UNITS
# A full build synthesized with its timing report in the same run, since a netlist read back lacks the
# buffers that synthesis leaves to the layout (FLOW-045). The run lists every endpoint at or below the
# bound with its worst path, and asks again from outside a unit where that path stays inside.
# $(call SYNTH_CROSS,top,file list,sdc,output folder,unit table,bound in ps[,parameters of the top])
SYNTH_CROSS = gatesyn tools/synth_cross.tcl $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS) '$(SYNTH_DONT_USE)' \
	'$(7)' $(6) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

# The log must show a finished run (FLOW-040), every SDC line applied (SDC-002) and the clock not given
# up as out of reach (FLOW-042), since synthesis then aims at a longer period.
# $(call SYNTH_CROSS_LOG_CHECK,log)
SYNTH_CROSS_LOG_CHECK = ! grep -E '\[(SDC-002|FLOW-042)\]' $(1) && grep -E '\[FLOW-040\]' $(1)
