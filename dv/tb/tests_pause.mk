TOP_TESTS += tb_pause

# PAUSE WITHOUT TLAST PAST THE STAMP RANGE
tb_pause:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,301,+TEST=pause,)
