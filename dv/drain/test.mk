UNIT_TESTS += drain_seed1 drain_random_start

drain_seed1:
	$(call sim_test,$@,dv/drain/tb.f,,bnq_drain_tb,1,,)

# Every flop of the unit starts from a random value.
drain_random_start:
	$(call sim_test,$@,dv/drain/tb.f,,bnq_drain_tb,2,,bnq_rst_drain)
