TOP_TESTS += $(foreach seed,1 2 3 4 5 6 7 8 9 10,tb_counter_dp_reset_$(seed) tb_counter_epoch_$(seed))

# DATAPATH RESET UNDER TRAFFIC, TEN SEEDS
tb_counter_dp_reset_1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,201,+TEST=counter_dp_reset,)

tb_counter_dp_reset_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,202,+TEST=counter_dp_reset,)

tb_counter_dp_reset_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,203,+TEST=counter_dp_reset,)

tb_counter_dp_reset_4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,204,+TEST=counter_dp_reset,)

tb_counter_dp_reset_5:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,205,+TEST=counter_dp_reset,)

tb_counter_dp_reset_6:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,206,+TEST=counter_dp_reset,)

tb_counter_dp_reset_7:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,207,+TEST=counter_dp_reset,)

tb_counter_dp_reset_8:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,208,+TEST=counter_dp_reset,)

tb_counter_dp_reset_9:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,209,+TEST=counter_dp_reset,)

tb_counter_dp_reset_10:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,210,+TEST=counter_dp_reset,)

# EPOCH CHANGES THAT CUT A PENDING BLOCK, TEN SEEDS
tb_counter_epoch_1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,221,+TEST=counter_epoch,)

tb_counter_epoch_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,222,+TEST=counter_epoch,)

tb_counter_epoch_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,223,+TEST=counter_epoch,)

tb_counter_epoch_4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,224,+TEST=counter_epoch,)

tb_counter_epoch_5:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,225,+TEST=counter_epoch,)

tb_counter_epoch_6:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,226,+TEST=counter_epoch,)

tb_counter_epoch_7:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,227,+TEST=counter_epoch,)

tb_counter_epoch_8:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,228,+TEST=counter_epoch,)

tb_counter_epoch_9:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,229,+TEST=counter_epoch,)

tb_counter_epoch_10:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,230,+TEST=counter_epoch,)
