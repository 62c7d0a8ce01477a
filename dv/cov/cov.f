dv/cov/bnq_cov.sv
dv/cov/bnq_cov_bind.sv
