# LINE, BRANCH AND COVER POINT COVERAGE
# Each testbench is built once with Verilator, and its coverage runs and the Verilator tests of
# dv/tb/test.mk share that build.
COV_DIR := $(BUILD)/cov
COV_EXCLUSIONS := dv/cov/exclusions.txt
# A coverage run takes under 100 MB, so one runs per core.
COV_JOBS ?= $(NPROC)
# The longest runs (budget, sustain) took more than 15 minutes on a loaded machine.
COV_TIMEOUT ?= 2700
COV_BUILD_JOBS ?= $(NPROC)
COV_VL_ROOT = $(shell verilator --getenv VERILATOR_ROOT)
COV_TB_BIN := $(COV_DIR)/tb/obj/vbnq_tb
COV_TC_BIN := $(COV_DIR)/tc/obj/vbnq_tc

# The generated code is split into files of about 20,000 statements and functions of about 5,000,
# so that the C++ compile spreads over every core.
COV_SPLIT := --output-split 20000 --output-split-cfuncs 5000

COV_SOURCES = $(wildcard rtl/*.v rtl/*.f rtl/include/* rtl/macro/* dv/sva/* dv/model/* dv/cov/*.sv \
	dv/cov/*.f dv/cov/*.vlt dv/cov/build.mk)

# Each run is test name in the suite, TEST plusarg and seed, as in the simulator runs of the
# same tests, longest first. A test with several seeds runs here with its first, and the random
# start tests and those listed as known-fail are left out.
COV_TB_ALL_RUNS := tb_budget:budget:41 tb_sustain:sustain:21 tb_commit:commit:31 tb_e2e_m1:e2e_m1:13 \
	tb_resets:resets:61 tb_qam16:qam16:14 tb_qam64:qam64:15 tb_e2e_m2:e2e_m2:12 tb_e2e_m4:e2e_m4:11 \
	tb_saturation:saturation:51 tb_review_shadow:review_shadow:81 \
	tb_review_dp_reset:review_dp_reset:82 tb_review_replace:review_replace:83 tb_late:late:72 \
	tb_drain:drain:71 tb_review_streams:review_streams:84 tb_corner_bps_m4:corner_bps_m4:101 \
	tb_corner_bps_m2:corner_bps_m2:102 tb_corner_bps_m1:corner_bps_m1:103 \
	tb_corner_sing_m4:corner_sing_m4:111 tb_corner_sing_m1:corner_sing_m1:113 \
	tb_corner_sing_clamp_m2:corner_sing_clamp_m2:112 tb_corner_slip_m4:corner_slip_m4:121 \
	tb_corner_slip_m2:corner_slip_m2:122 tb_corner_slip_m1:corner_slip_m1:123 \
	tb_corner_modes:corner_modes:131 tb_corner_budget:corner_budget:132 \
	tb_corner_sat_m2:corner_sat_m2:142 tb_corner_sat_m1:corner_sat_m1:143 \
	tb_corner_dp_reset:corner_dp_reset:151 tb_corner_replace:corner_replace:152 \
	tb_counter_dp_reset_1:counter_dp_reset:201 tb_counter_epoch_1:counter_epoch:221 \
	tb_mon_estimates:mon_estimates:101 tb_mon_snapshot:mon_snapshot:102 tb_mon_mode1:mon_mode1:321 \
	tb_dp_status:dp_status:301 tb_min_rate_m4:min_rate_m4:311 tb_min_rate_m2:min_rate_m2:312 \
	tb_min_rate_m1:min_rate_m1:313 tb_pause:pause:301
COV_TC_ALL_RUNS := tc_axi_bursts:axi_bursts:101 tc_rst_abort:rst_abort:134 tc_axi_errors:axi_errors:102 \
	tc_cmp_loop:cmp_loop:123 tc_cmp_rot:cmp_rot:122 tc_play_m1:play_m1:113 tc_play_m2:play_m2:112 \
	tc_play_m4:play_m4:111 tc_regs:regs:141 tc_cmp_slip:cmp_slip:124 tc_cmp_clean:cmp_clean:121 \
	tc_axi_raw:axi_raw:104 tc_axi_rate:axi_rate:103 tc_rst_n:rst_n:131 tc_rst_dp:rst_dp:132 \
	tc_rst_enable:rst_enable:133 tc_axi_hold_w:axi_hold_w:105 tc_axi_wrap:axi_wrap:106 \
	tc_axi_strobes:axi_strobes:107 tc_pace_m4:pace_m4:114 tc_pace_m2:pace_m2:115 \
	tc_pace_m1:pace_m1:116 tc_commit_keep:commit_keep:161 tc_commit_rate:commit_rate:162 \
	tc_commit_pending:commit_pending:163
# make coverage runs the chosen set below, and make cov_select runs them all and prints the shortest
# set it finds that hits every point the whole list hits. The set was chosen that way, and keeps
# every line, branch and cover point that all the runs reach.
COV_TB_CHOSEN := tb_corner_budget tb_commit tb_mon_estimates tb_corner_dp_reset tb_qam16 \
	tb_counter_dp_reset_1 tb_counter_epoch_1 tb_late tb_drain tb_corner_sing_clamp_m2 tb_review_replace
COV_TC_CHOSEN := tc_play_m4 tc_axi_errors tc_cmp_rot tc_regs tc_cmp_slip tc_commit_pending tc_axi_raw
COV_SET ?= chosen
ifeq ($(COV_SET),all)
COV_TB_RUNS := $(COV_TB_ALL_RUNS)
COV_TC_RUNS := $(COV_TC_ALL_RUNS)
else
COV_TB_RUNS := $(foreach run,$(COV_TB_ALL_RUNS),$(if $(filter $(word 1,$(subst :, ,$(run))),$(COV_TB_CHOSEN)),$(run)))
COV_TC_RUNS := $(foreach run,$(COV_TC_ALL_RUNS),$(if $(filter $(word 1,$(subst :, ,$(run))),$(COV_TC_CHOSEN)),$(run)))
endif

cov_name = $(word 1,$(subst :, ,$(1)))
cov_test = $(word 2,$(subst :, ,$(1)))
cov_seed = $(word 3,$(subst :, ,$(1)))
COV_TB_TARGETS := $(foreach run,$(COV_TB_RUNS),cov_$(call cov_name,$(run)))
COV_TC_TARGETS := $(foreach run,$(COV_TC_RUNS),cov_$(call cov_name,$(run)))

.PHONY: coverage cov_build cov_build_tb cov_build_tc cov_runs cov_report cov_select $(COV_TB_TARGETS) \
	$(COV_TC_TARGETS)

coverage:
	@$(MAKE) --no-print-directory cov_build
	@$(MAKE) --no-print-directory cov_runs
	@$(MAKE) --no-print-directory cov_report

cov_build: cov_build_tb cov_build_tc

cov_runs:
	@rm -rf $(COV_DIR)/run
	-@$(MAKE) --no-print-directory -k -j$(COV_JOBS) $(COV_TC_TARGETS) $(COV_TB_TARGETS)

cov_select:
	@$(MAKE) --no-print-directory coverage COV_SET=all
	@python3 dv/cov/cov_select.py --files $(STREAM_F) $(TEST_CHIP_F) \
		--covers dv/cov/bnq_cov.sv dv/cov/bnq_tc_cov.sv --exclusions $(COV_EXCLUSIONS) \
		--runs $(foreach run,$(COV_TB_ALL_RUNS) $(COV_TC_ALL_RUNS),$(COV_DIR)/run/$(call cov_name,$(run)))

# The annotated sources show the count of every point, missed ones marked.
cov_report:
	@rm -rf $(COV_DIR)/report && mkdir -p $(COV_DIR)/report
	@python3 dv/cov/cov_report.py --files $(STREAM_F) $(TEST_CHIP_F) \
		--covers dv/cov/bnq_cov.sv dv/cov/bnq_tc_cov.sv --exclusions $(COV_EXCLUSIONS) \
		--runs $(foreach run,$(COV_TB_RUNS) $(COV_TC_RUNS),$(COV_DIR)/run/$(call cov_name,$(run))) \
		--out $(COV_DIR)/report | tee $(COV_DIR)/report/summary.txt; status=$${PIPESTATUS[0]}; \
	if [ -f $(COV_DIR)/report/coverage.dat ]; then \
		verilator_coverage --annotate $(COV_DIR)/report/annotated --annotate-min 1 \
			$(COV_DIR)/report/coverage.dat > $(COV_DIR)/report/annotate.log 2>&1; \
	fi; \
	exit $$status

# BUILDS
# C sources are compiled as C because Verilator would compile them as C++.
# $(call cov_build,folder,top,file lists,C sources,binary)
define cov_build
	@rm -rf $(1) && mkdir -p $(1)/obj
	@echo "build      $(2)"
	@{ for source in $(4); do \
		cc -O2 -std=c11 -I$(COV_VL_ROOT)/include/vltstd -c $$source \
			-o $(1)/$$(basename $$source .c).o || exit 1; \
	  done && \
	  TIMEFORMAT="verilation %R s wall, %U s user, %S s sys" && \
	  time verilator --main --exe --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style \
		--coverage-line --coverage-user $(COV_SPLIT) -CFLAGS -DVL_USER_FINISH --top-module $(2) \
		dv/cov/cov.vlt $(3) $(abspath dv/tb/bnq_tb_finish.cpp) \
		$(addprefix $(abspath $(1))/,$(notdir $(4:.c=.o))) -LDFLAGS -lm -Mdir $(1)/obj -o $(notdir $(5)) && \
	  TIMEFORMAT="C++ compile %R s wall, %U s user, %S s sys" && \
	  time $(MAKE) --no-print-directory -C $(1)/obj -j$(COV_BUILD_JOBS) -f V$(2).mk \
		-f $(abspath dv/cov/build.mk); } > $(1)/build.log 2>&1 \
		|| { echo "$(2) build failed, see $(1)/build.log"; exit 1; }
	@grep -E '^(verilation|C\+\+ compile) ' $(1)/build.log | sed 's/^/           /'
endef

# Each build holds a lock, so that the tests and the coverage runs can start side by side and the
# testbench is still built once.
cov_build_tb cov_build_tc: cov_build_%:
	@mkdir -p $(COV_DIR) && flock $(COV_DIR)/$*.lock $(MAKE) --no-print-directory $(COV_DIR)/$*/obj/vbnq_$*

$(COV_TB_BIN): $(COV_SOURCES) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.c dv/tb/*.cpp dv/tb/*.f)
	$(call cov_build,$(COV_DIR)/tb,bnq_tb,-f dv/tb/tb.f -f dv/cov/cov.f,$(TB_C),$@)

$(COV_TC_BIN): $(COV_SOURCES) $(wildcard dv/tc/*.sv dv/tc/*.svh dv/tc/*.c dv/tc/*.f)
	$(call cov_build,$(COV_DIR)/tc,bnq_tc_tb,-f dv/tc/tb.f -f dv/cov/tc_cov.f,$(TC_C),$@)

# RUNS
# A run passes only when the binary exits 0 and the last line of its log is TEST PASSED.
# $(call cov_run,name,binary,test,seed,folder,status file,time limit in seconds)
define cov_run
	@mkdir -p $(5) $(dir $(6))
	@rm -f $(6)
	@echo "run        $(1)"
	@status=0; start=$$(date +%s); \
	timeout $(7) $(2) +TEST=$(3) +verilator+seed+$(4) +verilator+quiet \
		+verilator+coverage+file+$(5)/coverage.dat \
		> $(5)/sim.log 2> $(5)/sim.err < /dev/null || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(5)/seconds; \
	last=$$(grep -v '^[[:space:]]*$$' $(5)/sim.log | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(6); \
	else \
		echo fail > $(6); \
		echo "$(1): exit $$status, see $(5)/sim.log"; \
		exit 1; \
	fi
endef

# $(call cov_run_rule,run,binary,build)
define cov_run_rule
cov_$(call cov_name,$(1)): cov_build_$(3)
	$$(call cov_run,cov_$(call cov_name,$(1)),$(2),$(call cov_test,$(1)),$(call cov_seed,$(1)),$(COV_DIR)/run/$(call cov_name,$(1)),$(COV_DIR)/run/$(call cov_name,$(1))/status,$(COV_TIMEOUT))
endef

$(foreach run,$(COV_TB_RUNS),$(eval $(call cov_run_rule,$(run),$(COV_TB_BIN),tb)))
$(foreach run,$(COV_TC_RUNS),$(eval $(call cov_run_rule,$(run),$(COV_TC_BIN),tc)))
