// ============================================================================
// ast_stc_regs_cov.sv : access, command and refused write cover points
// ============================================================================

module ast_stc_regs_cov (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pslverr,
    periodic,
    periodic_set,
    cmd_abort,
    key_error,
    timer_taken,
    busy,
    released
);

  `include "ast_stc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [AST_STC_ADDR_W-1:0] paddr;
  input logic [AST_STC_REG_W-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic pslverr;
  input logic periodic;
  input logic periodic_set;
  input logic cmd_abort;
  input logic key_error;
  input logic timer_taken;
  input logic busy;
  input logic released;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Access decode
  // ==========================================================================
  logic access;
  logic write;
  logic full;
  logic aligned;
  logic is_step;
  logic is_setting;
  logic is_read_only;
  logic is_mapped;
  logic keyed;
  logic ctrl_write;
  logic setting_write;

  assign access = psel && penable;
  assign write = access && pwrite;
  assign full = pstrb == 4'b1111;
  assign aligned = paddr[1:0] == 2'b00;
  assign is_step       = aligned && paddr >= AST_STC_R_STEP0
      && paddr < AST_STC_R_STEP0 + 4 * AST_STC_STEPS;
  assign is_setting    = is_step || paddr inside {AST_STC_R_SCHED, AST_STC_R_PERIOD,
      AST_STC_R_HOLD_WAIT};
  assign is_read_only  = paddr inside {AST_STC_R_STATUS, AST_STC_R_RESULTS, AST_STC_R_HUNG,
      AST_STC_R_COUNTS, AST_STC_R_OUTCOME_LO, AST_STC_R_OUTCOME_HI, AST_STC_R_CONFIG};
  assign is_mapped = is_setting || is_read_only || paddr == AST_STC_R_CTRL;
  assign keyed = pwdata[AST_STC_CTRL_KEY_LSB+:16] == AST_STC_KEY;
  assign ctrl_write = write && full && paddr == AST_STC_R_CTRL;
  assign setting_write = write && full && is_setting && pslverr;

  // ==========================================================================
  // LOCK, kept from the commands seen here
  // ==========================================================================
  logic locked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) locked_q <= 1'b0;
    else if (ctrl_write && keyed && pwdata[AST_STC_CTRL_LOCK]) locked_q <= 1'b1;
  end

  cov_lock :
  cover property (disable iff (!rst_n) ctrl_write && keyed && pwdata[AST_STC_CTRL_LOCK]);

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  cov_write_locked :
  cover property (disable iff (!rst_n) setting_write && locked_q);

  cov_write_busy :
  cover property (disable iff (!rst_n) setting_write && busy);

  cov_write_unreleased :
  cover property (disable iff (!rst_n) setting_write && !released);

  cov_write_timer :
  cover property (disable iff (!rst_n) setting_write && timer_taken);

  cov_write_strobe :
  cover property (disable iff (!rst_n) write && !full);

  cov_write_read_only :
  cover property (disable iff (!rst_n) write && is_read_only);

  cov_write_unmapped :
  cover property (disable iff (!rst_n) access && !is_mapped);

  // ==========================================================================
  // Commands
  // ==========================================================================
  cov_key_error :
  cover property (disable iff (!rst_n) key_error);

  cov_command_empty :
  cover property (disable iff (!rst_n) ctrl_write && keyed && pwdata[3:0] == 4'b0000);

  cov_abort_idle :
  cover property (disable iff (!rst_n) cmd_abort && !busy);

  // ==========================================================================
  // Period timer switch
  // ==========================================================================
  logic stop_write;

  assign stop_write = ctrl_write && keyed && pwdata[AST_STC_CTRL_STOP];

  cov_periodic_set :
  cover property (disable iff (!rst_n) periodic_set);

  cov_stop :
  cover property (disable iff (!rst_n) stop_write && periodic && !locked_q);

  cov_stop_busy :
  cover property (disable iff (!rst_n) stop_write && periodic && !locked_q && busy);

  cov_stop_locked :
  cover property (disable iff (!rst_n) stop_write && locked_q && pslverr);

  cov_stop_timer :
  cover property (disable iff (!rst_n) stop_write && !locked_q && timer_taken);

  cov_periodic_clear :
  cover property (disable iff (!rst_n)
                  write && full && paddr == AST_STC_R_SCHED && !pslverr && periodic
                  && !pwdata[AST_STC_SCHED_PERIODIC]);

endmodule

bind ast_stc_regs ast_stc_regs_cov u_regs_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pslverr     (pslverr),
    .periodic    (periodic),
    .periodic_set(periodic_set),
    .cmd_abort   (cmd_abort),
    .key_error   (key_error),
    .timer_taken (timer_taken),
    .busy        (busy),
    .released    (released)
);
