ADAPT_C := --c-include dv/model dv/adapt/bnq_adapt_ref.c $(sort $(wildcard dv/model/bnq_model*.c))
UNIT_TESTS += adapt_seed1 adapt_seed2 adapt_random_start adapt_dd_long adapt_block_edges adapt_full_scale

adapt_seed1:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,1,+TAP_CHECK,)

adapt_seed2:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,2,+TAP_CHECK,)

# Every flop of both units starts from a random value.
adapt_random_start:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,3,+TAP_CHECK,bnq_mimo bnq_mimo_lane bnq_adapt bnq_adapt_err bnq_adapt_sing bnq_adapt_queue bnq_adapt_switch bnq_adapt_grad bnq_adapt_tap)

# Epochs without DD.EN after a DD epoch, each longer than 2^14 data slots.
adapt_dd_long:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,4,+LONG_AFTER_DD +TAP_CHECK,)

# Gaps, pads and epoch starts at the edges of 32-slot blocks, with the largest steps.
adapt_block_edges:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,5,+BLOCK_EDGES,)

# Errors and samples at full scale of both signs over 256-slot blocks.
adapt_full_scale:
	$(call sim_test,$@,dv/adapt/tb.f,$(ADAPT_C),bnq_adapt_tb,6,+FULL_SCALE,)
