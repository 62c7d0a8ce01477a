UNIT_TESTS += ram_seed1 ram_seed2 ram_random_start

ram_seed1:
	$(call sim_test,$@,dv/ram/tb.f,,bnq_ram_tb,1,,)

ram_seed2:
	$(call sim_test,$@,dv/ram/tb.f,,bnq_ram_tb,2,,)

# Flop arrays, row selects and synchronizer flops start from random values.
ram_random_start:
	$(call sim_test,$@,dv/ram/tb.f,,bnq_ram_tb,3,,bnq_ram_sp bnq_ram_1r1w bnq_rst_sync)
