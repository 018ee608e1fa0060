// ============================================================================
// ast_lbist_bind.sv : checker binds of the logic BIST units
// ============================================================================

bind ast_lbist ast_lbist_apb_chk #(
    .CH    (AST_LBIST_CH),
    .E     (AST_LBIST_E),
    .K     (AST_LBIST_K),
    .LCHAIN(AST_LBIST_LCHAIN),
    .LMAX  (AST_LBIST_LMAX)
) u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .done   (done),
    .pass   (pass)
);

bind ast_lbist_ctrl ast_lbist_capture_chk u_capture_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .set_s      (set_s),
    .set_p      (set_p),
    .test_mode  (test_mode),
    .scan_en    (scan_en),
    .core_clk_en(core_clk_en)
);

bind ast_lbist_ctrl ast_lbist_load_chk u_load_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_go       (run_go),
    .run_mode     (run_mode),
    .abort_req    (abort_req),
    .set_n        (set_n),
    .set_l        (set_l),
    .set_d        (set_d),
    .set_s        (set_s),
    .set_p        (set_p),
    .test_mode    (test_mode),
    .scan_en      (scan_en),
    .core_clk_en  (core_clk_en),
    .prpg_seed    (prpg_seed),
    .prpg_clear   (prpg_clear),
    .prpg_step    (prpg_step),
    .chain_load   (chain_load),
    .unload_sample(unload_sample),
    .unload_valid (unload_valid),
    .misr_clear   (misr_clear),
    .run_end      (run_end),
    .pattern      (pattern)
);

bind ast_lbist_ctrl ast_lbist_word_chk u_word_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_go       (run_go),
    .run_mode     (run_mode),
    .abort_req    (abort_req),
    .set_l        (set_l),
    .set_i        (set_i),
    .set_s        (set_s),
    .ch_word_valid(ch_word_valid),
    .scan_en      (scan_en),
    .core_clk_en  (core_clk_en),
    .prpg_step    (prpg_step),
    .chain_load   (chain_load),
    .run_end      (run_end),
    .overrun      (overrun)
);

bind ast_lbist_compactor ast_lbist_compactor_chk #(
    .CH  (CH),
    .K   (K),
    .COLS(COLS)
) u_compactor_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .chain_so    (chain_so),
    .sample      (sample),
    .sample_valid(sample_valid),
    .mask        (mask),
    .ch_out      (ch_out),
    .ch_out_valid(ch_out_valid)
);

bind ast_lbist_misr ast_lbist_misr_chk #(
    .K        (K),
    .MISR_POLY(MISR_POLY),
    .MISR_IN  (MISR_IN)
) u_misr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .enable  (enable),
    .in_valid(in_valid),
    .in_data (in_data),
    .golden  (golden),
    .state   (state),
    .match   (match)
);
