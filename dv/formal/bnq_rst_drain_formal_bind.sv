bind bnq_rst_drain bnq_rst_drain_formal u_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_dp_rst_n  (csr_dp_rst_n),
    .csr_input_open_next(csr_input_open_next),
    .drain_hold    (drain_hold),
    .drain_dp_rst_n(drain_dp_rst_n),
    .drain_ready   (drain_ready),
    .drain_state_q (drain_state_q),
    .drain_age_q   (drain_age_q),
    .drain_reset_seen_q(drain_reset_seen_q)
);
