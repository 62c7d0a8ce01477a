-f rtl/bnq_macros.f
-f rtl/bnq_stream.f
-f dv/sva/sva.f
+incdir+dv/tb
dv/tb/bnq_tb.sv
