-f rtl/bnq_stream.f
rtl/bnq_tc_axi_addr.v
rtl/bnq_tc_axi_wr.v
rtl/bnq_tc_axi_rd.v
rtl/bnq_tc_axi.v
rtl/bnq_tc_ctrl.v
rtl/bnq_tc_play.v
rtl/bnq_tc_cmp.v
rtl/bnq_tc_cap.v
rtl/bnq_tc_top.v
