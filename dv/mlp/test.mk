MLP_MODEL_C := $(sort $(wildcard dv/model/bnq_model*.c))
UNIT_TESTS += mlp_seed1 mlp_seed2 mlp_seed3 mlp_random_start mlp_clip_limits

# PROGRAM
MLP_F := dv/mlp/tb.f
SIM_PROGRAMS += $(MLP_F)
MLP_PROGRAM := $(call sim_program,$(MLP_F),bnq_mlp_tb)

$(MLP_PROGRAM): $(SIM_SOURCES) $(MLP_F) $(wildcard dv/mlp/*.sv)
	$(call sim_program_build,$(MLP_F),bnq_mlp_tb,$(MLP_MODEL_C))

ifeq ($(SIM_MODE),program)
mlp_seed1 mlp_seed2 mlp_seed3 mlp_clip_limits: $(MLP_PROGRAM)
endif

mlp_seed1:
	$(call sim_test,$@,$(MLP_F),$(MLP_MODEL_C),bnq_mlp_tb,1,,)

mlp_seed2:
	$(call sim_test,$@,$(MLP_F),$(MLP_MODEL_C),bnq_mlp_tb,2,,)

mlp_seed3:
	$(call sim_test,$@,$(MLP_F),$(MLP_MODEL_C),bnq_mlp_tb,3,,)

# Every flop and RAM word of both units starts from a random value.
mlp_random_start:
	$(call sim_test,$@,$(MLP_F),$(MLP_MODEL_C),bnq_mlp_tb,4,,bnq_mlp bnq_mlp_window bnq_mlp_array bnq_mlp_tile bnq_mlp_post bnq_wmem bnq_ram_sp bnq_ram_1r1w)

# Output sums shifted onto, just past and just inside both limits of the output layer.
mlp_clip_limits:
	$(call sim_test,$@,$(MLP_F),$(MLP_MODEL_C),bnq_mlp_tb,5,+CLIP_LIMITS,)
