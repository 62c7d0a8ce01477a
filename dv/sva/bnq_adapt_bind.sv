bind bnq_adapt bnq_adapt_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_cfg0         (csr_cfg0),
    .csr_cfg1         (csr_cfg1),
    .csr_taps0        (csr_taps0),
    .csr_taps1        (csr_taps1),
    .mimo_take        (mimo_take),
    .mimo_take_tag    (mimo_take_tag),
    .adapt_taps       (adapt_taps),
    .adapt_dd         (adapt_dd),
    .adapt_sing       (adapt_sing),
    .adapt_sat_err    (adapt_sat_err),
    .adapt_sat_loop   (adapt_sat_loop),
    .adapt_take_data  (adapt_take_data),
    .adapt_take_estart(adapt_take_estart),
    .adapt_take_load  (adapt_take_load),
    .adapt_take_first (adapt_take_first),
    .adapt_take_apply (adapt_take_apply),
    .adapt_fifo_re    (adapt_fifo_re),
    .adapt_fifo_raddr (adapt_fifo_raddr),
    .adapt_wr_ptr_q   (adapt_wr_ptr_q),
    .adapt_out_data   (adapt_out_data),
    .adapt_blocks_q   (adapt_blocks_q),
    .adapt_q_push     (adapt_q_push),
    .adapt_q_enter    (adapt_q_enter),
    .adapt_direct     (adapt_direct),
    .adapt_out_blk_cfg(adapt_out_blk_cfg),
    .adapt_block_end  (adapt_block_end),
    .adapt_sing_busy  (adapt_sing_busy),
    .adapt_sing_done  (adapt_sing_done),
    .adapt_sing_en_s10(adapt_sing_en_s10),
    .adapt_hand_over  (adapt_hand_over),
    .adapt_cur_reset  (adapt_cur_reset),
    .adapt_grad_copies(adapt_grad_valid_s8 == {ADAPT_GRAD_GROUPS{adapt_ctl_q[8][CTL_VALID]}}
        && adapt_grad_first_s8 == {ADAPT_GRAD_GROUPS{adapt_ctl_q[8][CTL_FIRST]}})
);

bind bnq_adapt_queue bnq_adapt_queue_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_push (queue_push),
    .queue_pop  (queue_pop),
    .queue_pop_q(queue_pop_q),
    .queue_enter(queue_enter)
);

bind bnq_adapt_switch bnq_adapt_switch_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .switch_valid_s5  (switch_valid_s5),
    .switch_load_s5   (switch_load_s5),
    .switch_dd_en_s5  (switch_dd_en_s5),
    .switch_eval_s5   (switch_eval_s5),
    .switch_dd_slot_s5(switch_dd_slot_s5),
    .switch_dd_mode   (switch_dd_mode)
);
