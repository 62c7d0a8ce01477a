--top bnq_csr
--blackboxed-module bnq_csr_check
bnq_csr_check.v
bnq_csr_apb.v
bnq_csr_regs.v
bnq_csr_epoch.v
bnq_csr.v
bnq_csr_formal.sv
bnq_csr_formal_bind.sv
