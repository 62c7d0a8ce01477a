dv/sva/bnq_ram_sp_sva.sv
dv/sva/bnq_ram_1r1w_sva.sv
dv/sva/bnq_rst_sync_sva.sv
dv/sva/bnq_bind.sv
