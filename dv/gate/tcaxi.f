-f rtl/bnq_macros.f
+incdir+rtl/include
+incdir+dv/tc
dv/tcaxi/bnq_tc_axi_tb.sv
