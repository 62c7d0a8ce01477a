-f rtl/bnq_macros.f
+incdir+rtl/include
+incdir+dv/tc
dv/gate/bnq_gate_tc_reset_tb.sv
