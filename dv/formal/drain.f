--top bnq_rst_drain
bnq_rst_drain.v
bnq_rst_drain_formal.sv
bnq_rst_drain_formal_bind.sv
