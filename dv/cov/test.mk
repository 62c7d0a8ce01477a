# LINE, BRANCH AND COVER POINT COVERAGE
COV_DIR := $(BUILD)/cov
COV_JOBS := 4
COV_F := dv/cov/cov.f
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_VL_OBJ = $(addprefix $(abspath $(COV_DIR))/,$(notdir $(TB_C:.c=.o)))

# Test and seed as in the simulator runs of the same tests, longest first so
# that four at a time finish together.
COV_RUNS := budget:41 sustain:21 commit:31 e2e_m1:13 resets:61 qam16:14 qam64:15 e2e_m2:12 \
	e2e_m4:11 saturation:51 review_shadow:81 review_dp_reset:82 review_replace:83 late:72 \
	drain:71 review_streams:84 corner_bps_m4:101 corner_bps_m2:102 corner_bps_m1:103 \
	corner_sing_m4:111 corner_sing_m1:113 corner_sing_clamp_m2:112 corner_slip_m4:121 \
	corner_slip_m2:122 corner_slip_m1:123 corner_modes:131 corner_budget:132 corner_sat_m2:142 \
	corner_sat_m1:143 corner_dp_reset:151 corner_replace:152 counter_dp_reset:201 \
	counter_epoch:221 mon_estimates:101 mon_snapshot:102
COV_RUN_TARGETS := $(addprefix cov_run_,$(foreach run,$(COV_RUNS),$(firstword $(subst :, ,$(run)))))

.PHONY: coverage cov_build cov_runs cov_report $(COV_RUN_TARGETS)

coverage:
	@$(MAKE) --no-print-directory cov_build
	@$(MAKE) --no-print-directory cov_runs
	@$(MAKE) --no-print-directory cov_report

cov_runs:
	@rm -rf $(COV_DIR)/run
	-@$(MAKE) --no-print-directory -k -j$(COV_JOBS) $(COV_RUN_TARGETS)

cov_report:
	@rm -rf $(COV_DIR)/report
	@mkdir -p $(COV_DIR)/report
	@ls $(COV_DIR)/run/*/coverage.dat > /dev/null
	verilator_coverage --write $(COV_DIR)/report/coverage.dat $(COV_DIR)/run/*/coverage.dat
	verilator_coverage --write-info $(COV_DIR)/report/coverage.info $(COV_DIR)/report/coverage.dat
	verilator_coverage --annotate $(COV_DIR)/report/annotated --annotate-min 1 \
		$(COV_DIR)/report/coverage.dat > $(COV_DIR)/report/annotate.log
	python3 dv/cov/cov_report.py --info $(COV_DIR)/report/coverage.info \
		--data $(COV_DIR)/report/coverage.dat --files $(STREAM_F) --covers dv/cov/bnq_cov.sv \
		--exclusions $(COV_EXCLUSIONS) --runs $(COV_DIR)/run \
		$(foreach run,$(COV_RUNS),--test $(firstword $(subst :, ,$(run)))) \
		| tee $(COV_DIR)/report/summary.txt; exit $${PIPESTATUS[0]}

# C sources are compiled as C because Verilator would compile them as C++.
cov_build:
	@mkdir -p $(COV_DIR)
	@echo "build      coverage"
	@for source in $(TB_C); do \
		cc -O2 -std=c11 -I$(TB_VL_ROOT)/include/vltstd -c $$source \
			-o $(COV_DIR)/$$(basename $$source .c).o || exit 1; \
	done
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs $(NPROC) \
		--coverage-line --coverage-user -CFLAGS -DVL_USER_FINISH --top-module bnq_tb \
		-f $(TB_F) -f $(COV_F) $(abspath dv/tb/bnq_tb_finish.cpp) $(COV_VL_OBJ) -LDFLAGS -lm \
		-Mdir $(COV_DIR)/obj -o vbnq_tb > $(COV_DIR)/build.log 2>&1 \
		|| { echo "coverage build failed, see $(COV_DIR)/build.log"; exit 1; }

# A run that fails leaves no status file, and the report counts it as missing.
$(COV_RUN_TARGETS): cov_run_%:
	@mkdir -p $(COV_DIR)/run/$*
	@echo "run        cov_$*"
	@status=0; \
	seed=$$(echo " $(COV_RUNS) " | tr ' ' '\n' | sed -n 's/^$*://p'); \
	timeout $(TEST_TIMEOUT) $(COV_DIR)/obj/vbnq_tb +TEST=$* +verilator+seed+$$seed +verilator+quiet \
		+verilator+coverage+file+$(COV_DIR)/run/$*/coverage.dat \
		> $(COV_DIR)/run/$*/sim.log 2> $(COV_DIR)/run/$*/sim.err < /dev/null || status=$$?; \
	last=$$(grep -v '^[[:space:]]*$$' $(COV_DIR)/run/$*/sim.log | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(COV_DIR)/run/$*/status; \
	else \
		echo "cov_$*: exit $$status, see $(COV_DIR)/run/$*/sim.log"; \
		exit 1; \
	fi
