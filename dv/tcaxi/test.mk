UNIT_TESTS += tcaxi_seed1 tcaxi_seed2 tcaxi_random_start

tcaxi_seed1:
	$(call sim_test,$@,dv/tcaxi/tb.f,,bnq_tc_axi_tb,1,,)

tcaxi_seed2:
	$(call sim_test,$@,dv/tcaxi/tb.f,,bnq_tc_axi_tb,2,,)

# Flops without a reset start from random values.
tcaxi_random_start:
	$(call sim_test,$@,dv/tcaxi/tb.f,,bnq_tc_axi_tb,3,,bnq_tc_axi bnq_tc_axi_addr bnq_tc_axi_wr bnq_tc_axi_rd)
