UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL :=

include $(sort $(wildcard dv/*/test.mk))
