TOP_TESTS += tb_busy_drain tb_busy_pending

# COMMITS WHILE A LANDED EPOCH DRAINS AND AT THE FALL OF BUSY
tb_busy_drain:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,87,+TEST=busy_drain,)

# COMMIT PENDING ACROSS THE WRITE THAT CLEARS DP_RESET
tb_busy_pending:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,88,+TEST=busy_pending,)
