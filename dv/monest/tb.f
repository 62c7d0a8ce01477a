+incdir+rtl/include
rtl/bnq_mon_est.v
dv/sva/bnq_mon_chk.sv
dv/monest/bnq_mon_est_tb.sv
