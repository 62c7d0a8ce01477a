+incdir+rtl/include
-f rtl/bnq_macros.f
rtl/bnq_rst_sync.v
rtl/bnq_ram_sp.v
rtl/bnq_ram_1r1w.v
-f dv/sva/sva.f
dv/ram/bnq_ram_sp_check.sv
dv/ram/bnq_ram_1r1w_check.sv
dv/ram/bnq_ram_tb.sv
