+incdir+rtl/include
-f rtl/bnq_macros.f
rtl/bnq_ram_1r1w.v
rtl/bnq_agc.v
rtl/bnq_in.v
rtl/bnq_out.v
dv/sva/bnq_ram_1r1w_sva.sv
dv/sva/bnq_in_chk.sv
dv/sva/bnq_out_chk.sv
dv/sva/bnq_in_bind.sv
dv/sva/bnq_out_bind.sv
dv/inout/bnq_inout_tb.sv
