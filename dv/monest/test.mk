MONEST_C := --c-include dv/model $(BNQ_MODEL_C)
UNIT_TESTS += monest_clamp

# Blocks of 8,192 and 16,384 symbols whose error power is small enough for the EVM clamp to 0.
monest_clamp:
	$(call sim_test,$@,dv/monest/tb.f,$(MONEST_C),bnq_mon_est_tb,1,,)
