`ifdef GMB_COVER

bind gmb_mem_wrap gmb_tb_cover_wrap #(
    .MACRO_INDEX(MACRO_INDEX)
) u_cover_wrap (
    .clk(clk),
    .lane_run(u_lane.u_issue.u_sequencer.run_q),
    .lane_down(u_lane.u_issue.u_addr_gen.down_q),
    .func_ce(func_ce),
    .func_stall(func_stall)
);

bind gmb_sequencer gmb_tb_cover_seq u_cover_seq (
    .clk(clk),
    .rst_n(rst_n),
    .run_q(run_q),
    .elem_pause(elem_q.pause),
    .elem_done(elem_done),
    .elem_end(addr_seq_elem_end)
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

bind gmb_collar gmb_tb_cover_collar u_cover_collar (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode_q),
    .win_stall(win_stall_q),
    .hold(wrap_collar_hold)
);

bind gmb_online gmb_tb_cover_online u_cover_online (
    .clk(clk),
    .rst_n(rst_n),
    .func_rst_n(func_rst_n),
    .state(state_q),
    .phase(u_seq.s0_q.phase),
    .macro(online_hub_win_macro)
);

`endif
