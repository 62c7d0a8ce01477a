TOP_TESTS += tb_mon_estimates tb_mon_snapshot

# MONITOR ESTIMATES AND SNAPSHOTS
tb_mon_estimates:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,101,+TEST=mon_estimates,)

tb_mon_snapshot:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,102,+TEST=mon_snapshot,)
