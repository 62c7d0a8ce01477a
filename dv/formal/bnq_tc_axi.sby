[tasks]
read_burst
write_response
owned
read_progress
write_progress
reach

[options]
read_burst: mode prove
read_burst: depth 4
write_response: mode prove
write_response: depth 4
owned: mode prove
read_progress: mode bmc
read_progress: depth 20
write_progress: mode bmc
write_progress: depth 20
reach: mode cover
reach: depth 14
timeout 300

[engines]
read_burst: smtbmc bitwuzla
write_response: smtbmc bitwuzla
owned: abc pdr
read_progress: smtbmc bitwuzla
write_progress: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_burst: read_slang -D AXI_READ_BURST -f tc_axi.f
write_response: read_slang -D AXI_WRITE_RESPONSE -f tc_axi.f
owned: read_slang -D AXI_OWNED -f tc_axi.f
read_progress: read_slang -D AXI_READ_PROGRESS -f tc_axi.f
write_progress: read_slang -D AXI_WRITE_PROGRESS -f tc_axi.f
reach: read_slang -D AXI_REACH -f tc_axi.f
# The memories and the register file lie outside the slave, so their read data is free.
prep -top bnq_tc_axi

[files]
tc_axi.f
../../rtl/include/bnq_tc_defs.vh
../../rtl/bnq_tc_axi_addr.v
../../rtl/bnq_tc_axi_rd.v
../../rtl/bnq_tc_axi_wr.v
../../rtl/bnq_tc_axi.v
bnq_tc_axi_formal.sv
bnq_tc_axi_formal_bind.sv
