+incdir+rtl/include
rtl/bnq_csr_check.v
rtl/bnq_csr_apb.v
rtl/bnq_csr_regs.v
rtl/bnq_csr_epoch.v
rtl/bnq_csr.v
rtl/bnq_rst_drain.v
rtl/bnq_mon.v
rtl/bnq_mon_est.v
rtl/bnq_mon_snap.v
dv/sva/bnq_csr_chk.sv
dv/sva/bnq_mon_chk.sv
dv/sva/bnq_csr_bind.sv
dv/sva/bnq_mon_bind.sv
dv/csr/bnq_csr_tb.sv
