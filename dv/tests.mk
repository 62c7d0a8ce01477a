UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL := tb_blocks_sweep_m4

include $(sort $(wildcard dv/*/test.mk))
