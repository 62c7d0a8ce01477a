-f rtl/bnq_macros.f
+incdir+rtl/include
rtl/bnq_ram_1r1w.v
rtl/bnq_mimo_lane.v
rtl/bnq_mimo.v
rtl/bnq_adapt_err.v
rtl/bnq_adapt_sing.v
rtl/bnq_adapt_queue.v
rtl/bnq_adapt_switch.v
rtl/bnq_adapt_grad.v
rtl/bnq_adapt_tap.v
rtl/bnq_adapt.v
dv/sva/bnq_mimo_chk.sv
dv/sva/bnq_mimo_bind.sv
dv/sva/bnq_adapt_chk.sv
dv/sva/bnq_adapt_queue_chk.sv
dv/sva/bnq_adapt_switch_chk.sv
dv/sva/bnq_adapt_bind.sv
dv/adapt/bnq_adapt_tb.sv
