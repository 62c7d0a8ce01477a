TOP_TESTS += tb_blocks_sweep_m4 tb_blocks_sweep_m2 tb_blocks_sweep_m1 tb_blocks_stream_m4 \
	tb_blocks_stream_m2 tb_blocks_stream_m1 tb_blocks_reset_m4 tb_blocks_reset_m2 tb_blocks_reset_m1 \
	tb_blocks_reset_snap_m4 tb_blocks_reset_snap_m2 tb_blocks_reset_snap_m1 tb_blocks_reset_snap_short \
	tb_blocks_late_restart

# STEP SIZES, BLOCK LENGTHS AND TAP COUNTS AT THE BLOCK GRID
tb_blocks_sweep_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,501,+TEST=blocks_sweep_m4,)

tb_blocks_sweep_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,502,+TEST=blocks_sweep_m2,)

tb_blocks_sweep_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,503,+TEST=blocks_sweep_m1,)

# STREAM ENDS AND PAUSES INSIDE A BLOCK
tb_blocks_stream_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,511,+TEST=blocks_stream_m4,)

tb_blocks_stream_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,512,+TEST=blocks_stream_m2,)

tb_blocks_stream_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,513,+TEST=blocks_stream_m1,)

# DATAPATH RESET INSIDE A BLOCK
tb_blocks_reset_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,521,+TEST=blocks_reset_m4,)

tb_blocks_reset_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,522,+TEST=blocks_reset_m2,)

tb_blocks_reset_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,523,+TEST=blocks_reset_m1,)

# DATAPATH RESET INSIDE A BLOCK, SNAPSHOT ARMED IN THE WRITE THAT SETS DP_RESET
tb_blocks_reset_snap_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,531,+TEST=blocks_reset_snap_m4,)

tb_blocks_reset_snap_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,532,+TEST=blocks_reset_snap_m2,)

tb_blocks_reset_snap_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,533,+TEST=blocks_reset_snap_m1,)

tb_blocks_reset_snap_short:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,534,+TEST=blocks_reset_snap_short,)

# LATE BEATS AROUND A COMMIT WITH RESTART
tb_blocks_late_restart:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,541,+TEST=blocks_late_restart,)
