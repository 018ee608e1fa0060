// ============================================================================
// ast_lbist.v : logic BIST with scan compression, top level
// ============================================================================

module ast_lbist #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    por_start,
    done,
    pass,
    test_mode,
    scan_en,
    core_clk_en,
    chain_si,
    chain_so,
    ch_in_valid,
    ch_in,
    ch_out_valid,
    ch_out
);

  `include "ast_lbist_defs.vh"
  `include "ast_lbist_cfg.vh"

  localparam integer REG_W = 32;
  localparam integer STRB_W = 4;
  localparam integer PROT_W = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AST_LBIST_ADDR_W-1:0] paddr;
  input wire [REG_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  input wire [PROT_W-1:0] pprot;
  output wire [REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // power-on request and result
  input wire por_start;
  output wire done;
  output wire pass;

  // core
  output wire test_mode;
  output wire scan_en;
  output wire core_clk_en;
  output wire [AST_LBIST_CH-1:0] chain_si;
  input wire [AST_LBIST_CH-1:0] chain_so;

  // tester channels
  input wire ch_in_valid;
  input wire [AST_LBIST_E-1:0] ch_in;
  output wire ch_out_valid;
  output wire [AST_LBIST_K-1:0] ch_out;

  // ==========================================================================
  // Configuration check
  // ==========================================================================
  // Verilog-2005 has no elaboration-time error, so a refused row
  // instantiates a module that does not exist and names the fault.
  generate
    if (AST_LBIST_CFG_OK == 0) begin : g_cfg_refused
      ast_lbist_config_row_breaks_a_limit u_refused ();
    end
  endgenerate

  // ==========================================================================
  // Reset and power-on request
  // ==========================================================================
  wire rst_sync_n;
  wire por_sync;

  ast_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ast_sync #(
      .WIDTH(1)
  ) u_por_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (por_start),
      .q    (por_sync)
  );

  assign pready = rst_sync_n;

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire [AST_LBIST_RING_W-1:0] set_seed;
  wire [AST_LBIST_N_W-1:0] set_n;
  wire [AST_LBIST_L_W-1:0] set_l;
  wire [AST_LBIST_D_W-1:0] set_d;
  wire [AST_LBIST_I_W-1:0] set_i;
  wire [AST_LBIST_S_W-1:0] set_s;
  wire [AST_LBIST_P_W-1:0] set_p;
  wire [AST_LBIST_MISR_W-1:0] set_golden;
  wire [AST_LBIST_CH-1:0] set_mask;

  wire run_mode;
  wire run_go;
  wire abort_req;
  wire run_end;
  wire overrun;
  wire [AST_LBIST_LOAD_W-1:0] pattern;

  wire [AST_LBIST_RING_W-1:0] prpg_state;
  wire [AST_LBIST_RING_W-1:0] prpg_state_next;
  wire [AST_LBIST_MISR_W-1:0] misr_state;
  wire misr_match;

  ast_lbist_regs #(
      .CH        (AST_LBIST_CH),
      .E         (AST_LBIST_E),
      .K         (AST_LBIST_K),
      .LCHAIN    (AST_LBIST_LCHAIN),
      .LMAX      (AST_LBIST_LMAX),
      .RST_SEED  (AST_LBIST_SEED),
      .RST_N     (AST_LBIST_N),
      .RST_L     (AST_LBIST_L),
      .RST_D     (AST_LBIST_D),
      .RST_I     (AST_LBIST_I),
      .RST_S     (AST_LBIST_S),
      .RST_P     (AST_LBIST_P),
      .RST_GOLDEN(AST_LBIST_GOLDEN),
      .RST_MASK  (AST_LBIST_MASK)
  ) u_regs (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pslverr   (pslverr),
      .por_sync  (por_sync),
      .set_seed  (set_seed),
      .set_n     (set_n),
      .set_l     (set_l),
      .set_d     (set_d),
      .set_i     (set_i),
      .set_s     (set_s),
      .set_p     (set_p),
      .set_golden(set_golden),
      .set_mask  (set_mask),
      .run_mode  (run_mode),
      .run_go    (run_go),
      .abort_req (abort_req),
      .run_end   (run_end),
      .overrun   (overrun),
      .pattern   (pattern),
      .prpg_state(prpg_state),
      .misr_state(misr_state),
      .misr_match(misr_match),
      .done      (done),
      .pass      (pass)
  );

  // ==========================================================================
  // Run control
  // ==========================================================================
  wire ch_word_valid;
  wire prpg_seed;
  wire prpg_clear;
  wire prpg_step;
  wire chain_load;
  wire unload_sample;
  wire unload_valid;
  wire misr_clear;

  ast_lbist_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .run_go       (run_go),
      .run_mode     (run_mode),
      .abort_req    (abort_req),
      .set_n        (set_n),
      .set_l        (set_l),
      .set_d        (set_d),
      .set_i        (set_i),
      .set_s        (set_s),
      .set_p        (set_p),
      .ch_word_valid(ch_word_valid),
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
      .overrun      (overrun),
      .pattern      (pattern)
  );

  // ==========================================================================
  // Load side
  // ==========================================================================
  // The channel word is injected only in compression mode.
  ast_lbist_prpg #(
      .E        (AST_LBIST_E),
      .RING_POLY(AST_LBIST_RING_POLY),
      .INJ      (AST_LBIST_INJ)
  ) u_prpg (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .ch_in_valid  (ch_in_valid),
      .ch_in        (ch_in),
      .seed         (set_seed),
      .seed_load    (prpg_seed),
      .clear        (prpg_clear),
      .step         (prpg_step),
      .inject       (run_mode),
      .ch_word_valid(ch_word_valid),
      .state        (prpg_state),
      .state_next   (prpg_state_next)
  );

  ast_lbist_phase_shift #(
      .CH(AST_LBIST_CH),
      .PS(AST_LBIST_PS)
  ) u_phase_shift (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .state_next(prpg_state_next),
      .load      (chain_load),
      .chain_si  (chain_si)
  );

  // ==========================================================================
  // Unload side
  // ==========================================================================
  ast_lbist_compactor #(
      .CH  (AST_LBIST_CH),
      .K   (AST_LBIST_K),
      .COLS(AST_LBIST_COLS)
  ) u_compactor (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .chain_so    (chain_so),
      .sample      (unload_sample),
      .sample_valid(unload_valid),
      .mask        (set_mask),
      .ch_out      (ch_out),
      .ch_out_valid(ch_out_valid)
  );

  // Valid compactor words reach the MISR only inside a run, so the mode
  // alone tells a self-test run.
  wire misr_enable = (run_mode == AST_LBIST_MODE_SELFTEST[0]);

  ast_lbist_misr #(
      .K        (AST_LBIST_K),
      .MISR_POLY(AST_LBIST_MISR_POLY),
      .MISR_IN  (AST_LBIST_MISR_IN)
  ) u_misr (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .clear   (misr_clear),
      .enable  (misr_enable),
      .in_valid(ch_out_valid),
      .in_data (ch_out),
      .golden  (set_golden),
      .state   (misr_state),
      .match   (misr_match)
  );

endmodule
