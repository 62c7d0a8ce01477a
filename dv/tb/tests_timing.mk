TOP_TESTS += tb_dp_status tb_min_rate_m4 tb_min_rate_m2 tb_min_rate_m1 tb_min_rate_burst

# Beats at the end of a burst wait for their look-ahead beyond L, although the source keeps the
# minimum rate over every window of 64 beats.
KNOWN_FAIL += tb_min_rate_burst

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
