// ============================================================================
// ast_stc_engine_cov.sv : engine port outcome cover points
// ============================================================================

module ast_stc_engine_cov (
    clk,
    rst_n,
    eng_done,
    eng_pass,
    go,
    sel,
    expire,
    eng_start,
    running,
    outcome,
    hung,
    seen,
    done_seen
);

  `include "ast_stc_defs.vh"

  parameter integer ACCEPT = 16;

  localparam integer AGE_W = 9;

  input logic clk;
  input logic rst_n;
  input logic eng_done;
  input logic eng_pass;
  input logic go;
  input logic sel;
  input logic expire;
  input logic eng_start;
  input logic running;
  input logic [AST_STC_OUTCOME_W-1:0] outcome;
  input logic hung;
  input logic seen;
  input logic done_seen;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // History
  // ==========================================================================
  logic             start;
  logic             decided;
  logic             done_rise;
  logic             running_q;
  logic             hung_q;
  logic             done_q;
  logic             pass_meta_q;
  logic             pass_seen_q;
  logic             start_high_q;
  logic             window_low_q;
  logic [AGE_W-1:0] age_q;
  logic             done_last_q;
  logic             accept_last_q;
  logic             rise_q;
  logic             late_q;
  logic             expire_done_q;
  logic             expire_rule5_q;

  assign start     = go && sel;
  assign decided   = running_q && !running;
  assign done_rise = done_seen && !done_q;

  // P is eng_pass through two flops of its own, a cycle behind each other
  // like the port's synchronizer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      hung_q         <= 1'b0;
      done_q         <= 1'b0;
      pass_meta_q    <= 1'b0;
      pass_seen_q    <= 1'b0;
      start_high_q   <= 1'b0;
      window_low_q   <= 1'b0;
      age_q          <= '0;
      done_last_q    <= 1'b0;
      accept_last_q  <= 1'b0;
      rise_q         <= 1'b0;
      late_q         <= 1'b0;
      expire_done_q  <= 1'b0;
      expire_rule5_q <= 1'b0;
    end else begin
      running_q   <= running;
      hung_q      <= hung;
      done_q      <= done_seen;
      pass_meta_q <= eng_pass;
      pass_seen_q <= pass_meta_q;
      rise_q      <= done_rise;

      if (start) begin
        start_high_q   <= done_seen;
        window_low_q   <= 1'b0;
        age_q          <= '0;
        accept_last_q  <= 1'b0;
        late_q         <= 1'b0;
        expire_done_q  <= 1'b0;
        expire_rule5_q <= 1'b0;
      end else if (running) begin
        if (!done_seen) window_low_q <= 1'b1;
        if (age_q != '1) age_q <= age_q + 1'b1;
        if (age_q == AGE_W'(ACCEPT - 2)) done_last_q <= done_seen;
        if (age_q == AGE_W'(ACCEPT - 1)) accept_last_q <= start_high_q && done_last_q && !done_seen;
        if (done_rise) late_q <= !pass_seen_q;
        if (expire) begin
          expire_done_q  <= done_seen;
          expire_rule5_q <= rise_q;
        end
      end
    end
  end

  // ==========================================================================
  // Outcomes at the start edge
  // ==========================================================================
  cov_eng_hung :
  cover property (disable iff (!rst_n) start && hung);

  cov_eng_busy :
  cover property (disable iff (!rst_n) start && seen && !done_seen && !hung);

  cov_eng_accept_unseen :
  cover property (disable iff (!rst_n) start && !seen && !done_seen && !hung);

  // ==========================================================================
  // Outcomes at the edge after running falls
  // ==========================================================================
  cov_eng_pass :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_PASS);

  cov_eng_fail :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_FAIL);

  cov_eng_refused_high :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_REFUSED && !window_low_q);

  cov_eng_refused_pulse :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_REFUSED && window_low_q);

  // the age counts from 0 at s + 1, so ACCEPT - 1 is the window's last edge
  cov_eng_accept_last :
  cover property (disable iff (!rst_n) accept_last_q && running);

  cov_eng_timeout_hung :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_TIMEOUT && hung && !hung_q);

  cov_eng_timeout_done :
  cover property (disable iff (!rst_n)
                  decided && outcome == AST_STC_OUT_TIMEOUT && expire_done_q && !hung);

  cov_eng_timeout_rule5 :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_TIMEOUT && expire_rule5_q);

  cov_eng_pass_late :
  cover property (disable iff (!rst_n) decided && outcome == AST_STC_OUT_PASS && late_q);

  // ==========================================================================
  // Hung flag
  // ==========================================================================
  cov_eng_hung_clear :
  cover property (disable iff (!rst_n) hung_q && !hung);

endmodule

bind ast_stc_engine ast_stc_engine_cov #(
    .ACCEPT(ACCEPT)
) u_engine_cov (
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
