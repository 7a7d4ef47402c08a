`ifdef GMB_COVER

bind gmb_mem_wrap gmb_tb_cover_wrap #(
    .MACRO_INDEX(MACRO_INDEX)
) u_cover_wrap (
    .clk(clk),
    .lane_run(u_lane.u_issue.u_sequencer.run_q),
    .lane_down(u_lane.u_issue.u_addr_gen.down_q),
    .issue_run_en(u_lane.wrap_lane_issue_run.run_en),
    .issue_op(u_lane.issue_lane_op),
    .elem_pause(u_lane.u_issue.u_sequencer.elem_q.pause),
    .elem_done(u_lane.u_issue.u_sequencer.elem_done),
    .elem_end(u_lane.u_issue.u_sequencer.addr_seq_elem_end),
    .test_mode(u_collar.test_mode_q),
    .win_stall(u_collar.win_stall_q),
    .hold(u_collar.wrap_collar_hold),
    .func_ce(func_ce),
    .func_stall(func_stall)
);

bind gmb_scheduler gmb_tb_cover_sched #(
    .NUM_MACROS(NUM_MACROS),
    .MACRO_CFG (MACRO_CFG)
) u_cover_sched (
    .clk(clk),
    .rst_n(rst_n),
    .stop_seen(stop_seen),
    .run_en(run_en),
    .start_fire(start_fire),
    .decision_current(decision_current),
    .pending(|pending_q),
    .winner_valid(winner_valid_s2),
    .winner(winner_s2),
    .budget(budget_q)
);

bind gmb_online gmb_tb_cover_online #(
    .CTRL_INDEX(CTRL_INDEX)
) u_cover_online (
    .clk(clk),
    .rst_n(rst_n),
    .func_rst_n(func_rst_n),
    .state(state_q),
    .phase(u_seq.s0_q.phase),
    .macro(online_hub_win_macro),
    .release_done(release_done),
    .release_restored(release_restored)
);

bind gmb_controller gmb_tb_cover_log #(
    .CTRL_INDEX(CTRL_INDEX)
) u_cover_log (
    .clk(clk),
    .rst_n(rst_n),
    .log_write(ctrl_hub_log_write),
    .log_entry(ctrl_hub_log_entry)
);

bind gmb_mem_wrap gmb_tb_cover_ecc_wrap #(
    .CFG(CFG),
    .MACRO_INDEX(MACRO_INDEX)
) u_cover_ecc_wrap (
    .clk(clk),
    .ecc_mode(settings_q.ecc),
    .test_mode(u_collar.test_mode_q),
    .win_open(u_collar.win_open),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .inject(u_collar.test_inject_q)
);

bind gmb_ecc_record gmb_tb_cover_ecc_record #(
    .CTRL_INDEX(CTRL_INDEX)
) u_cover_ecc_record (
    .clk(clk),
    .rst_n(rst_n),
    .corrected(corrected_count_q),
    .uncorrectable(uncorrectable_count_q),
    .clear(access_record_clear),
    .rec(rec_q)
);

`endif
