TOP_TESTS += tb_mon_mode1

# MONITOR IN MODE 1, LONG BLOCKS AND THE LIMITS OF THE ESTIMATE
tb_mon_mode1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,321,+TEST=mon_mode1,)
