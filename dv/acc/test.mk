# ACCURACY AND NETWORK TRAINING
# These runs measure the performance targets as part of make test.
# Each prints its figures with the target and exits 1 when the target is missed.
ACC_TARGETS := acc_snr acc_slip acc_converge_qpsk acc_converge_16qam acc_mlp acc_monitor
TOP_TESTS += $(ACC_TARGETS)
ACC_DIR = $(BUILD)/acc
ACC_CC := cc -O2 -std=c11 -Wall
ACC_INCLUDE := -Idv/model -Idv/acc -Isw
ACC_MODEL_C = $(filter-out dv/model/bnq_channel.c dv/model/bnq_float.c,$(wildcard dv/model/*.c))
ACC_COMMON_C := dv/acc/bnq_run.c dv/model/bnq_channel.c dv/model/bnq_float.c
MLP_DEFAULT := dv/tests/cases/mlp_default_mode4.hex
MLP_DEFAULT_FLOAT := dv/tests/cases/mlp_default_mode4_float.txt
TRAIN_SYMBOLS := 524288
TRAIN_SEED := 11

.PHONY: acc $(ACC_TARGETS) train_mlp

$(ACC_DIR)/bnq_acc: dv/acc/bnq_acc.c $(ACC_COMMON_C) $(ACC_MODEL_C) $(wildcard dv/model/*.h dv/acc/*.h)
	@mkdir -p $(ACC_DIR)
	$(ACC_CC) $(ACC_INCLUDE) -o $@ dv/acc/bnq_acc.c $(ACC_COMMON_C) $(ACC_MODEL_C) -lm

$(ACC_DIR)/bnq_train_data: dv/train/bnq_train_data.c $(ACC_COMMON_C) $(ACC_MODEL_C) $(wildcard dv/model/*.h dv/acc/*.h)
	@mkdir -p $(ACC_DIR)
	$(ACC_CC) $(ACC_INCLUDE) -o $@ dv/train/bnq_train_data.c $(ACC_COMMON_C) $(ACC_MODEL_C) -lm

$(ACC_DIR)/bnq_acc_mon: dv/acc/bnq_acc_mon.c $(ACC_COMMON_C) $(ACC_MODEL_C) $(wildcard dv/model/*.h dv/acc/*.h)
	@mkdir -p $(ACC_DIR)
	$(ACC_CC) $(ACC_INCLUDE) -o $@ dv/acc/bnq_acc_mon.c $(ACC_COMMON_C) $(ACC_MODEL_C) -lm

# A run passes only when it exits 0 and its log ends with TEST PASSED.
# $(call acc_run,name,arguments[,program])
define acc_run
	@mkdir -p $(TEST_DIR)/$(1) $(TEST_DIR)/status
	@rm -f $(TEST_DIR)/status/$(1)
	@echo "run        $(1)"
	@status=0; \
	timeout $(TEST_TIMEOUT) $(ACC_DIR)/$(if $(3),$(3),bnq_acc) $(2) > $(TEST_DIR)/$(1)/sim.log 2>&1 < /dev/null || status=$$?; \
	last=$$(grep -v '^[[:space:]]*$$' $(TEST_DIR)/$(1)/sim.log | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$$last" = "TEST PASSED" ]; then \
		echo pass > $(TEST_DIR)/status/$(1); \
	else \
		echo fail > $(TEST_DIR)/status/$(1); \
		echo "$(1): exit $$status, see $(TEST_DIR)/$(1)/sim.log"; \
		exit 1; \
	fi
endef

acc_snr: $(ACC_DIR)/bnq_acc
	$(call acc_run,$@,snr)

# Slip flags over the channel of acc_snr.
acc_slip: $(ACC_DIR)/bnq_acc
	$(call acc_run,$@,slip)

acc_converge_qpsk: $(ACC_DIR)/bnq_acc
	$(call acc_run,$@,converge-qpsk)

acc_converge_16qam: $(ACC_DIR)/bnq_acc
	$(call acc_run,$@,converge-16qam)

acc_mlp: $(ACC_DIR)/bnq_acc
	$(call acc_run,$@,mlp $(MLP_DEFAULT) $(MLP_DEFAULT_FLOAT))

# The monitor's SNR estimate against the double path, reference model only.
acc_monitor: $(ACC_DIR)/bnq_acc_mon
	$(call acc_run,$@,,bnq_acc_mon)

acc:
	@status=0; \
	for name in $(ACC_TARGETS); do $(MAKE) --no-print-directory $$name || status=1; done; \
	exit $$status

# The default network is trained on the fixed-point linear path's symbols.
train_mlp: $(ACC_DIR)/bnq_train_data
	@mkdir -p $(dir $(MLP_DEFAULT))
	$(ACC_DIR)/bnq_train_data $(ACC_DIR)/train_linear.bin $(TRAIN_SYMBOLS) $(TRAIN_SEED)
	python3 dv/train/train_mlp.py $(ACC_DIR)/train_linear.bin $(MLP_DEFAULT) $(MLP_DEFAULT_FLOAT)
