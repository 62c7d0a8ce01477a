-f rtl/bnq_macros.f
+incdir+rtl/include
+incdir+dv/tb
dv/tb/bnq_tb.sv
dv/gate/bnq_gate_top_shell.sv
