bind gmb_mem_wrap gmb_mem_wrap_chk #(
    .CFG(CFG),
    .LINK_STAGES(LINK_STAGES)
) u_mem_wrap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .win_rst_n(win_rst_n),
    .hub_wrap_link(hub_wrap_link),
    .wrap_hub_link(wrap_hub_link),
    .credit_q(8'(credit_q)),
    .pool_held_q(pool_held_q),
    .lane_wrap_push(lane_wrap_push),
    .lane_wrap_push_entry(lane_wrap_push_entry),
    .run_clear(run_clear),
    .run_not_analysed(run_not_analysed),
    .collar_wrap_ecc_event(collar_wrap_ecc_event),
    .hub_wrap_win(hub_wrap_win),
    .collar_wrap_win_stall(collar_wrap_win_stall)
);

bind gmb_lane gmb_lane_chk #(
    .CFG(CFG),
    .LINK_STAGES(LINK_STAGES)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wrap_lane_run_en(wrap_lane_run_en),
    .lane_flush(lane_flush),
    .wrap_lane_run_count(wrap_lane_run_count),
    .issue_lane_op(issue_lane_op),
    .issue_lane_busy(issue_lane_busy),
    .lane_collar_ce(lane_collar_ce),
    .lane_collar_we(lane_collar_we),
    .lane_collar_inject(lane_collar_inject),
    .ecc_mode(ecc_mode),
    .compare_fifo_push(lane_wrap_push),
    .compare_fifo_entry(compare_fifo_entry),
    .lane_wrap_fifo_low(lane_wrap_fifo_low)
);

bind gmb_fail_fifo gmb_fail_fifo_chk #(
    .CFG(CFG),
    .DEPTH(DEPTH),
    .LOW_MARGIN(LOW_MARGIN)
) u_fail_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_fifo_flush(lane_fifo_flush),
    .lane_fifo_run_en(lane_fifo_run_en),
    .compare_fifo_push(compare_fifo_push),
    .compare_fifo_entry(compare_fifo_entry),
    .wrap_fifo_pop(wrap_fifo_pop),
    .fifo_wrap_head(fifo_wrap_head),
    .fifo_wrap_empty(fifo_wrap_empty),
    .fifo_wrap_low(fifo_wrap_low),
    .push(push),
    .count(8'(count_q))
);

bind gmb_collar gmb_collar_chk #(
    .CFG(CFG)
) u_collar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .win_rst_n(win_rst_n),
    .func_rst_n(func_rst_n),
    .run_en(wrap_collar_run_en),
    .flush(flush),
    .test_mode_q(test_mode_q),
    .test_wait_q(test_wait_q),
    .hold(wrap_collar_hold),
    .win_req(win_req),
    .win_gnt(win_gnt),
    .win_stall_q(win_stall_q),
    .win_collar(win_collar),
    .test_valid_q(test_valid_q),
    .test_we_q(test_we_q),
    .test_addr_q(test_addr_q),
    .test_wdata_q(test_wdata_q),
    .test_inject_q(test_inject_q),
    .ecc_mode(wrap_collar_ecc_mode),
    .test_read_valid_q(test_read_valid_q),
    .test_raddr_q(test_raddr_q),
    .lane_collar_ce(lane_collar_ce),
    .lane_collar_we(lane_collar_we),
    .lane_collar_addr(lane_collar_addr),
    .lane_collar_re(lane_collar_re),
    .lane_collar_raddr(lane_collar_raddr),
    .func_ce(func_ce),
    .func_we(func_we),
    .func_addr(func_addr),
    .func_wdata(func_wdata),
    .func_mask(func_mask),
    .func_re(func_re),
    .func_raddr(func_raddr),
    .func_rdata(func_rdata),
    .func_ecc_corrected(func_ecc_corrected),
    .func_ecc_uncorrectable(func_ecc_uncorrectable),
    .ecc_event(collar_wrap_ecc_event),
    .func_stall(func_stall),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_wdata(mem_wdata),
    .mem_mask(mem_mask),
    .mem_re(mem_re),
    .mem_raddr(mem_raddr),
    .mem_rdata(mem_rdata),
    .return_valid(return_valid),
    .return_push(return_push),
    .return_pop(return_pop),
    .return_bypass(return_bypass),
    .return_count(4'(return_count_q)),
    .lane_rdata(collar_lane_rdata),
    .lane_syndrome(collar_lane_syndrome),
    .lane_class(collar_lane_class)
);

bind gmb_repair_seg gmb_repair_seg_chk #(
    .CFG(CFG)
) u_repair_seg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .func_rst_n(func_rst_n),
    .win_rst_n(win_rst_n),
    .wrap_seg_hold(wrap_seg_hold),
    .wrap_seg_shift(wrap_seg_shift),
    .wrap_seg_capture(wrap_seg_capture),
    .wrap_seg_update(wrap_seg_update),
    .wrap_seg_update_all(wrap_seg_update_all),
    .bira_seg_result(bira_seg_result),
    .wanted(wanted),
    .repair_q(repair_q),
    .seg_wrap_loaded(seg_wrap_loaded),
    .seg_mem_repair(seg_mem_repair)
);

bind gmb_bira gmb_bira_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_bira_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wrap_bira_run_en(wrap_bira_run_en),
    .wrap_bira_not_analysed(wrap_bira_not_analysed),
    .clear(clear),
    .flush(flush),
    .accept(fail_accept),
    .stage_valid(fail_valid_s1_q),
    .push(push),
    .search_start(search_start),
    .pop(loop_pop),
    .head_valid(head_valid),
    .alloc(loop_alloc),
    .unrep(loop_unrep),
    .queue_count(8'(queue_count)),
    .row_free(row_free),
    .col_free(col_free),
    .used_row_en_q(used_row_en_q),
    .used_col_en_q(used_col_en_q),
    .loop_row_en(loop_row_en),
    .loop_col_en(loop_col_en),
    .used(used),
    .bira_wrap_result(bira_wrap_result)
);
