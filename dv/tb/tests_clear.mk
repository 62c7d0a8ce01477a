TOP_TESTS += tb_clear_ahead tb_clear_moved_m4_1 tb_clear_moved_m4_2 tb_clear_moved_m2 tb_clear_moved_m1

# CNT_CLEAR AHEAD OF 20 BEATS AT ONE A CYCLE
tb_clear_ahead:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,301,+TEST=clear_ahead,)

# CNT_CLEAR AMONG INPUT AND OUTPUT BEATS, AND AMONG OVERRUNS
tb_clear_moved_m4_1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,311,+TEST=clear_moved_m4,)

tb_clear_moved_m4_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,312,+TEST=clear_moved_m4,)

tb_clear_moved_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,313,+TEST=clear_moved_m2,)

tb_clear_moved_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,314,+TEST=clear_moved_m1,)
