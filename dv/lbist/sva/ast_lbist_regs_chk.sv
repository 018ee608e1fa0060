// ============================================================================
// ast_lbist_regs_chk.sv : APB errors, run start, abort and status
// ============================================================================

module ast_lbist_regs_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pslverr,
    por_sync,
    set_seed,
    set_n,
    set_l,
    set_d,
    set_i,
    set_s,
    set_p,
    set_golden,
    set_mask,
    run_mode,
    run_go,
    abort_req,
    run_end,
    overrun,
    misr_match,
    done,
    pass
);

  `include "ast_lbist_defs.vh"

  parameter integer CH = 64;
  parameter integer LCHAIN = 512;
  parameter integer LMAX = 512;
  parameter logic [31:0] RST_SEED = 32'h0;
  parameter logic [AST_LBIST_N_W-1:0] RST_N = '0;
  parameter logic [AST_LBIST_L_W-1:0] RST_L = '0;
  parameter logic [AST_LBIST_D_W-1:0] RST_D = '0;
  parameter logic [AST_LBIST_I_W-1:0] RST_I = '0;
  parameter logic [AST_LBIST_S_W-1:0] RST_S = '0;
  parameter logic [AST_LBIST_P_W-1:0] RST_P = '0;
  parameter logic [31:0] RST_GOLDEN = 32'h0;
  parameter logic [AST_LBIST_MAX_CH-1:0] RST_MASK = '0;

  localparam integer MASK_WORDS = (CH + 31) / 32;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [7:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [31:0] prdata;
  input logic pslverr;
  input logic por_sync;
  input logic [31:0] set_seed;
  input logic [AST_LBIST_N_W-1:0] set_n;
  input logic [AST_LBIST_L_W-1:0] set_l;
  input logic [AST_LBIST_D_W-1:0] set_d;
  input logic [AST_LBIST_I_W-1:0] set_i;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic [AST_LBIST_P_W-1:0] set_p;
  input logic [31:0] set_golden;
  input logic [CH-1:0] set_mask;
  input logic run_mode;
  input logic run_go;
  input logic abort_req;
  input logic run_end;
  input logic overrun;
  input logic misr_match;
  input logic done;
  input logic pass;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Access decode
  // ==========================================================================
  logic access;
  logic write;
  logic read;
  logic aligned;
  logic full_strobe;
  logic is_ctrl;
  logic is_status;
  logic is_setting;
  logic is_readonly;

  assign access = psel && penable;
  assign write = access && pwrite;
  assign read = access && !pwrite;
  assign aligned = (paddr[1:0] == 2'b00);
  assign full_strobe = (pstrb == 4'hF);
  assign is_ctrl = aligned && (paddr == AST_LBIST_R_CTRL);
  assign is_status = aligned && (paddr == AST_LBIST_R_STATUS);
  assign is_setting = aligned && ((paddr == AST_LBIST_R_SEED) || (paddr == AST_LBIST_R_PATTERNS) ||
      (paddr == AST_LBIST_R_SHIFT) || (paddr == AST_LBIST_R_CAPTURE) ||
      (paddr == AST_LBIST_R_GOLDEN) ||
      ((paddr >= AST_LBIST_R_MASK0) && (int'(paddr) < int'(AST_LBIST_R_MASK0) + 4 * MASK_WORDS)));
  assign is_readonly = aligned && ((paddr == AST_LBIST_R_STATUS) || (paddr == AST_LBIST_R_MISR) ||
      (paddr == AST_LBIST_R_PRPG) || (paddr == AST_LBIST_R_PATTERN) ||
      (paddr == AST_LBIST_R_CONFIG) || (paddr == AST_LBIST_R_CHAINS));

  // ==========================================================================
  // Reference run state
  // ==========================================================================
  logic busy_q;
  logic done_q;
  logic pass_q;
  logic fail_q;
  logic aborted_q;
  logic refused_q;
  logic mode_q;
  logic por_run_q;
  logic [3:0] cause_q;
  logic [3:0] sticky_q;
  logic por_last_q;
  logic started_q;
  logic go_q;
  logic refuse_q;
  logic [3:0] refuse_cause_q;
  logic abort_q;

  logic por_rise;
  logic por_start;
  logic ctrl_ok;
  logic start;
  logic start_busy;
  logic done_edge;
  logic abort_ok;
  logic locked;
  logic collision;
  logic error;
  logic [3:0] cause;

  assign por_rise = por_sync && !por_last_q;
  assign por_start = por_rise && !busy_q;
  assign ctrl_ok = write && full_strobe && is_ctrl && !por_start;
  assign start = (ctrl_ok && pwdata[AST_LBIST_CTRL_START] && !busy_q) || por_start;
  assign start_busy = ctrl_ok && pwdata[AST_LBIST_CTRL_START] && busy_q;
  assign done_edge = run_end || refuse_q;
  assign abort_ok = ctrl_ok && pwdata[AST_LBIST_CTRL_ABORT] && busy_q && !done_edge;
  assign locked = write && full_strobe && is_setting && busy_q;
  assign collision = write && full_strobe && (is_ctrl || is_setting) && por_start;
  assign error = (write && !(is_ctrl || is_setting)) ||
      (write && (is_ctrl || is_setting) && !full_strobe) || locked || collision || start_busy ||
      (read && !(is_ctrl || is_setting || is_readonly));

  // causes of the settings check, first match reported
  always_comb begin
    if (set_n == '0) cause = AST_LBIST_CAUSE_N_ZERO;
    else if (int'(set_l) < LCHAIN) cause = AST_LBIST_CAUSE_L_SHORT;
    else if (int'(set_l) > LMAX) cause = AST_LBIST_CAUSE_L_LONG;
    else if (set_d == '0 || int'(set_d) > AST_LBIST_D_MAX) cause = AST_LBIST_CAUSE_D_RANGE;
    else if (set_s == '0) cause = AST_LBIST_CAUSE_S_ZERO;
    else if (set_p == '0 || int'(set_p) > AST_LBIST_P_MAX) cause = AST_LBIST_CAUSE_P_RANGE;
    else if (set_seed == '0 && !mode_q) cause = AST_LBIST_CAUSE_SEED_ZERO;
    else cause = AST_LBIST_CAUSE_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      fail_q <= 1'b0;
      aborted_q <= 1'b0;
      refused_q <= 1'b0;
      mode_q <= 1'b0;
      por_run_q <= 1'b0;
      cause_q <= '0;
      sticky_q <= '0;
      por_last_q <= 1'b0;
      started_q <= 1'b0;
      go_q <= 1'b0;
      refuse_q <= 1'b0;
      refuse_cause_q <= '0;
      abort_q <= 1'b0;
    end else begin
      por_last_q <= por_sync;
      started_q <= start;
      go_q <= started_q && (cause == AST_LBIST_CAUSE_NONE);
      refuse_q <= started_q && (cause != AST_LBIST_CAUSE_NONE);
      if (started_q) refuse_cause_q <= cause;
      abort_q <= abort_ok && !(started_q && (cause != AST_LBIST_CAUSE_NONE));
      if (start) begin
        busy_q <= 1'b1;
        {done_q, pass_q, fail_q, aborted_q, refused_q} <= '0;
        cause_q <= '0;
        mode_q <= por_start ? 1'b0 : pwdata[AST_LBIST_CTRL_MODE];
        por_run_q <= por_start;
      end else begin
        if (done_edge) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
        if (run_end && !mode_q && !aborted_q) begin
          pass_q <= misr_match;
          fail_q <= !misr_match;
        end
        if (abort_ok) aborted_q <= 1'b1;
        if (refuse_q) begin
          refused_q <= 1'b1;
          cause_q   <= refuse_cause_q;
        end
      end
      sticky_q <= (sticky_q & {4{!(ctrl_ok && pwdata[AST_LBIST_CTRL_CLEAR])}}) |
          {overrun, collision, locked, start_busy || (por_rise && busy_q)};
    end
  end

  logic [31:0] status;

  always_comb begin
    status = '0;
    status[AST_LBIST_ST_BUSY] = busy_q;
    status[AST_LBIST_ST_DONE] = done_q;
    status[AST_LBIST_ST_PASS] = pass_q;
    status[AST_LBIST_ST_FAIL] = fail_q;
    status[AST_LBIST_ST_ABORTED] = aborted_q;
    status[AST_LBIST_ST_REFUSED] = refused_q;
    status[AST_LBIST_ST_MODE] = mode_q;
    status[AST_LBIST_ST_POR_RUN] = por_run_q;
    status[AST_LBIST_ST_CAUSE_LSB+:4] = cause_q;
    status[AST_LBIST_ST_START_IGNORED+:4] = sticky_q;
  end

  // ==========================================================================
  // Bus
  // ==========================================================================
  a_pslverr :
  assert property (pslverr == (access && error))
  else
    $error(
        "pslverr %0b, expected %0b (paddr %h pwrite %0b)",
        $sampled(
            pslverr
        ),
        $sampled(
            access && error
        ),
        $sampled(
            paddr
        ),
        $sampled(
            pwrite
        )
    );

  a_prdata_idle :
  assert property (!read |-> prdata == '0)
  else $error("prdata %h outside a read access", $sampled(prdata));

  a_status_read :
  assert property (read && is_status |-> prdata == status)
  else $error("STATUS read %h, expected %h", $sampled(prdata), $sampled(status));

  // ==========================================================================
  // Run control
  // ==========================================================================
  a_run_go :
  assert property (run_go == go_q)
  else $error("run_go %0b, expected %0b", $sampled(run_go), $sampled(go_q));

  a_run_mode :
  assert property (run_mode == mode_q)
  else $error("run_mode %0b, expected %0b", $sampled(run_mode), $sampled(mode_q));

  a_abort_req :
  assert property (abort_req == abort_q)
  else $error("abort_req %0b, expected %0b", $sampled(abort_req), $sampled(abort_q));

  a_done_pin :
  assert property (done == done_q && pass == pass_q)
  else
    $error(
        "done %0b pass %0b, expected %0b %0b",
        $sampled(
            done
        ),
        $sampled(
            pass
        ),
        $sampled(
            done_q
        ),
        $sampled(
            pass_q
        )
    );

  // settings hold from the cycle after a start until the run ends
  a_settings_held :
  assert property (busy_q && $past(
      busy_q
  ) |-> $stable(
      {set_seed, set_n, set_l, set_d, set_i, set_s, set_p, set_golden, set_mask}
  ))
  else $error("a setting changed during a run");

  a_por_settings :
  assert property (por_start |=> set_seed == RST_SEED && set_n == RST_N &&
      set_l == RST_L && set_d == RST_D && set_i == RST_I && set_s == RST_S && set_p == RST_P &&
      set_golden == RST_GOLDEN && set_mask == RST_MASK[CH-1:0])
  else $error("the settings did not load the row's values at a power-on start");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_refused :
  cover property (refuse_q);
  c_abort :
  cover property (abort_q);
  c_collision :
  cover property (collision);
  c_pass :
  cover property (run_end && !mode_q && !aborted_q && misr_match);

endmodule

bind ast_lbist_regs ast_lbist_regs_chk #(
    .CH        (CH),
    .LCHAIN    (LCHAIN),
    .LMAX      (LMAX),
    .RST_SEED  (RST_SEED),
    .RST_N     (RST_N),
    .RST_L     (RST_L),
    .RST_D     (RST_D),
    .RST_I     (RST_I),
    .RST_S     (RST_S),
    .RST_P     (RST_P),
    .RST_GOLDEN(RST_GOLDEN),
    .RST_MASK  (RST_MASK)
) u_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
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
    .misr_match(misr_match),
    .done      (done),
    .pass      (pass)
);
