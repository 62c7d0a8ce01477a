TOP_TESTS += tb_busy_drain tb_busy_pending

# COMMIT AT THE FALL OF BUSY WHILE A LANDED EPOCH DRAINS
tb_busy_drain:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,87,+TEST=busy_drain,)

# COMMIT PENDING ACROSS THE WRITE THAT CLEARS DP_RESET
tb_busy_pending:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,88,+TEST=busy_pending,)
