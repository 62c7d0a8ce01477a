-f rtl/bnq_macros.f
+incdir+rtl/include
dv/gate/bnq_gate_tc_reset_tb.sv
