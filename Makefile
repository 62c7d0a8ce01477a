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

include tools/tools.mk
include dv/tests.mk
include syn/pnr.mk

# The Verilator build is the longest single step, so its first test starts first. CI builds it in
# the coverage lane instead, so there the Verilator tests go last rather than hold a job slot
# while they wait for that build's lock.
VERILATOR_TESTS := $(filter tb_verilator%,$(UNIT_TESTS) $(TOP_TESTS))
ifeq ($(CI),true)
ALL_TESTS := $(filter-out $(VERILATOR_TESTS),$(UNIT_TESTS) $(TOP_TESTS)) $(VERILATOR_TESTS)
else
ALL_TESTS := tb_verilator $(filter-out tb_verilator,$(UNIT_TESTS) $(TOP_TESTS))
endif

.PHONY: all lint elab test synth $(ALL_TESTS)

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
synth:
	@mkdir -p $(BUILD)/synth
	$(call SYNTH,$(TOP),$(STREAM_F),$(SDC),$(BUILD)/synth/$(TOP).v,$(BUILD)/synth/stages,,$(SYNTH_FULL_OPTIONS)) \
		2>&1 | tee $(BUILD)/synth/synth.log; exit $${PIPESTATUS[0]}
	$(call SYNTH_LOG_CHECK,$(BUILD)/synth/synth.log)

# PATHS BETWEEN UNITS
# No layout times a path between two units, or between a unit and the logic or ports of the top, so
# each must have 250 ps of slack in the synthesized netlist of make synth.
CROSS = $(BUILD)/synth/$(TOP)
CROSS_ARGS = $(TOP) rtl syn/pnr_units.txt $(CROSS).v $(CROSS)_paths.txt

.PHONY: synth_cross
synth_cross:
	@test -s $(CROSS).v || { echo "no netlist $(CROSS).v, run make synth"; exit 1; }
	$(call SYNTH_PATHS,$(CROSS).v,$(SDC),$(TOP),-) > $(CROSS)_paths.txt 2>&1
	python3 syn/synth_cross.py plan $(CROSS_ARGS) $(CROSS)_queries.tcl
	rm -f $(CROSS)_queries.txt
	if grep -q '^report_checks' $(CROSS)_queries.tcl; then \
		$(call SYNTH_PATHS,$(CROSS).v,$(SDC),$(TOP),$(CROSS)_queries.tcl) > $(CROSS)_queries.txt 2>&1; \
	fi
	python3 syn/synth_cross.py check $(CROSS_ARGS) $(CROSS)_queries.txt | tee $(CROSS)_cross.txt; \
		exit $${PIPESTATUS[0]}

# TESTS
# A test passes only when the simulator exits 0 and the last line of its log is TEST PASSED.
# $(call sim_test,name,file list,C sources,top,seed,plusargs,random start module)
define sim_test
	@mkdir -p $(TEST_DIR)/$(1) $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$(1)
	@echo "run        $(1)"
	@status=0; \
	timeout $(TEST_TIMEOUT) $(call SIM_RUN,$(2),$(3),$(4),$(5),$(6)$(if $(filter 1,$(STOP_ON_FAIL)), +STOP_ON_FAIL),$(7)) \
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
