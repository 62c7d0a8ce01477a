UNIT_TESTS += model_selftest model_stream model_monitor model_regs model_header model_late model_clear model_taps model_busy

# The reference model sources, for every testbench that links the model.
BNQ_MODEL_C := dv/model/bnq_model.c dv/model/bnq_model_arith.c dv/model/bnq_model_front.c \
	dv/model/bnq_model_cpr.c dv/model/bnq_model_mlp.c dv/model/bnq_model_mon.c
MODEL_CC := cc -O2 -std=c11 -Wall -Werror

# The model tests are C programs. A build failure fails the test like a run failure.
# $(call model_c_test,name,test source)
define model_c_test
	@mkdir -p $(TEST_DIR)/$(1) $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$(1)
	@echo "run        $(1)"
	@status=0; \
	$(MODEL_CC) -o $(TEST_DIR)/$(1)/$(1) $(2) $(BNQ_MODEL_C) -lm \
		> $(TEST_DIR)/$(1)/build.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then \
		timeout $(TEST_TIMEOUT) $(TEST_DIR)/$(1)/$(1) > $(TEST_DIR)/$(1)/sim.log 2>&1 < /dev/null || status=$$?; \
	fi; \
	last=$$(grep -v '^[[:space:]]*$$' $(TEST_DIR)/$(1)/sim.log 2>/dev/null | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(TEST_DIR)/status/$(1); \
	else \
		echo fail > $(TEST_DIR)/status/$(1); \
		echo "$(1): exit $$status, see $(TEST_DIR)/$(1)"; \
		exit 1; \
	fi
endef

model_selftest:
	$(call model_c_test,$@,dv/model/test/bnq_model_selftest.c)

model_stream:
	$(call model_c_test,$@,dv/model/test/bnq_model_stream.c)

model_monitor:
	$(call model_c_test,$@,dv/model/test/bnq_model_mon_test.c)

# Write masks and reset values of the registers, typed in from the register tables.
model_regs:
	$(call model_c_test,$@,dv/model/test/bnq_model_regs_test.c)

# Offsets, reset values and field positions of the software header, through the model's registers.
model_header:
	$(call model_c_test,$@,-Isw dv/model/test/bnq_model_header_test.c dv/model/bnq_model_tc.c)

# Bursts at the source bound of each mode and one cycle past it, for two BPS windows.
model_late:
	$(call model_c_test,$@,dv/model/test/bnq_model_late_test.c)

# CNT_CLEAR against the beats that arrive and leave around it, and the counts of a later stream.
model_clear:
	$(call model_c_test,$@,dv/model/test/bnq_model_clear_test.c)

# Taps in force after either reset: those of the settings in force, never uncommitted tap writes.
model_taps:
	$(call model_c_test,$@,dv/model/test/bnq_model_taps_test.c)

# STATUS.BUSY and commits from the write that clears DP_RESET to the fall of STATUS.DP_RESET.
model_busy:
	$(call model_c_test,$@,dv/model/test/bnq_model_busy_test.c)
