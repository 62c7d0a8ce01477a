SHELL := /bin/bash
BUILD := build
NPROC := $(shell nproc)
# A top-level simulation takes about 2.5 GB, so at most six run at once.
TEST_JOBS := $(shell n=$$(nproc); echo $$(( n < 6 ? n : 6 )))
TOP ?= bnq_top
STREAM_F ?= rtl/bnq_stream.f
TEST_CHIP_TOP := bnq_tc_top
TEST_CHIP_F := rtl/bnq_tc.f
MACROS_F := rtl/bnq_macros.f
WAIVERS := rtl/lint/waivers.vlt
SDC := syn/bnq.sdc
TEST_DIR := $(BUILD)/test
TEST_TIMEOUT ?= 900
# STOP_ON_FAIL=1 ends each simulator test at its first failed check (mutant runs only).
STOP_ON_FAIL ?=

# SIMULATION PROGRAMS
# The large testbenches (SIM_PROGRAMS) are each built once into a program of two-state simulation,
# and their tests run it with their own seed and plusargs. A top-level test then takes 2 to 20 s of
# CPU time, where a run that compiles its own four-state simulation takes about two minutes. Random
# start tests, the other testbenches and every run with SIM_MODE=four_state (the mutant runs) still
# compile their own four-state run, and the four-state runs of FOUR_STATE_TESTS keep the checks for
# unknown values at the ports of both builds in the test list.
SIM_MODE ?= program
SIM_DIR := $(BUILD)/sim
SIM_BUILD_JOBS ?= 2
SIM_PROGRAMS :=
SIM_C_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
SIM_SOURCES = $(wildcard rtl/*.v rtl/*.f rtl/include/* rtl/macro/* dv/sva/* dv/model/*.c dv/model/*.h) \
	dv/tb/bnq_tb_finish.cpp
# $(call sim_program,file list,top)
sim_program = $(SIM_DIR)/$(notdir $(patsubst %/,%,$(dir $(1))))/v$(2)
# $(call sim_in_program,file list,random start modules) is yes where a run takes the program.
sim_in_program = $(and $(filter program,$(SIM_MODE)),$(filter $(1),$(SIM_PROGRAMS)),$(if $(strip $(2)),,yes))

include tools/tools.mk
include dv/tests.mk
include syn/pnr.mk

# FOUR-STATE RUNS
# Each runs its test in four states, with its log and status under $(TEST_DIR)/four_state.
FOUR_STATE_TESTS := tb_resets tb_review_streams tc_commit_pending_dp tc_axi_raw
FOUR_STATE_RUNS := $(addsuffix _four_state,$(FOUR_STATE_TESTS))
TOP_TESTS += $(FOUR_STATE_RUNS)

# The Verilator build is the longest single step, so its first test starts first. CI builds it in
# the coverage lane instead, so there the Verilator tests go last rather than hold a job slot
# while they wait for that build's lock.
VERILATOR_TESTS := $(filter tb_verilator%,$(UNIT_TESTS) $(TOP_TESTS))
# The four-state runs are the longest, so they start first.
LONG_TESTS := $(FOUR_STATE_RUNS) $(filter %random_start,$(UNIT_TESTS) $(TOP_TESTS))
SHORT_TESTS := $(filter-out $(VERILATOR_TESTS) $(LONG_TESTS),$(UNIT_TESTS) $(TOP_TESTS))
ifeq ($(CI),true)
ALL_TESTS := $(LONG_TESTS) $(SHORT_TESTS) $(VERILATOR_TESTS)
else
ALL_TESTS := tb_verilator $(LONG_TESTS) $(SHORT_TESTS) $(filter-out tb_verilator,$(VERILATOR_TESTS))
endif

.PHONY: all lint elab test synth $(ALL_TESTS)

$(FOUR_STATE_RUNS): %_four_state:
	@mkdir -p $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$@
	@if $(MAKE) --no-print-directory $* SIM_MODE=four_state TEST_DIR=$(TEST_DIR)/four_state; then \
		echo pass > $(TEST_DIR)/status/$@; \
	else \
		echo fail > $(TEST_DIR)/status/$@; \
		echo "$@: see $(TEST_DIR)/four_state/$*/sim.log"; \
		exit 1; \
	fi

all: lint elab test

# LINT
# lint and elab check TOP and, unless TOP is already the test chip, the test-chip build as well.
# $(call lint_top,top,file list)
define lint_top
	verilator --lint-only -Wall --top-module $(1) $(WAIVERS) -f $(MACROS_F) -f $(2)
	slang --top $(1) -Wextra -Werror -f $(MACROS_F) -f $(2)
endef

lint:
	$(call lint_top,$(TOP),$(STREAM_F))
	$(if $(filter $(TEST_CHIP_TOP),$(TOP)),,$(call lint_top,$(TEST_CHIP_TOP),$(TEST_CHIP_F)))

# SYNTHESIS LINT
elab:
	$(call SYN_LINT,$(TOP),$(STREAM_F))
	$(if $(filter $(TEST_CHIP_TOP),$(TOP)),,$(call SYN_LINT,$(TEST_CHIP_TOP),$(TEST_CHIP_F)))

# SYNTHESIS
# The run fails unless it finished with every SDC line applied and the clock met, and it prints its
# cells, registers, area and slack.
synth:
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/$(TOP).v $(BUILD)/synth/synth.txt
	$(call SYNTH,$(TOP),$(STREAM_F),$(SDC),$(BUILD)/synth/$(TOP).v,$(BUILD)/synth/stages,,$(SYNTH_FULL_OPTIONS)) \
		2>&1 | tee $(BUILD)/synth/synth.log; exit $${PIPESTATUS[0]}
	$(call SYNTH_LOG_CHECK,$(BUILD)/synth/synth.log,$(BUILD)/synth/synth.txt)

# PATHS BETWEEN UNITS
# No layout times a path between two units, or between a unit and the logic or ports of the top, so
# each must keep 250 ps of slack in the synthesized full build. Synthesis trades spare time for area,
# so the build is synthesized again for a clock 250 ps shorter, from a copy of the SDC, and every such
# path must then have no negative slack in the timing report of that run. CROSS_PARAMS sets
# parameters of the top, for a trial on a small build.
CROSS_MARGIN_PS := 250
CROSS_BOUND_PS := 250
CROSS_PARAMS ?=
CROSS = $(BUILD)/synth_cross/$(TOP)

.PHONY: synth_cross
synth_cross:
	@rm -rf $(CROSS) && mkdir -p $(CROSS)
	python3 syn/synth_cross.py sdc $(SDC) $(CROSS_MARGIN_PS) $(CROSS)/cross.sdc
	python3 syn/synth_cross.py units $(TOP) rtl syn/pnr_units.txt $(CROSS)/units.tcl
	$(call SYNTH_CROSS,$(TOP),$(STREAM_F),$(CROSS)/cross.sdc,$(CROSS),$(CROSS)/units.tcl,$(CROSS_BOUND_PS),$(CROSS_PARAMS)) \
		2>&1 | tee $(CROSS)/synth.log; exit $${PIPESTATUS[0]}
	$(call SYNTH_CROSS_LOG_CHECK,$(CROSS)/synth.log)
	python3 syn/synth_cross.py check $(TOP) rtl syn/pnr_units.txt $(CROSS) | tee $(CROSS)/cross.txt; \
		exit $${PIPESTATUS[0]}

# TESTS
# $(call sim_program_build,file list,top,C sources)
define sim_program_build
	@rm -rf $(@D) && mkdir -p $(@D)/c
	@echo "build      $(2)"
	@{ for source in $(3); do \
		cc -O2 -std=c11 -I$(SIM_C_INCLUDE) -c $$source -o $(@D)/c/$$(basename $$source .c).o || exit 1; \
	  done && \
	  $(call SIM_BUILD,$(1),$(addprefix $(@D)/c/,$(notdir $(3:.c=.o))),$(2),$(@D),$(SIM_BUILD_JOBS)); \
	} > $(@D).log 2>&1 || { echo "$(2) build failed, see $(@D).log"; exit 1; }
endef

# A test passes only when the simulator exits 0 and the last line of its log is TEST PASSED.
# $(call sim_test,name,file list,C sources,top,seed,plusargs,random start module)
define sim_test
	@mkdir -p $(TEST_DIR)/$(1) $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$(1)
	@echo "run        $(1)"
	@status=0; \
	timeout $(TEST_TIMEOUT) $(if $(call sim_in_program,$(2),$(7)), \
		$(call SIM_EXEC,$(call sim_program,$(2),$(4)),$(5),$(6)$(if $(filter 1,$(STOP_ON_FAIL)), +STOP_ON_FAIL)), \
		$(call SIM_RUN,$(2),$(3),$(4),$(5),$(6)$(if $(filter 1,$(STOP_ON_FAIL)), +STOP_ON_FAIL),$(7))) \
		> $(TEST_DIR)/$(1)/sim.log 2> $(TEST_DIR)/$(1)/sim.err < /dev/null || status=$$?; \
	last=$$(grep -v '^[[:space:]]*$$' $(TEST_DIR)/$(1)/sim.log | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(TEST_DIR)/status/$(1); \
	else \
		echo fail > $(TEST_DIR)/status/$(1); \
		echo "$(1): exit $$status, see $(TEST_DIR)/$(1)/sim.log"; \
		exit 1; \
	fi
endef

test:
	@test -n "$(strip $(ALL_TESTS))" || { echo "no tests listed"; exit 1; }
	@rm -rf $(TEST_DIR)/status
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(ALL_TESTS)
	@passed=0; failed=0; known=0; \
	for name in $(ALL_TESTS); do \
		if [ "$$(cat $(TEST_DIR)/status/$$name 2>/dev/null)" = pass ]; then \
			echo "pass       $$name"; passed=$$((passed + 1)); \
		elif echo " $(KNOWN_FAIL) " | grep -q " $$name "; then \
			echo "known-fail $$name"; known=$$((known + 1)); \
		else \
			echo "FAIL       $$name"; failed=$$((failed + 1)); \
		fi; \
	done; \
	if [ $$known -gt 0 ]; then echo "$$known known-fail"; fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each run on its own copy of the tree.
.PHONY: mutants
mutants:
	dv/mutants/run.sh
