+incdir+rtl/include
rtl/bnq_rst_sync.v
rtl/bnq_rst_sync_keep.v
rtl/bnq_rst_drain.v
rtl/bnq_ram_sp.v
rtl/bnq_ram_1r1w.v
rtl/bnq_csr_check.v
rtl/bnq_csr_apb.v
rtl/bnq_csr_regs.v
rtl/bnq_csr_epoch.v
rtl/bnq_csr.v
rtl/bnq_in.v
rtl/bnq_agc.v
rtl/bnq_mimo_lane.v
rtl/bnq_mimo.v
rtl/bnq_adapt_err.v
rtl/bnq_adapt_sing.v
rtl/bnq_adapt_queue.v
rtl/bnq_adapt_switch.v
rtl/bnq_adapt_grad.v
rtl/bnq_adapt_tap.v
rtl/bnq_adapt.v
rtl/bnq_cpr_angle.v
rtl/bnq_cpr_round.v
rtl/bnq_cpr_requant.v
rtl/bnq_cpr_nco.v
rtl/bnq_cpr_fd.v
rtl/bnq_cpr_metric.v
rtl/bnq_cpr_bps.v
rtl/bnq_cpr_out.v
rtl/bnq_cpr.v
rtl/bnq_mlp_count.v
rtl/bnq_mlp_tile.v
rtl/bnq_mlp_post.v
rtl/bnq_mlp_array.v
rtl/bnq_mlp_window.v
rtl/bnq_mlp.v
rtl/bnq_wmem.v
rtl/bnq_mon.v
rtl/bnq_mon_est.v
rtl/bnq_mon_snap.v
rtl/bnq_out.v
rtl/bnq_top.v
