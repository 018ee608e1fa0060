// ============================================================================
// ast_stc_engine_chk.sv : outcome rules of one engine port
// ============================================================================

module ast_stc_engine_chk (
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

  parameter integer ACCEPT = AST_STC_MIN_ACCEPT;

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

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Seen done and pass
  // ==========================================================================
  logic [1:0] done_sync_q;
  logic [1:0] pass_sync_q;
  logic       done_prev_q;
  logic       d_now;
  logic       p_now;
  logic       d_rise;

  assign d_now  = done_sync_q[1];
  assign p_now  = pass_sync_q[1];
  assign d_rise = d_now && !done_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_sync_q <= 2'b00;
      pass_sync_q <= 2'b00;
      done_prev_q <= 1'b0;
    end else begin
      done_sync_q <= {done_sync_q[0], eng_done};
      pass_sync_q <= {pass_sync_q[0], eng_pass};
      done_prev_q <= d_now;
    end
  end

  // ==========================================================================
  // Reference port
  // ==========================================================================
  typedef enum logic [1:0] {
    IDLE,
    WINDOW,
    ACCEPTED,
    SAMPLE
  } phase_t;

  phase_t                         phase_q;
  phase_t                         phase_next;
  logic   [                  8:0] window_q;
  logic   [                  8:0] window_next;
  logic                           seen_q;
  logic                           hung_q;
  logic                           hung_next;
  logic   [AST_STC_OUTCOME_W-1:0] outcome_q;
  logic   [AST_STC_OUTCOME_W-1:0] outcome_next;
  logic                           decided;
  logic                           started;
  logic                           fresh_q;
  logic                           fresh_next;

  assign started = go && sel;

  always_comb begin
    phase_next   = phase_q;
    window_next  = window_q + 9'd1;
    hung_next    = hung_q && !d_rise;
    outcome_next = outcome_q;
    decided      = 1'b0;
    fresh_next   = fresh_q;

    // start edge s
    if (started) begin
      window_next = 9'd0;
      fresh_next  = 1'b0;
      if (hung_q) begin
        outcome_next = AST_STC_OUT_HUNG;
        decided      = 1'b1;
      end else if (!d_now && seen_q) begin
        outcome_next = AST_STC_OUT_BUSY;
        decided      = 1'b1;
      end else if (!d_now) begin
        phase_next = ACCEPTED;
      end else begin
        phase_next = WINDOW;
      end

    // watchdog wins over every later rule
    end else if (phase_q != IDLE && expire) begin
      phase_next   = IDLE;
      outcome_next = AST_STC_OUT_TIMEOUT;
      decided      = 1'b1;
      if (!d_now) hung_next = 1'b1;

    // accept window end s + ACCEPT
    end else if (phase_q == WINDOW) begin
      if (window_next == 9'(ACCEPT)) begin
        if (!d_now) begin
          phase_next = ACCEPTED;
        end else begin
          phase_next   = IDLE;
          outcome_next = AST_STC_OUT_REFUSED;
          decided      = 1'b1;
        end
      end

    // first done seen high after acceptance, pass one edge later
    end else if (phase_q == ACCEPTED) begin
      if (d_now) begin
        phase_next = SAMPLE;
        fresh_next = 1'b1;
      end
    end else if (phase_q == SAMPLE) begin
      phase_next   = IDLE;
      outcome_next = p_now ? AST_STC_OUT_PASS : AST_STC_OUT_FAIL;
      decided      = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= IDLE;
      window_q  <= 9'd0;
      seen_q    <= 1'b0;
      hung_q    <= 1'b0;
      outcome_q <= AST_STC_OUT_NONE;
      fresh_q   <= 1'b0;
    end else begin
      phase_q   <= phase_next;
      window_q  <= window_next;
      seen_q    <= seen_q || d_now;
      hung_q    <= hung_next;
      outcome_q <= outcome_next;
      fresh_q   <= fresh_next;
    end
  end

  // ==========================================================================
  // Edges of the port
  // ==========================================================================
  logic running_q;
  logic started_q;
  logic decided_q;
  logic [AST_STC_OUTCOME_W-1:0] outcome_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      started_q      <= 1'b0;
      decided_q      <= 1'b0;
      outcome_prev_q <= AST_STC_OUT_NONE;
    end else begin
      running_q      <= running;
      started_q      <= started;
      decided_q      <= decided;
      outcome_prev_q <= outcome;
    end
  end

  // ==========================================================================
  // One outcome per started run
  // ==========================================================================
  a_running_model :
  assert property (running == (phase_q != IDLE));

  a_start_is_running :
  assert property (eng_start == running);

  a_running_rises_at_go :
  assert property (running && !running_q |-> started_q);

  a_no_go_in_run :
  assert property (started |-> !running);

  a_outcome_model :
  assert property (outcome == outcome_q);

  a_outcome_only_at_o :
  assert property (outcome != outcome_prev_q |-> decided_q);

  a_running_falls_at_o :
  assert property (!running && running_q |-> decided_q);

  a_outcome_of_run :
  assert property (!running && running_q |-> outcome inside {AST_STC_OUT_PASS, AST_STC_OUT_FAIL,
      AST_STC_OUT_REFUSED, AST_STC_OUT_TIMEOUT});

  a_outcome_without_run :
  assert property (started_q && !running |-> outcome inside {AST_STC_OUT_HUNG, AST_STC_OUT_BUSY});

  // ==========================================================================
  // No outcome from a stale done
  // ==========================================================================
  // fresh_q is set by the first done seen high after acceptance, never by a
  // level that was already high at the start edge or in the accept window.
  a_no_stale_done :
  assert property (!running && running_q && outcome inside {AST_STC_OUT_PASS, AST_STC_OUT_FAIL}
      |-> fresh_q);

  // ==========================================================================
  // Flags
  // ==========================================================================
  a_seen :
  assert property (seen == seen_q);

  a_hung :
  assert property (hung == hung_q);

  a_done_seen :
  assert property (done_seen == d_now);

  a_known :
  assert property (!$isunknown({eng_start, running, outcome, hung, seen}));

endmodule
