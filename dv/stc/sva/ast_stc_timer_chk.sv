// ============================================================================
// ast_stc_timer_chk.sv : watchdog, period and hold wait timing
// ============================================================================

module ast_stc_timer_chk (
    clk,
    rst_n,
    shift,
    wd_start,
    wd_timeout,
    wd_expire,
    period,
    periodic,
    periodic_set,
    timer_req,
    hold_start,
    hold_wait,
    hold_expire
);

  `include "ast_stc_defs.vh"

  localparam longint AGE_MAX = 64'h0000_4000_0000_0000;

  input logic clk;
  input logic rst_n;
  input logic [AST_STC_SHIFT_W-1:0] shift;
  input logic wd_start;
  input logic [AST_STC_TIMEOUT_W-1:0] wd_timeout;
  input logic wd_expire;
  input logic [AST_STC_PERIOD_W-1:0] period;
  input logic periodic;
  input logic periodic_set;
  input logic timer_req;
  input logic hold_start;
  input logic [AST_STC_HOLD_W-1:0] hold_wait;
  input logic hold_expire;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  function automatic longint older(longint age);
    return (age >= AGE_MAX) ? AGE_MAX : age + 1;
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint wd_length;
  longint wd_age_q;
  longint wd_limit_q;
  logic   wd_armed_q;
  longint wd_age;
  logic   wd_due;

  assign wd_length = longint'(wd_timeout) << ((shift > 5'(AST_STC_MAX_SHIFT)) ?
      AST_STC_MAX_SHIFT : int'(shift));
  assign wd_age = older(wd_age_q);
  assign wd_due = wd_armed_q && (wd_age == wd_limit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_age_q   <= AGE_MAX;
      wd_limit_q <= 0;
      wd_armed_q <= 1'b0;
    end else if (wd_start) begin
      wd_age_q   <= 0;
      wd_limit_q <= wd_length;
      wd_armed_q <= (wd_length != 0);
    end else begin
      wd_age_q <= wd_age;
      if (wd_due) wd_armed_q <= 1'b0;
    end
  end

  // A new step start at the old step's expiry edge may take the pulse.
  a_wd_expire_exact :
  assert property (!wd_start |-> wd_expire == wd_due);

  a_wd_no_expire_at_start :
  assert property (wd_start && !wd_due |-> !wd_expire);

  // ==========================================================================
  // Period timer
  // ==========================================================================
  // The interval is taken from PERIOD at the request edge, or at the edge
  // that turns the timer on. A PERIOD write at a request edge is refused in
  // the block, so this is the PERIOD in force just after that edge.
  localparam longint PERIOD_ZERO = 64'h1_0000_0000;

  longint per_age_q;
  longint per_interval_q;
  logic   per_on_q;
  longint per_age;
  longint per_length;
  longint per_interval;
  logic   per_due;
  logic   periodic_q;
  logic   started_q;
  logic   timer_req_q;
  logic   per_due_q;

  assign per_age = older(per_age_q);
  assign per_length = (period == 0) ? PERIOD_ZERO : longint'(period);
  assign per_interval = started_q ? per_interval_q : per_length;
  assign per_due = (per_on_q || !started_q) && periodic && (per_age == per_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      per_age_q      <= 0;
      per_interval_q <= PERIOD_ZERO;
      per_on_q       <= 1'b0;
      periodic_q     <= 1'b0;
      started_q      <= 1'b0;
      timer_req_q    <= 1'b0;
      per_due_q      <= 1'b0;
    end else begin
      periodic_q  <= periodic;
      started_q   <= 1'b1;
      timer_req_q <= timer_req;
      per_due_q   <= per_due;
      if (periodic_set || per_due) begin
        per_age_q      <= 0;
        per_interval_q <= per_length;
      end else begin
        per_age_q      <= per_age;
        per_interval_q <= per_interval;
      end

      // on from the reset edge when PERIODIC resets to 1
      if (!started_q) per_on_q <= periodic || periodic_set;
      else if (periodic_set) per_on_q <= 1'b1;
      else if (!periodic) per_on_q <= 1'b0;
    end
  end

  // Each cycle is checked one edge late, so that the edge of a write that
  // clears PERIODIC is left out.
  a_period_exact :
  assert property (periodic_q && periodic |-> timer_req_q == per_due_q);

  a_period_off :
  assert property (!periodic |-> !timer_req);

  // ==========================================================================
  // Hold wait
  // ==========================================================================
  longint hold_age_q;
  longint hold_limit_q;
  logic   hold_armed_q;
  longint hold_age;
  logic   hold_due;

  assign hold_age = older(hold_age_q);
  assign hold_due = hold_armed_q && (hold_age == hold_limit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_age_q   <= AGE_MAX;
      hold_limit_q <= 0;
      hold_armed_q <= 1'b0;
    end else if (hold_start) begin
      hold_age_q   <= 0;
      hold_limit_q <= longint'(hold_wait);
      hold_armed_q <= (hold_wait != 0);
    end else begin
      hold_age_q <= hold_age;
      if (hold_due) hold_armed_q <= 1'b0;
    end
  end

  a_hold_expire_exact :
  assert property (!hold_start |-> hold_expire == hold_due);

  a_hold_no_expire_at_start :
  assert property (hold_start && !hold_due |-> !hold_expire);

  a_known :
  assert property (!$isunknown({wd_expire, timer_req, hold_expire}));

endmodule
