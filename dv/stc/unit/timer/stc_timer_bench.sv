// ============================================================================
// stc_timer_bench.sv : one timer unit against its timing rules
// ============================================================================

module stc_timer_bench #(
    parameter logic [31:0] RST_PERIOD = 32'd1000,
    parameter logic RST_PERIODIC = 1'b0,
    parameter int SEED = 1,
    parameter int LONG_FIRST = -1,
    parameter int LONG_LAST = -1
) (
    input  logic clk,
    output logic finished,
    output int   errors,
    output int   checks
);

  `include "ast_stc_defs.vh"

  localparam int REPORT_LIMIT = 20;
  localparam longint PERIOD_ZERO = 64'h1_0000_0000;
  localparam int MIN_WATCHDOG = 8;

  // At PERIOD 1 from reset the first request is at the first edge after the
  // release, so the request flop resets to 1 and timer_req is not compared
  // in reset.
  localparam logic per_at_release = RST_PERIODIC && RST_PERIOD == 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                         rst_n = 1'b0;
  logic [  AST_STC_SHIFT_W-1:0] shift = '0;
  logic                         wd_start = 1'b0;
  logic [AST_STC_TIMEOUT_W-1:0] wd_timeout = '0;
  logic                         wd_expire;
  logic [ AST_STC_PERIOD_W-1:0] period = RST_PERIOD;
  logic                         periodic = RST_PERIODIC;
  logic                         periodic_set = 1'b0;
  logic                         timer_req;
  logic                         hold_start = 1'b0;
  logic [   AST_STC_HOLD_W-1:0] hold_wait = 24'd1;
  logic                         hold_expire;

  ast_stc_timer #(
      .RST_PERIOD  (RST_PERIOD),
      .RST_PERIODIC(RST_PERIODIC)
  ) u_dut (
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

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Edge t samples the inputs driven in cycle t. A pulse expected at edge t
  // is compared with the output in cycle t.
  longint      edge_no = 0;
  int unsigned rng = 32'h1234_5678 ^ (SEED * 32'h9e37_79b9);

  logic        wd_armed = 1'b0;
  longint      wd_due = 0;
  logic        hold_armed = 1'b0;
  longint      hold_due = 0;
  logic        per_armed = 1'b0;
  longint      per_next = 0;
  logic        reload_pending = 1'b0;
  longint      reload_from = 0;

  logic        reset_seen = 1'b0;
  int          wd_hits = 0;
  int          hold_hits = 0;
  int          req_hits = 0;

  function automatic longint interval(logic [31:0] value);
    return (value == 0) ? PERIOD_ZERO : longint'(value);
  endfunction

  function automatic longint watchdog(logic [11:0] timeout, logic [4:0] scale);
    return longint'(timeout) << ((scale > 5'(AST_STC_MAX_SHIFT)) ? AST_STC_MAX_SHIFT : int'(scale));
  endfunction

  task automatic compare(string name, logic seen, logic expected, logic skip);
    if (skip) return;
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= REPORT_LIMIT)
        $display("bench %0d edge %0d: %s is %b, expected %b", SEED, edge_no, name, seen, expected);
    end
  endtask

  always @(posedge clk) begin
    logic exp_wd;
    logic exp_hold;
    logic exp_req;
    logic skip_wd;
    logic skip_hold;
    edge_no++;

    if (!rst_n) begin
      // The reset release edge e0 is the last edge in reset. Outputs from a
      // random start state are only known after the first edge in reset.
      wd_armed       = 1'b0;
      hold_armed     = 1'b0;
      per_armed      = RST_PERIODIC;
      per_next       = edge_no + interval(RST_PERIOD);
      reload_pending = 1'b0;
      compare("wd_expire", wd_expire, 1'b0, !reset_seen);
      compare("hold_expire", hold_expire, 1'b0, !reset_seen);
      compare("timer_req", timer_req, 1'b0, !reset_seen || per_at_release);
      reset_seen = 1'b1;
    end else begin
      // Watchdog, restarted by every step start
      exp_wd  = wd_armed && edge_no == wd_due;
      skip_wd = wd_start && exp_wd;
      if (exp_wd) wd_armed = 1'b0;
      if (wd_start) begin
        wd_armed = 1'b1;
        wd_due   = edge_no + watchdog(wd_timeout, shift);
      end
      compare("wd_expire", wd_expire, exp_wd, skip_wd);
      if (exp_wd && !skip_wd) wd_hits++;

      // Hold wait, restarted by every hold start
      exp_hold  = hold_armed && edge_no == hold_due;
      skip_hold = hold_start && exp_hold;
      if (exp_hold) hold_armed = 1'b0;
      if (hold_start) begin
        hold_armed = 1'b1;
        hold_due   = edge_no + longint'(hold_wait);
      end
      compare("hold_expire", hold_expire, exp_hold, skip_hold);
      if (exp_hold && !skip_hold) hold_hits++;

      // Period timer: the interval is the PERIOD in force just after the
      // request or the edge that set PERIODIC.
      if (reload_pending) begin
        per_next       = reload_from + interval(period);
        reload_pending = 1'b0;
      end
      exp_req = per_armed && periodic && edge_no == per_next;
      if (exp_req) begin
        reload_pending = 1'b1;
        reload_from    = edge_no;
      end
      if (periodic_set) begin
        per_armed      = 1'b1;
        reload_pending = 1'b1;
        reload_from    = edge_no;
      end else if (!periodic) begin
        per_armed = 1'b0;
      end
      compare("timer_req", timer_req, exp_req, 1'b0);
      if (exp_req) req_hits++;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  // Inputs change at the falling edge, so a value driven after edge t is
  // sampled at edge t + 1.
  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // next edge at which the inputs driven now are sampled
  function automatic longint next_edge();
    return edge_no + 1;
  endfunction

  task automatic do_reset(int length);
    rst_n        = 1'b0;
    wd_start     = 1'b0;
    hold_start   = 1'b0;
    periodic_set = 1'b0;
    period       = RST_PERIOD;
    periodic     = RST_PERIODIC;
    cycles(length);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Watchdog stimulus
  // ==========================================================================
  task automatic wd_run(int scale, int timeout, int restart_after);
    longint due;
    @(negedge clk);
    shift      = 5'(scale);
    wd_timeout = 12'(timeout);
    wd_start   = 1'b1;
    due        = next_edge() + watchdog(12'(timeout), 5'(scale));
    @(negedge clk);
    wd_start = 1'b0;
    if (restart_after > 0) begin
      cycles(restart_after - 1);
      wd_start = 1'b1;
      @(negedge clk);
      wd_start = 1'b0;
      due      = edge_no + watchdog(12'(timeout), 5'(scale));
    end
    while (edge_no < due) @(negedge clk);
  endtask

  task automatic wd_program();
    int scale;
    int low;
    int high;
    int timeout;
    longint length;
    // every SHIFT to 15 at its shortest and at a random timeout
    for (scale = 0; scale <= 15; scale++) begin
      low  = (MIN_WATCHDOG + (1 << scale) - 1) >> scale;
      high = (40_000 >> scale) > low ? (40_000 >> scale) : low;
      wd_run(scale, low, 0);
      timeout = pick(low, high > 4095 ? 4095 : high);
      wd_run(scale, timeout, 0);
      cycles(pick(0, 3));
    end
    wd_run(0, 4095, 0);
    wd_run(3, 4095, 0);

    // restarts at the first edge after the start, in the middle and one
    // edge before the expiry
    repeat (12) begin
      scale   = pick(0, 6);
      low     = (MIN_WATCHDOG + (1 << scale) - 1) >> scale;
      timeout = pick(low, low + 40);
      length  = watchdog(12'(timeout), 5'(scale));
      case (pick(
          0, 2
      ))
        0: wd_run(scale, timeout, 1);
        1: wd_run(scale, timeout, pick(1, int'(length) - 1));
        default: wd_run(scale, timeout, int'(length) - 1);
      endcase
    end

    // back-to-back steps: a start one edge after the expiry
    repeat (6) begin
      scale   = pick(0, 2);
      timeout = pick(8, 30);
      wd_run(scale, timeout, 0);
    end
  endtask

  // ==========================================================================
  // Hold wait stimulus
  // ==========================================================================
  task automatic hold_run(int wait_cycles, int restart_after);
    longint due;
    @(negedge clk);
    hold_wait  = 24'(wait_cycles);
    hold_start = 1'b1;
    due        = next_edge() + wait_cycles;
    @(negedge clk);
    hold_start = 1'b0;
    if (restart_after > 0) begin
      cycles(restart_after - 1);
      hold_start = 1'b1;
      @(negedge clk);
      hold_start = 1'b0;
      due        = edge_no + wait_cycles;
    end
    while (edge_no < due) @(negedge clk);
  endtask

  task automatic hold_program();
    int wait_cycles;
    hold_run(1, 0);
    hold_run(1, 0);
    hold_run(2, 0);
    hold_run(3, 0);
    repeat (20) begin
      hold_run(pick(1, 60), 0);
      cycles(pick(0, 2));
    end
    hold_run(9_600, 0);
    hold_run(24'hFFFF, 0);
    repeat (10) begin
      wait_cycles = pick(2, 40);
      hold_run(wait_cycles, pick(1, wait_cycles - 1));
    end
  endtask

  // ==========================================================================
  // Period timer stimulus
  // ==========================================================================
  // A PERIOD write never meets a request edge in the block, because it is
  // refused there, so PERIOD changes only after other edges.
  task automatic settle_off_request();
    while (reload_pending) @(negedge clk);
  endtask

  task automatic set_periodic(logic [31:0] value);
    settle_off_request();
    period = value;
    @(negedge clk);
    periodic_set = 1'b1;
    @(negedge clk);
    periodic_set = 1'b0;
    periodic     = 1'b1;
  endtask

  task automatic clear_periodic();
    periodic = 1'b0;
  endtask

  task automatic change_period(logic [31:0] value);
    settle_off_request();
    period = value;
  endtask

  task automatic wait_requests(int count);
    int seen;
    seen = req_hits;
    while (req_hits < seen + count) @(negedge clk);
  endtask

  task automatic period_program();
    logic [31:0] value;

    // from the reset release, then a change within the first interval
    // At PERIOD 1 every edge is a request edge, so PERIOD keeps its value.
    if (RST_PERIODIC) begin
      cycles(3);
      if (RST_PERIOD > 1) change_period(RST_PERIOD + 7);
      wait_requests(3);
      clear_periodic();
      cycles(50);
    end

    // PERIOD 1, 2 and 3 and random values
    set_periodic(1);
    wait_requests(6);
    clear_periodic();
    cycles(pick(1, 5));
    set_periodic(2);
    wait_requests(5);
    change_period(3);
    wait_requests(5);
    clear_periodic();
    repeat (8) begin
      set_periodic(32'(pick(1, 80)));
      wait_requests(pick(2, 4));
      change_period(32'(pick(1, 80)));
      wait_requests(pick(1, 3));
      cycles(pick(0, 20));
      clear_periodic();
      cycles(pick(0, 6));
    end

    // a clear one edge before a request stops it
    repeat (6) begin
      value = 32'(pick(4, 30));
      set_periodic(value);
      wait_requests(1);
      while (edge_no != per_next - 1) @(negedge clk);
      periodic = 1'b0;
      cycles(int'(value) + 4);
    end

    // set again soon after a clear, and a clear right after a request
    repeat (4) begin
      set_periodic(32'(pick(3, 20)));
      wait_requests(2);
      periodic = 1'b0;
      cycles(1);
      set_periodic(32'(pick(3, 20)));
      wait_requests(2);
      clear_periodic();
    end

    // PERIOD 0 is 2^32 cycles, so no request follows within the run
    set_periodic(0);
    cycles(5_000);
    change_period(5);
    cycles(100);
    clear_periodic();
    set_periodic(5);
    wait_requests(2);
    change_period(0);
    wait_requests(1);
    cycles(2_000);
    clear_periodic();
  endtask

  // ==========================================================================
  // Reset in a run
  // ==========================================================================
  task automatic reset_program();
    repeat (4) begin
      @(negedge clk);
      shift      = 5'd0;
      wd_timeout = 12'(pick(8, 40));
      wd_start   = 1'b1;
      hold_wait  = 24'(pick(1, 40));
      hold_start = 1'b1;
      @(negedge clk);
      wd_start   = 1'b0;
      hold_start = 1'b0;
      if (!periodic) begin
        periodic_set = 1'b1;
        period       = 32'(pick(2, 30));
        @(negedge clk);
        periodic_set = 1'b0;
        periodic     = 1'b1;
      end
      cycles(pick(1, 30));
      do_reset(pick(1, 3));
      cycles(interval(RST_PERIOD) < 200 ? int'(interval(RST_PERIOD)) * 2 + 5 : 100);
    end
  endtask

  // ==========================================================================
  // Long watchdogs
  // ==========================================================================
  // Each run is restarted five edges in, so the first start's expiry must
  // not show.
  task automatic long_program();
    for (int scale = LONG_FIRST; scale <= LONG_LAST; scale++) begin
      wd_run(scale, 1, 5);
      cycles(3);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    finished = 1'b0;
    errors   = 0;
    checks   = 0;
    do_reset(3);
    if (LONG_FIRST >= 0) begin
      long_program();
      if (wd_hits != LONG_LAST - LONG_FIRST + 1) begin
        errors++;
        $display("bench %0d: %0d watchdog expiries, expected %0d", SEED, wd_hits,
                 LONG_LAST - LONG_FIRST + 1);
      end
    end else begin
      fork
        begin
          wd_program();
          $display("bench %0d: watchdog program done at edge %0d", SEED, edge_no);
        end
        begin
          hold_program();
          $display("bench %0d: hold program done at edge %0d", SEED, edge_no);
        end
        begin
          period_program();
          $display("bench %0d: period program done at edge %0d", SEED, edge_no);
        end
      join
      reset_program();
      cycles(10);
      if (wd_hits == 0 || hold_hits == 0 || req_hits == 0) begin
        errors++;
        $display("bench %0d: an output never pulsed (%0d, %0d, %0d)", SEED, wd_hits, hold_hits,
                 req_hits);
      end
    end
    $display("bench %0d: %0d watchdog expiries, %0d hold expiries, %0d requests", SEED, wd_hits,
             hold_hits, req_hits);
    finished = 1'b1;
  end

endmodule
