UNIT_TESTS += tcunit_seed1 tcunit_seed2 tcunit_random_start tcunit_restart

tcunit_seed1:
	$(call sim_test,$@,dv/tcunit/tb.f,,bnq_tcunit_tb,1,,)

tcunit_seed2:
	$(call sim_test,$@,dv/tcunit/tb.f,,bnq_tcunit_tb,2,,)

# Every flop of the test-chip units starts from a random value.
tcunit_random_start:
	$(call sim_test,$@,dv/tcunit/tb.f,,bnq_tcunit_tb,3,,bnq_rst_sync_keep bnq_tc_ctrl bnq_tc_play bnq_tc_cap bnq_tc_cmp bnq_ram_sp)

# A start after an aborted compare run, with the lock and the counters read in every cycle until
# the new run's first output beat leaves.

tcunit_restart:
	$(call sim_test,$@,dv/tcunit/tb.f,,bnq_tcunit_tb,4,+RESTART_AFTER_ABORT,)
