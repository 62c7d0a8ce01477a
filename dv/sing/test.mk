SING_C := dv/sing/bnq_sing_ref.c
UNIT_TESTS += sing_seed1 sing_seed2

sing_seed1:
	$(call sim_test,$@,dv/sing/tb.f,$(SING_C),bnq_sing_tb,1,,)

# Every flop of the unit starts from a random value.
sing_seed2:
	$(call sim_test,$@,dv/sing/tb.f,$(SING_C),bnq_sing_tb,2,,bnq_adapt_sing)
