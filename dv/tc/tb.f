-f rtl/bnq_macros.f
-f rtl/bnq_tc.f
-f dv/sva/sva.f
+incdir+dv/tc
dv/tc/bnq_tc_probe.sv
dv/tc/bnq_tc_bind.sv
dv/tc/bnq_tc_tb.sv
