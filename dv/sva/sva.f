dv/sva/bnq_ram_sp_sva.sv
dv/sva/bnq_ram_1r1w_sva.sv
dv/sva/bnq_rst_sync_sva.sv
dv/sva/bnq_bind.sv
dv/sva/bnq_in_chk.sv
dv/sva/bnq_out_chk.sv
dv/sva/bnq_in_bind.sv
dv/sva/bnq_out_bind.sv
dv/sva/bnq_mimo_chk.sv
dv/sva/bnq_adapt_chk.sv
dv/sva/bnq_adapt_queue_chk.sv
dv/sva/bnq_adapt_switch_chk.sv
dv/sva/bnq_mimo_bind.sv
dv/sva/bnq_adapt_bind.sv
dv/sva/bnq_cpr_chk.sv
dv/sva/bnq_cpr_bind.sv
dv/sva/bnq_csr_chk.sv
dv/sva/bnq_mon_chk.sv
dv/sva/bnq_csr_bind.sv
dv/sva/bnq_mon_bind.sv
dv/sva/bnq_mlp_chk.sv
dv/sva/bnq_wmem_chk.sv
dv/sva/bnq_mlp_bind.sv
dv/sva/bnq_wmem_bind.sv
dv/sva/bnq_keep_pins_chk.sv
dv/sva/bnq_keep_bind.sv
dv/sva/bnq_formal_twins_chk.sv
dv/sva/bnq_formal_twins_bind.sv
dv/sva/bnq_tc_axi_chk.sv
dv/sva/bnq_tc_ctrl_chk.sv
dv/sva/bnq_tc_play_chk.sv
dv/sva/bnq_tc_cap_chk.sv
dv/sva/bnq_tc_bind.sv
dv/sva/bnq_formal_twins_tc_chk.sv
dv/sva/bnq_formal_twins_tc_bind.sv
