+incdir+rtl/include
rtl/bnq_csr_check.v
rtl/bnq_csr.v
rtl/bnq_mon.v
dv/sva/bnq_csr_chk.sv
dv/sva/bnq_mon_chk.sv
dv/sva/bnq_csr_bind.sv
dv/sva/bnq_mon_bind.sv
dv/csr/bnq_csr_tb.sv
