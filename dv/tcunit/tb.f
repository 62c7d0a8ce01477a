+incdir+rtl/include
-f rtl/bnq_macros.f
rtl/bnq_ram_sp.v
rtl/bnq_rst_sync_keep.v
rtl/bnq_tc_ctrl.v
rtl/bnq_tc_play.v
rtl/bnq_tc_cmp.v
rtl/bnq_tc_cap.v
-f dv/sva/sva.f
dv/tcunit/bnq_tcunit_tb.sv
