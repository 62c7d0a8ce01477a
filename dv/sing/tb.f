+incdir+rtl/include
rtl/bnq_adapt_sing.v
dv/sing/bnq_sing_tb.sv
