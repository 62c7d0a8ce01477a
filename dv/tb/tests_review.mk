TOP_TESTS += tb_review_dp_landing tb_review_replace_landing

# A FRAME START THAT LANDS A RATE CHANGE IN THE CYCLE OF THE DP_RESET WRITE
tb_review_dp_landing:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,85,+TEST=review_dp_landing,)

# A FRAME START THAT REPLACES THE BEAT THAT LANDED A RATE CHANGE
tb_review_replace_landing:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,86,+TEST=review_replace_landing,)
