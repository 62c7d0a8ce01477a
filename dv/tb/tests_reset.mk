TOP_TESTS += tb_dp_reset_again tb_dp_reset_again_m2 tb_dp_reset_again_m1 \
	tb_dp_reset_seg_m4 tb_dp_reset_seg_m2 tb_dp_reset_seg_m1 \
	tb_bank_rmw_reset

# DATAPATH RESET SET AGAIN DURING ITS DRAIN
tb_dp_reset_again:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,401,+TEST=dp_reset_again,)

tb_dp_reset_again_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,402,+TEST=dp_reset_again_m2,)

tb_dp_reset_again_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,403,+TEST=dp_reset_again_m1,)

# DATAPATH RESET 1 TO 16 BEATS INTO A SEGMENT
tb_dp_reset_seg_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,404,+TEST=dp_reset_seg_m4,)

tb_dp_reset_seg_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,405,+TEST=dp_reset_seg_m2,)

tb_dp_reset_seg_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,406,+TEST=dp_reset_seg_m1,)

# RST_N BETWEEN CLOCK EDGES IN THE WRITE CYCLE OF A BANK READ-MODIFY-WRITE
tb_bank_rmw_reset:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,407,+TEST=bank_rmw_reset,)
