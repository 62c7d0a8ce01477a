TOP_TESTS += tb_corner_bps_m4 tb_corner_bps_m2 tb_corner_bps_m1 tb_corner_sing_m4 tb_corner_sing_m1 \
	tb_corner_sing_clamp_m2 tb_corner_slip_m4 tb_corner_slip_m2 tb_corner_slip_m1 tb_corner_modes \
	tb_corner_budget tb_corner_sat_m2 tb_corner_sat_m1 tb_corner_dp_reset tb_corner_replace
TOP_TESTS += tb_corner_bps_m4_2 tb_corner_bps_m4_3 tb_corner_bps_m2_2 tb_corner_bps_m2_3 \
	tb_corner_bps_m1_2 tb_corner_bps_m1_3 tb_corner_sing_m4_2 tb_corner_sing_m4_3 tb_corner_sing_m1_2 \
	tb_corner_sing_m1_3 tb_corner_sing_clamp_m2_2 tb_corner_sing_clamp_m2_3 tb_corner_slip_m4_2 \
	tb_corner_slip_m4_3 tb_corner_slip_m2_2 tb_corner_slip_m2_3 tb_corner_slip_m1_2 tb_corner_slip_m1_3 \
	tb_corner_modes_2 tb_corner_modes_3 tb_corner_budget_2 tb_corner_budget_3 tb_corner_sat_m2_2 \
	tb_corner_sat_m2_3 tb_corner_sat_m1_2 tb_corner_sat_m1_3 tb_corner_dp_reset_2 tb_corner_dp_reset_3 \
	tb_corner_replace_2 tb_corner_replace_3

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

# THE SAME CASES WITH TWO MORE SEEDS EACH
tb_corner_bps_m4_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1101,+TEST=corner_bps_m4,)

tb_corner_bps_m4_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2101,+TEST=corner_bps_m4,)

tb_corner_bps_m2_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1102,+TEST=corner_bps_m2,)

tb_corner_bps_m2_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2102,+TEST=corner_bps_m2,)

tb_corner_bps_m1_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1103,+TEST=corner_bps_m1,)

tb_corner_bps_m1_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2103,+TEST=corner_bps_m1,)

tb_corner_sing_m4_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1111,+TEST=corner_sing_m4,)

tb_corner_sing_m4_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2111,+TEST=corner_sing_m4,)

tb_corner_sing_m1_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1113,+TEST=corner_sing_m1,)

tb_corner_sing_m1_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2113,+TEST=corner_sing_m1,)

tb_corner_sing_clamp_m2_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1112,+TEST=corner_sing_clamp_m2,)

tb_corner_sing_clamp_m2_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2112,+TEST=corner_sing_clamp_m2,)

tb_corner_slip_m4_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1121,+TEST=corner_slip_m4,)

tb_corner_slip_m4_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2121,+TEST=corner_slip_m4,)

tb_corner_slip_m2_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1122,+TEST=corner_slip_m2,)

tb_corner_slip_m2_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2122,+TEST=corner_slip_m2,)

tb_corner_slip_m1_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1123,+TEST=corner_slip_m1,)

tb_corner_slip_m1_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2123,+TEST=corner_slip_m1,)

tb_corner_modes_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1131,+TEST=corner_modes,)

tb_corner_modes_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2131,+TEST=corner_modes,)

tb_corner_budget_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1132,+TEST=corner_budget,)

tb_corner_budget_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2132,+TEST=corner_budget,)

tb_corner_sat_m2_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1142,+TEST=corner_sat_m2,)

tb_corner_sat_m2_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2142,+TEST=corner_sat_m2,)

tb_corner_sat_m1_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1143,+TEST=corner_sat_m1,)

tb_corner_sat_m1_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2143,+TEST=corner_sat_m1,)

tb_corner_dp_reset_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1151,+TEST=corner_dp_reset,)

tb_corner_dp_reset_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2151,+TEST=corner_dp_reset,)

tb_corner_replace_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,1152,+TEST=corner_replace,)

tb_corner_replace_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,2152,+TEST=corner_replace,)
