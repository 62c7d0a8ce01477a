TOP_TESTS += tb_corner_bps_m4 tb_corner_bps_m2 tb_corner_bps_m1 tb_corner_sing_m4 tb_corner_sing_m1 \
	tb_corner_sing_clamp_m2 tb_corner_slip_m4 tb_corner_slip_m2 tb_corner_slip_m1 tb_corner_modes \
	tb_corner_budget tb_corner_sat_m2 tb_corner_sat_m1 tb_corner_dp_reset tb_corner_replace

# BPS WINDOW RANGE
tb_corner_bps_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,101,+TEST=corner_bps_m4,)

tb_corner_bps_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,102,+TEST=corner_bps_m2,)

tb_corner_bps_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,103,+TEST=corner_bps_m1,)

# POLARIZATION SINGULARITY
tb_corner_sing_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,111,+TEST=corner_sing_m4,)

tb_corner_sing_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,113,+TEST=corner_sing_m1,)

tb_corner_sing_clamp_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,112,+TEST=corner_sing_clamp_m2,)

# PHASE STEPS AND SLIPS AT A BEAT BOUNDARY
tb_corner_slip_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,121,+TEST=corner_slip_m4,)

tb_corner_slip_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,122,+TEST=corner_slip_m2,)

tb_corner_slip_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,123,+TEST=corner_slip_m1,)

# MODE CHANGES, BUDGETS AND RANGE
tb_corner_modes:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,131,+TEST=corner_modes,)

tb_corner_budget:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,132,+TEST=corner_budget,)

# FULL-SCALE INPUT
tb_corner_sat_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,142,+TEST=corner_sat_m2,)

tb_corner_sat_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,143,+TEST=corner_sat_m1,)

# RESETS AND THE INPUT BUFFER
tb_corner_dp_reset:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,151,+TEST=corner_dp_reset,)

tb_corner_replace:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,152,+TEST=corner_replace,)
