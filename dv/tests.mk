UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL := tc_tail_edge

include $(sort $(wildcard dv/*/test.mk))
