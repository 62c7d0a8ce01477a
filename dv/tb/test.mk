TB_F := dv/tb/tb.f
TB_C := $(sort $(wildcard dv/model/bnq_model*.c)) dv/tb/bnq_tb_source.c

# PROGRAM
SIM_PROGRAMS += $(TB_F)
TB_PROGRAM := $(call sim_program,$(TB_F),bnq_tb)

$(TB_PROGRAM): $(SIM_SOURCES) $(TB_F) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.c)
	$(call sim_program_build,$(TB_F),bnq_tb,$(TB_C))

TOP_TESTS += tb_e2e_m4 tb_e2e_m2 tb_e2e_m1 tb_qam16 tb_qam64 tb_sustain tb_commit tb_budget tb_saturation \
	tb_resets tb_drain tb_late tb_review_shadow tb_review_dp_reset tb_review_replace \
	tb_review_streams tb_random_start tb_verilator tb_verilator_dp_reset

# QPSK END TO END
tb_e2e_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,11,+TEST=e2e_m4,)

tb_e2e_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,12,+TEST=e2e_m2,)

tb_e2e_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,13,+TEST=e2e_m1,)

# QAM
tb_qam16:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,14,+TEST=qam16,)

tb_qam64:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,15,+TEST=qam64,)

# RATE, COMMITS AND BUDGET
tb_sustain:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,21,+TEST=sustain,)

tb_commit:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,31,+TEST=commit,)

tb_budget:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,41,+TEST=budget,)

# SATURATION, RESETS AND DRAIN
tb_saturation:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,51,+TEST=saturation,)

tb_resets:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,61,+TEST=resets,)

tb_drain:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,71,+TEST=drain,)

tb_late:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,72,+TEST=late,)

# CORNER CASES OF THE COMMIT AND STREAM RULES
tb_review_shadow:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,81,+TEST=review_shadow,)

tb_review_dp_reset:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,82,+TEST=review_dp_reset,)

tb_review_replace:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,83,+TEST=review_replace,)

tb_review_streams:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,84,+TEST=review_streams,)

# Every flop of the engine starts from a random value.
tb_random_start:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,91,+TEST=e2e_m4,bnq_top)

# The same testbench on the Verilator build of the coverage runs.
tb_verilator: cov_build_tb
	$(call cov_run,$@,$(COV_TB_BIN),e2e_m4,11,$(TEST_DIR)/$@,$(TEST_DIR)/status/$@,$(TEST_TIMEOUT))

tb_verilator_dp_reset: cov_build_tb
	$(call cov_run,$@,$(COV_TB_BIN),review_dp_reset,82,$(TEST_DIR)/$@,$(TEST_DIR)/status/$@,$(TEST_TIMEOUT))

# Further top-level tests, one fragment per test group.
include $(sort $(wildcard dv/tb/tests_*.mk))

# Every test of this testbench but the random start and Verilator runs takes the program.
ifeq ($(SIM_MODE),program)
$(filter-out tb_random_start tb_verilator%,$(filter tb_%,$(TOP_TESTS))): $(TB_PROGRAM)
endif
