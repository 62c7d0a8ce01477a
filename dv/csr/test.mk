UNIT_TESTS += csr_seed1 csr_seed2

csr_seed1:
	$(call sim_test,$@,dv/csr/tb.f,,bnq_csr_tb,1,,)

csr_seed2:
	$(call sim_test,$@,dv/csr/tb.f,,bnq_csr_tb,2,,)
