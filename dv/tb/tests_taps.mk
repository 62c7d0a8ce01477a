TOP_TESTS += tb_taps_dp_reset tb_taps_rst tb_taps_pending

# UNCOMMITTED TAPS ACROSS A DATAPATH RESET
tb_taps_dp_reset:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,321,+TEST=taps_dp_reset,)

# UNCOMMITTED TAPS AFTER RST_N
tb_taps_rst:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,322,+TEST=taps_rst,)

# A COMMIT WITH OTHER TAPS PENDING ACROSS A DATAPATH RESET
tb_taps_pending:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,323,+TEST=taps_pending,)
