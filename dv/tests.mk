UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL := tb_blocks_sweep_m4 tc_tail_edge

include $(sort $(wildcard dv/*/test.mk))
