TOP_TESTS += tb_pause

# The bnq_out twin still checks that consecutive stamps lie less than 2^15 cycles apart, which its proof
# no longer assumes. The pause breaks that, so the run ends with the twin's stamp order error.
KNOWN_FAIL += tb_pause

# PAUSE WITHOUT TLAST PAST THE STAMP RANGE
tb_pause:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,301,+TEST=pause,)
