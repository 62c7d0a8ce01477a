UNIT_TESTS += cpr_random_seed1 cpr_random_seed2 cpr_full_rate cpr_slow_source cpr_rate1_n64 cpr_rate4_p64 \
	cpr_qam cpr_freq_loop cpr_qam_freq_loop cpr_loop_clamp cpr_slips cpr_random_start cpr_freq_loop_pads \
	cpr_windows_rate4 cpr_windows_rate2 cpr_windows_rate1 cpr_requant \
	cpr_qam_loop_clamp

CPR_TB_F := dv/cpr/tb.f
CPR_C = --c-include dv/model $(BNQ_MODEL_C) dv/cpr/bnq_cpr_loop_ref.c
CPR_DUT_MODULES := bnq_cpr bnq_cpr_nco bnq_cpr_fd bnq_cpr_angle bnq_cpr_bps bnq_cpr_metric bnq_cpr_out bnq_ram_1r1w

cpr_random_seed1:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,1,+slots=4000,)

cpr_random_seed2:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,2,+slots=4000,)

# One slot every clock, with frequent epoch changes.
cpr_full_rate:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,3,+slots=4000 +gap=0 +epoch=40,)

cpr_slow_source:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,4,+slots=3000 +gap=70 +fd=1,)

cpr_rate1_n64:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,5,+slots=4000 +rate=2 +n=7 +gap=5,)

cpr_rate4_p64:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,6,+slots=4000 +rate=0 +p=2 +epoch=30,)

cpr_qam:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,7,+slots=4000 +qam=1,)

# Long streams, so that many frequency blocks complete and land.
cpr_freq_loop:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,8,+slots=6000 +fd=1 +epoch=0 +stream=5 +freq=0.01,)

cpr_slips:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,9,+slots=4000 +pn=0.06 +noise=0.3,)

# Flop arrays and data registers start from random values.
cpr_random_start:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,10,+slots=2000,$(CPR_DUT_MODULES))

cpr_qam_freq_loop:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,11,+slots=4000 +qam=1 +fd=1 +epoch=0 +stream=5,)

# A gain shift of 0 drives the loop frequency into its clamp.
cpr_loop_clamp:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,13,+slots=3000 +fd=1 +ki=0 +epoch=0 +stream=5 +loop_clip=1,)

cpr_freq_loop_pads:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,12,+slots=3000 +fd=1 +fd_pads=1 +stream=60,)

# The same in 16QAM, where the decision-aided detector drives the clamp.
cpr_qam_loop_clamp:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,17,+slots=3000 +qam=1 +fmt=1 +fd=1 +ki=0 +epoch=0 +stream=5 +loop_clip=1,)

# WINDOW LENGTHS
# Each epoch takes the next window code, so every window length from 8 to 64 symbols runs in each mode.
cpr_windows_rate4:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,14,+slots=3000 +rate=0 +sweep_n=1 +epoch=30,)

cpr_windows_rate2:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,15,+slots=3000 +rate=1 +sweep_n=1 +epoch=30 +qam=1,)

cpr_windows_rate1:
	$(call sim_test,$@,$(CPR_TB_F),$(CPR_C),bnq_cpr_tb,16,+slots=3000 +rate=2 +sweep_n=1 +epoch=30 +gap=0,)

# ROUNDING AND SATURATION
# Every sum near the clip edges of one rotated component, against the arithmetic conventions.
cpr_requant:
	$(call sim_test,$@,dv/cpr/requant.f,,bnq_cpr_requant_tb,1,,)
