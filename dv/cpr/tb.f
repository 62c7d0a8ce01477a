-f rtl/bnq_macros.f
+incdir+rtl/include
rtl/bnq_ram_1r1w.v
rtl/bnq_cpr_angle.v
rtl/bnq_cpr_round.v
rtl/bnq_cpr_requant.v
rtl/bnq_cpr_nco.v
rtl/bnq_cpr_fd.v
rtl/bnq_cpr_metric.v
rtl/bnq_cpr_bps.v
rtl/bnq_cpr_out.v
rtl/bnq_cpr.v
-f dv/sva/sva.f
dv/cpr/bnq_cpr_tb.sv
