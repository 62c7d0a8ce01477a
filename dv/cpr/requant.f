+incdir+rtl/include
rtl/bnq_cpr_round.v
rtl/bnq_cpr_requant.v
dv/cpr/bnq_cpr_requant_tb.sv
