INOUT_MODEL_C := dv/inout/bnq_inout_ref.c $(sort $(wildcard dv/model/bnq_model*.c))
UNIT_TESTS += inout_rate4_full inout_rate1_overrun inout_rate2_corr inout_landing inout_agc_loop
UNIT_TESTS += inout_agc_restart inout_late inout_pads

# One beat per clock in mode 4, which never overruns.
inout_rate4_full:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,1,+mode0=0 +load=100 +beats=1500,)

# Bursts in mode 1 overrun the two places, with frame starts replacing the waiting beat.
inout_rate1_overrun:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,2,+mode0=2 +load=30 +burst=6 +sof=30 +last=5 +beats=1500,)

inout_rate2_corr:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,3,+mode0=1 +load=45 +burst=10 +sof=20 +beats=1500 +corr=1 +shift=2 +gain=1500,)

# Landings alternate the rate between the two settings sets, and some are inherited by a replacement.
inout_landing:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,4,+mode0=2 +mode1=1 +load=60 +burst=8 +sof=50 +last=4 +beats=2000 +land=100 +land_every=40 +corr=1 +shift=2,)

inout_agc_loop:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,5,+mode0=1 +mode1=2 +load=50 +burst=8 +sof=10 +last=1 +beats=1500 +land=200 +land_every=150 +agc_en=1 +agc_shift=6 +target=4000 +gain=180,)

inout_agc_restart:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,6,+mode0=0 +mode1=2 +load=70 +burst=8 +sof=10 +last=1 +beats=1500 +land=200 +land_every=150 +agc_en=1 +agc_shift=0 +target=65000 +gain=900 +restart=1 +corr=1 +shift=3,)

# The stand-in for the middle units is too slow for the latency, so every beat leaves late.
inout_late:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,7,+mode0=2 +load=30 +burst=20 +beats=800 +delay=122,)

inout_pads:
	$(call sim_test,$@,dv/inout/tb.f,$(INOUT_MODEL_C),bnq_inout_tb,8,+mode0=1 +load=4 +sof=5 +last=30 +beats=400,)
