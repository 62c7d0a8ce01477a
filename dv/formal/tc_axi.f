--top bnq_tc_axi
bnq_tc_axi_addr.v
bnq_tc_axi_rd.v
bnq_tc_axi_wr.v
bnq_tc_axi.v
bnq_tc_axi_formal.sv
bnq_tc_axi_formal_bind.sv
