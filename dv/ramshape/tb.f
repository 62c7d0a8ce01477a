+incdir+rtl/include
-f rtl/bnq_macros.f
rtl/bnq_ram_1r1w.v
dv/ram/bnq_ram_1r1w_check.sv
dv/ramshape/bnq_ramshape_tb.sv
