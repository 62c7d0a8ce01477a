UNIT_TESTS += ramshape_seed1

# RAM shapes that no unit of the engine uses yet, built from the same macros.
ramshape_seed1:
	$(call sim_test,$@,dv/ramshape/tb.f,,bnq_ramshape_tb,1,,)
