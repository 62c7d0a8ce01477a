--top bnq_csr
--blackboxed-module bnq_csr_check
bnq_csr.v
bnq_csr_check.v
bnq_csr_formal.sv
bnq_csr_formal_bind.sv
