// ============================================================================
// ast_lbist_regs_cov.sv : start, refusal and power-on cover points
// ============================================================================

module ast_lbist_regs_cov (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pslverr,
    por_sync,
    set_seed,
    set_n,
    set_l,
    set_d,
    set_s,
    set_p,
    run_mode,
    run_go,
    abort_req,
    run_end,
    misr_match,
    done,
    pass
);

  `include "ast_lbist_defs.vh"

  parameter integer LCHAIN = 512;
  parameter integer LMAX = 512;

  localparam integer CAUSES = 7;
  localparam [AST_LBIST_L_W-1:0] L_LOW = LCHAIN[AST_LBIST_L_W-1:0];
  localparam [AST_LBIST_L_W-1:0] L_HIGH = LMAX[AST_LBIST_L_W-1:0];

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [AST_LBIST_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pslverr;
  input logic por_sync;
  input logic [AST_LBIST_RING_W-1:0] set_seed;
  input logic [AST_LBIST_N_W-1:0] set_n;
  input logic [AST_LBIST_L_W-1:0] set_l;
  input logic [AST_LBIST_D_W-1:0] set_d;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic [AST_LBIST_P_W-1:0] set_p;
  input logic run_mode;
  input logic run_go;
  input logic abort_req;
  input logic run_end;
  input logic misr_match;
  input logic done;
  input logic pass;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Accesses and starts
  // ==========================================================================
  logic write_access;
  logic ctrl_write;
  logic setting_write;
  logic start_write;
  logic por_q;
  logic por_rise;
  logic busy_q;
  logic busy;
  logic start_taken;

  assign write_access = psel && penable && pwrite;
  assign ctrl_write = write_access && paddr == AST_LBIST_R_CTRL;
  assign setting_write = write_access && paddr inside {AST_LBIST_R_SEED, AST_LBIST_R_PATTERNS,
      AST_LBIST_R_SHIFT, AST_LBIST_R_CAPTURE, AST_LBIST_R_GOLDEN, AST_LBIST_R_MASK0};
  assign start_write = ctrl_write && pwdata[AST_LBIST_CTRL_START];
  assign por_rise = por_sync && !por_q;

  // BUSY is set where a run is accepted and clears at the done edge, which
  // the done pin shows one cycle later.
  assign busy = busy_q && !done;
  assign start_taken = !busy && (por_rise || (start_write && !pslverr));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      por_q  <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      por_q <= por_sync;
      if (start_taken) busy_q <= 1'b1;
      else if (done) busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Settings check, one cycle after a software start
  // ==========================================================================
  logic check_q;
  logic mode_q;
  logic [CAUSES:1] causes;
  logic [CAUSES:1] first_cause;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      mode_q  <= 1'b0;
    end else begin
      check_q <= start_taken && !por_rise;
      if (start_taken) mode_q <= !por_rise && pwdata[AST_LBIST_CTRL_MODE];
    end
  end

  assign causes[1]   = set_n == '0;
  assign causes[2]   = set_l < L_LOW;
  assign causes[3]   = set_l > L_HIGH;
  assign causes[4]   = set_d == '0 || set_d > AST_LBIST_D_W'(AST_LBIST_D_MAX);
  assign causes[5]   = set_s == '0;
  assign causes[6]   = set_p == '0 || set_p > AST_LBIST_P_W'(AST_LBIST_P_MAX);
  assign causes[7]   = set_seed == '0 && mode_q == AST_LBIST_MODE_SELFTEST;
  assign first_cause = causes & -causes;

  // A refused run raises no run_go and shows done two cycles after the check.
  cov_refuse_n_zero :
  cover property (disable iff (!rst_n) check_q && first_cause[1] ##1 !run_go ##1 done);

  cov_refuse_l_short :
  cover property (disable iff (!rst_n) check_q && first_cause[2] ##1 !run_go ##1 done);

  cov_refuse_l_long :
  cover property (disable iff (!rst_n) check_q && first_cause[3] ##1 !run_go ##1 done);

  cov_refuse_d_range :
  cover property (disable iff (!rst_n) check_q && first_cause[4] ##1 !run_go ##1 done);

  cov_refuse_s_zero :
  cover property (disable iff (!rst_n) check_q && first_cause[5] ##1 !run_go ##1 done);

  cov_refuse_p_range :
  cover property (disable iff (!rst_n) check_q && first_cause[6] ##1 !run_go ##1 done);

  cov_refuse_seed_zero :
  cover property (disable iff (!rst_n) check_q && first_cause[7] ##1 !run_go ##1 done);

  cov_refuse_combined :
  cover property (disable iff (!rst_n) check_q && $countones(causes) > 1 ##1 !run_go ##1 done);

  cov_seed_zero_compress :
  cover property (disable iff (!rst_n) check_q && mode_q && set_seed == '0 && causes == '0
                  ##1 run_go);

  // ==========================================================================
  // Power-on start and accesses while busy
  // ==========================================================================
  cov_por_run :
  cover property (disable iff (!rst_n) por_rise && !busy && !write_access ##2 run_go);

  cov_por_collision :
  cover property (disable iff (!rst_n) por_rise && !busy && write_access && pslverr);

  cov_por_collision_start :
  cover property (disable iff (!rst_n) por_rise && !busy && start_write && pslverr);

  cov_por_while_busy :
  cover property (disable iff (!rst_n) por_rise && busy);

  cov_start_while_busy :
  cover property (disable iff (!rst_n) busy && start_write && pslverr);

  cov_write_locked :
  cover property (disable iff (!rst_n) busy && setting_write && pstrb == 4'hF && pslverr);

  // ==========================================================================
  // Run results
  // ==========================================================================
  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted_q <= 1'b0;
    else if (run_go) aborted_q <= 1'b0;
    else if (abort_req) aborted_q <= 1'b1;
  end

  cov_selftest_pass :
  cover property (disable iff (!rst_n)
                  run_end && run_mode == AST_LBIST_MODE_SELFTEST && !aborted_q && misr_match
                  ##1 done && pass);

  cov_selftest_fail :
  cover property (disable iff (!rst_n)
                  run_end && run_mode == AST_LBIST_MODE_SELFTEST && !aborted_q && !misr_match
                  ##1 done && !pass);

  cov_compress_done :
  cover property (disable iff (!rst_n)
                  run_end && run_mode == AST_LBIST_MODE_COMPRESS && !aborted_q ##1 done);

endmodule

bind ast_lbist_regs ast_lbist_regs_cov #(
    .LCHAIN(LCHAIN),
    .LMAX  (LMAX)
) u_regs_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pslverr   (pslverr),
    .por_sync  (por_sync),
    .set_seed  (set_seed),
    .set_n     (set_n),
    .set_l     (set_l),
    .set_d     (set_d),
    .set_s     (set_s),
    .set_p     (set_p),
    .run_mode  (run_mode),
    .run_go    (run_go),
    .abort_req (abort_req),
    .run_end   (run_end),
    .misr_match(misr_match),
    .done      (done),
    .pass      (pass)
);
