dv/cov/bnq_tc_cov.sv
dv/cov/bnq_tc_cov_bind.sv
