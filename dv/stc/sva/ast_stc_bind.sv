// ============================================================================
// ast_stc_bind.sv : checker binds of the self-test controller units
// ============================================================================

bind ast_stc ast_stc_pins_chk #(
    .CONFIG(CONFIG)
) u_pins_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .por_go      (por_go),
    .eng_start   (eng_start),
    .eng_done    (eng_done),
    .sys_release (sys_release),
    .sys_hold_req(sys_hold_req),
    .sys_hold_ack(sys_hold_ack)
);

bind ast_stc_seq ast_stc_seq_chk #(
    .NE(NE),
    .G (G)
) u_seq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ack_seen    (ack_seen),
    .step_table  (step_table),
    .cmd_abort   (cmd_abort),
    .eng_go      (eng_go),
    .eng_sel     (eng_sel),
    .eng_running (eng_running),
    .wd_start    (wd_start),
    .wd_timeout  (wd_timeout),
    .status_seq  (status_seq),
    .count_run   (count_run),
    .sys_hold_req(sys_hold_req),
    .sys_release (sys_release)
);

bind ast_stc_engine ast_stc_engine_chk #(
    .ACCEPT(ACCEPT)
) u_engine_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .eng_done (eng_done),
    .eng_pass (eng_pass),
    .go       (go),
    .sel      (sel),
    .expire   (expire),
    .eng_start(eng_start),
    .running  (running),
    .outcome  (outcome),
    .hung     (hung),
    .seen     (seen),
    .done_seen(done_seen)
);

bind ast_stc_timer ast_stc_timer_chk u_timer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .shift       (shift),
    .wd_start    (wd_start),
    .wd_timeout  (wd_timeout),
    .wd_expire   (wd_expire),
    .period      (period),
    .periodic    (periodic),
    .periodic_set(periodic_set),
    .timer_req   (timer_req),
    .hold_start  (hold_start),
    .hold_wait   (hold_wait),
    .hold_expire (hold_expire)
);
