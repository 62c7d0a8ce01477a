TOP_TESTS += tb_dp_status tb_min_rate_m4 tb_min_rate_m2 tb_min_rate_m1 tb_min_rate_burst \
	tb_burst_bound_m4 tb_burst_bound_m2 tb_burst_bound_m1 tb_burst_bound_n32 tb_stream_tail

# STATUS.DP_RESET THROUGH THE DRAIN
tb_dp_status:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,301,+TEST=dp_status,)

# MINIMUM SOURCE RATE OF EACH MODE
tb_min_rate_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,311,+TEST=min_rate_m4,)

tb_min_rate_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,312,+TEST=min_rate_m2,)

tb_min_rate_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,313,+TEST=min_rate_m1,)

tb_min_rate_burst:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,314,+TEST=min_rate_burst,)

# BURSTS AT THE SOURCE BOUND AND ONE CYCLE PAST IT
tb_burst_bound_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,315,+TEST=burst_bound_m4,)

tb_burst_bound_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,316,+TEST=burst_bound_m2,)

tb_burst_bound_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,317,+TEST=burst_bound_m1,)

tb_burst_bound_n32:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,318,+TEST=burst_bound_n32,)

# BACK-TO-BACK STREAMS WITHOUT A DRAIN PAD
tb_stream_tail:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,319,+TEST=stream_tail,)
