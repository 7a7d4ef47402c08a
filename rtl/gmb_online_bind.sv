bind gmb_online gmb_online_chk #(
    .CTRL_INDEX (CTRL_INDEX),
    .NUM_MACROS (NUM_MACROS),
    .MACRO_CFG  (MACRO_CFG),
    .LINK_STAGES(LINK_STAGES)
) u_online_chk (
    .clk(clk),
    .win_rst_n(win_rst_n),
    .access_online_cfg(access_online_cfg),
    .sched_online_active(sched_online_active),
    .online_sched_busy(online_sched_busy),
    .online_win_req(online_win_req),
    .win_gnt(win_gnt),
    .online_hub_win(online_hub_win),
    .online_hub_win_macro(online_hub_win_macro),
    .seq_sig_tag(seq_sig_tag),
    .reset_seen(reset_seen),
    .seq_stop(seq_stop),
    .base_q(base_q),
    .words_q(words_q),
    .count_q(count_q),
    .timeout_last_q(timeout_last_q)
);
