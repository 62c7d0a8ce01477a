-f rtl/bnq_macros.f
+incdir+rtl/include
dv/tcaxi/bnq_tc_axi_tb.sv
