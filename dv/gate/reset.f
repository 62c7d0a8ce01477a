-f rtl/bnq_macros.f
+incdir+rtl/include
dv/gate/bnq_gate_reset_tb.sv
