-f rtl/bnq_macros.f
+incdir+rtl/include
rtl/bnq_ram_sp.v
rtl/bnq_ram_1r1w.v
rtl/bnq_mlp_count.v
rtl/bnq_mlp_tile.v
rtl/bnq_mlp_post.v
rtl/bnq_mlp_array.v
rtl/bnq_mlp_window.v
rtl/bnq_mlp.v
rtl/bnq_wmem.v
dv/sva/bnq_mlp_chk.sv
dv/sva/bnq_wmem_chk.sv
dv/sva/bnq_mlp_bind.sv
dv/sva/bnq_wmem_bind.sv
dv/mlp/bnq_mlp_tb.sv
