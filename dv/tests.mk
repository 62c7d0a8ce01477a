UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAIL := tb_blocks_reset_snap_m4 tb_blocks_reset_snap_m2 tb_blocks_reset_snap_m1 \
	tb_blocks_reset_snap_short

include $(sort $(wildcard dv/*/test.mk))
