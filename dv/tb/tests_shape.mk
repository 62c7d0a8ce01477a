TOP_TESTS += tb_shape_m4 tb_shape_m2 tb_shape_m1 tb_shape_modes \
	$(foreach seed,1 2 3 4 5,tb_shape_random_$(seed))

# NETWORK SHAPE CHANGES EPOCH AFTER EPOCH, COUNTERS AFTER EVERY CHANGE
tb_shape_m4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,501,+TEST=shape_m4,)

tb_shape_m2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,502,+TEST=shape_m2,)

tb_shape_m1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,503,+TEST=shape_m1,)

tb_shape_modes:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,504,+TEST=shape_modes,)

# RANDOM SHAPES, RATES AND SOURCE GAPS IN ONE STREAM, FIVE SEEDS
tb_shape_random_1:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,511,+TEST=shape_random,)

tb_shape_random_2:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,512,+TEST=shape_random,)

tb_shape_random_3:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,513,+TEST=shape_random,)

tb_shape_random_4:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,514,+TEST=shape_random,)

tb_shape_random_5:
	$(call sim_test,$@,$(TB_F),$(TB_C),bnq_tb,515,+TEST=shape_random,)
