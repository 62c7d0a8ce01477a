MIMO_MODEL_C := $(sort $(wildcard dv/model/bnq_model*.c))
UNIT_TESTS += mimo_seed1 mimo_seed2 mimo_seed3 mimo_random_start

mimo_seed1:
	$(call sim_test,$@,dv/mimo/tb.f,$(MIMO_MODEL_C),bnq_mimo_tb,1,,)

mimo_seed2:
	$(call sim_test,$@,dv/mimo/tb.f,$(MIMO_MODEL_C),bnq_mimo_tb,2,,)

mimo_seed3:
	$(call sim_test,$@,dv/mimo/tb.f,$(MIMO_MODEL_C),bnq_mimo_tb,3,,)

# Every flop of the unit starts from a random value.
mimo_random_start:
	$(call sim_test,$@,dv/mimo/tb.f,$(MIMO_MODEL_C),bnq_mimo_tb,4,,bnq_mimo bnq_mimo_lane)
