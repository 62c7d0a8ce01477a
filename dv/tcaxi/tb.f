+incdir+rtl/include
+incdir+dv/tc
rtl/bnq_tc_axi_addr.v
rtl/bnq_tc_axi_wr.v
rtl/bnq_tc_axi_rd.v
rtl/bnq_tc_axi.v
dv/sva/bnq_tc_axi_chk.sv
dv/sva/bnq_tc_bind.sv
dv/tcaxi/bnq_tc_axi_tb.sv
