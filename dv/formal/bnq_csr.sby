[tasks]
one_landing
accept_idle
busy_span
locked_bank
dp_reset
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 24
timeout 300

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
one_landing: read_slang -D CSR_ONE_LANDING -f csr.f
accept_idle: read_slang -D CSR_ACCEPT_IDLE -f csr.f
busy_span: read_slang -D CSR_BUSY_SPAN -f csr.f
locked_bank: read_slang -D CSR_LOCKED_BANK -f csr.f
dp_reset: read_slang -D CSR_DP_RESET -f csr.f
reach: read_slang -D CSR_REACH -f csr.f
# The commit checker is a cut point, so any commit can pass or fail its checks.
cutpoint -blackbox
hierarchy -top bnq_csr
prep -top bnq_csr

[files]
csr.f
../../rtl/include/bnq_defs.vh
../../rtl/include/bnq_regs.vh
../../rtl/bnq_csr_check.v
../../rtl/bnq_csr_apb.v
../../rtl/bnq_csr_regs.v
../../rtl/bnq_csr_epoch.v
../../rtl/bnq_csr.v
bnq_csr_formal.sv
bnq_csr_formal_bind.sv
