+incdir+rtl/include
rtl/bnq_mimo_lane.v
rtl/bnq_mimo.v
dv/sva/bnq_mimo_chk.sv
dv/sva/bnq_mimo_bind.sv
dv/mimo/bnq_mimo_tb.sv
