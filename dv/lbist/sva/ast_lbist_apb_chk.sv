// ============================================================================
// ast_lbist_apb_chk.sv : APB protocol on the block pins
// ============================================================================

module ast_lbist_apb_chk (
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
    done,
    pass
);

  `include "ast_lbist_defs.vh"

  parameter integer CH = AST_LBIST_MIN_CH;
  parameter integer E = 1;
  parameter integer K = 2;
  parameter integer LCHAIN = 1;
  parameter integer LMAX = AST_LBIST_MIN_LMAX;

  localparam integer MASK_WORDS = (CH + 31) / 32;
  localparam [31:0] CONFIG_WORD = (LMAX << AST_LBIST_CFG_LMAX_LSB) | (K << AST_LBIST_CFG_K_LSB)
      | (E << AST_LBIST_CFG_E_LSB) | (CH << AST_LBIST_CFG_CH_LSB);
  localparam [31:0] CHAINS_WORD = (MASK_WORDS << AST_LBIST_CHAINS_WORDS_LSB)
      | (LCHAIN << AST_LBIST_CHAINS_LCHAIN_LSB);

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [AST_LBIST_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic done;
  input logic pass;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic access;
  logic reading;
  logic mapped;
  logic read_only;
  logic refused;

  assign access = psel && penable && pready;
  assign reading = access && !pwrite;
  assign mapped = (paddr[1:0] == 2'b00) && ((paddr <= AST_LBIST_R_CHAINS)
      || (paddr >= AST_LBIST_R_MASK0 && int'(paddr) < int'(AST_LBIST_R_MASK0) + 4 * MASK_WORDS));
  assign read_only = (paddr == AST_LBIST_R_STATUS) || (paddr == AST_LBIST_R_MISR)
      || (paddr == AST_LBIST_R_PRPG) || (paddr == AST_LBIST_R_PATTERN)
      || (paddr == AST_LBIST_R_CONFIG) || (paddr == AST_LBIST_R_CHAINS);
  assign refused = !mapped || (pwrite && (read_only || pstrb != 4'hF));

  // ==========================================================================
  // Ready and reset
  // ==========================================================================
  // pready is the synchronized reset, high from the second edge after the
  // release. These checks run through reset.
  a_pready_low_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !pready);

  a_pready_after_release :
  assert property (disable iff (!reset_seen) rst_n && $past(rst_n) && $past(rst_n, 2) |-> pready);

  a_pready_not_early :
  assert property (disable iff (!reset_seen) pready |-> $past(rst_n) && $past(rst_n, 2));

  // ==========================================================================
  // Master side
  // ==========================================================================
  // These hold the testbench to the APB4 sequence.
  a_enable_with_select :
  assert property (disable iff (!rst_n || !reset_seen) penable |-> psel);

  a_setup_then_access :
  assert property (disable iff (!rst_n || !reset_seen) psel && !penable |=> psel && penable);

  a_setup_held :
  assert property (disable iff (!rst_n || !reset_seen) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ));

  a_wait_held :
  assert property (disable iff (!rst_n || !reset_seen)
      psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ));

  a_access_ends :
  assert property (disable iff (!rst_n || !reset_seen) access |=> !penable);

  a_master_known :
  assert property (disable iff (!rst_n || !reset_seen) !$isunknown(
      {psel, penable}
  ) && (!psel || !$isunknown(
      {paddr, pwrite}
  )));

  // ==========================================================================
  // Slave side
  // ==========================================================================
  a_error_in_access :
  assert property (disable iff (!rst_n || !reset_seen) pslverr |-> psel && penable);

  a_rdata_zero_outside_access :
  assert property (disable iff (!rst_n || !reset_seen) !(psel && penable) |-> prdata == '0);

  a_rdata_known :
  assert property (disable iff (!rst_n || !reset_seen) reading |-> !$isunknown({prdata, pslverr}));

  a_refused_access :
  assert property (disable iff (!rst_n || !reset_seen) access && refused |-> pslverr);

  a_read_accepted :
  assert property (disable iff (!rst_n || !reset_seen) reading && mapped |-> !pslverr);

  a_read_ctrl :
  assert property (disable iff (!rst_n || !reset_seen)
      reading && paddr == AST_LBIST_R_CTRL |-> prdata == '0);

  a_read_config :
  assert property (disable iff (!rst_n || !reset_seen)
      reading && paddr == AST_LBIST_R_CONFIG |-> prdata == CONFIG_WORD);

  a_read_chains :
  assert property (disable iff (!rst_n || !reset_seen)
      reading && paddr == AST_LBIST_R_CHAINS |-> prdata == CHAINS_WORD);

  a_pass_with_done :
  assert property (disable iff (!rst_n || !reset_seen) pass |-> done);

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_back_to_back :
  cover property (disable iff (!rst_n) access ##1 psel && !penable ##1 access);

  c_error :
  cover property (disable iff (!rst_n) access && pslverr);

endmodule
