TB_F := dv/tb/tb.f
TB_C := $(sort $(wildcard dv/model/bnq_model*.c)) dv/tb/bnq_tb_source.c
TB_VL_DIR := $(TEST_DIR)/tb_verilator

TOP_TESTS += tb_e2e_m4 tb_e2e_m2 tb_e2e_m1 tb_qam16 tb_qam64 tb_sustain tb_commit tb_budget tb_saturation \
	tb_resets tb_drain tb_late tb_review_shadow tb_review_dp_reset tb_review_replace \
	tb_review_streams tb_random_start tb_verilator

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

# The same testbench built with Verilator, which the coverage runs use.
# C sources are compiled as C because Verilator would compile them as C++.
TB_VL_ROOT = $(shell verilator --getenv VERILATOR_ROOT)
TB_VL_OBJ = $(addprefix $(abspath $(TB_VL_DIR))/,$(notdir $(TB_C:.c=.o)))

tb_verilator:
	@mkdir -p $(TB_VL_DIR) $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$@
	@echo "run        $@"
	@status=0; \
	{ for source in $(TB_C); do \
		cc -O2 -std=c11 -I$(TB_VL_ROOT)/include/vltstd -c $$source \
			-o $(TB_VL_DIR)/$$(basename $$source .c).o || exit 1; \
	  done && \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs $(NPROC) \
		-CFLAGS -DVL_USER_FINISH --top-module bnq_tb -f $(TB_F) $(abspath dv/tb/bnq_tb_finish.cpp) \
		$(TB_VL_OBJ) -LDFLAGS -lm -Mdir $(TB_VL_DIR)/obj -o vbnq_tb; } \
		> $(TB_VL_DIR)/build.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then \
		timeout $(TEST_TIMEOUT) $(TB_VL_DIR)/obj/vbnq_tb +TEST=e2e_m4 +verilator+seed+11 \
			+verilator+quiet > $(TB_VL_DIR)/sim.log 2> $(TB_VL_DIR)/sim.err < /dev/null || status=$$?; \
	fi; \
	last=$$(grep -v '^[[:space:]]*$$' $(TB_VL_DIR)/sim.log 2>/dev/null | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(TEST_DIR)/status/$@; \
	else \
		echo fail > $(TEST_DIR)/status/$@; \
		echo "$@: exit $$status, see $(TB_VL_DIR)/build.log and sim.log"; \
		exit 1; \
	fi

# Further top-level tests, one fragment per test group.
include $(sort $(wildcard dv/tb/tests_*.mk))
