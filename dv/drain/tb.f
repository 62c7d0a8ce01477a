+incdir+rtl/include
rtl/bnq_rst_drain.v
dv/drain/bnq_drain_tb.sv
