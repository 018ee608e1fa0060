// ============================================================================
// stc_engine_bench.sv : one engine port against the outcome rules
// ============================================================================

module stc_engine_bench #(
    parameter int ACCEPT = 8,
    parameter int SEED = 1,
    parameter int RANDOM_EPOCHS = 6
) (
    input  logic clk,
    output logic finished,
    output int   errors,
    output int   checks
);

  `include "ast_stc_defs.vh"

  localparam int SPAN = 1 << 14;
  localparam int PERIOD = 10;
  localparam int GAP = 4;
  localparam int REPORT_LIMIT = 30;
  localparam int OUTCOMES = 7;

  // plan entries that are not an outcome
  localparam int NO_OUTCOME = -1;
  localparam int UNDECIDED = -2;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic rst_n = 1'b0;
  logic eng_done = 1'b0;
  logic eng_pass = 1'b0;
  logic go = 1'b0;
  logic sel = 1'b0;
  logic expire = 1'b0;
  logic eng_start;
  logic running;
  logic [AST_STC_OUTCOME_W-1:0] outcome;
  logic hung;
  logic seen;
  logic done_seen;

  ast_stc_engine #(
      .ACCEPT(ACCEPT)
  ) u_dut (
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

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string epoch_name = "";
  int unsigned rng = 32'h9e37_79b9;
  int outcome_count[OUTCOMES];
  int cases_hit[string];

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic void expect_int(string what, int edge_index, longint seen_value, longint want);
    checks++;
    if (seen_value != want) begin
      errors++;
      if (errors <= REPORT_LIMIT)
        $error(
            "ACCEPT %0d %s: %s after edge %0d is %0d, expected %0d",
            ACCEPT,
            epoch_name,
            what,
            edge_index,
            seen_value,
            want
        );
    end
  endfunction

  // ==========================================================================
  // Epoch plan
  // ==========================================================================
  // An epoch starts at the first edge with rst_n high (edge 0) and ends in
  // a reset. Pin values are those driven in the cycle that ends at the edge.
  int len;
  bit pin_done[SPAN];
  bit pin_pass[SPAN];
  bit go_at[SPAN];
  bit sel_at[SPAN];
  bit expire_at[SPAN];

  typedef struct {
    string name;
    int s;
    int timeout;
    bit sel;
    int want;
    int want_o;
  } step_t;

  step_t steps[$];

  // plan checks of a flag at one edge, to keep the reference honest
  typedef struct {
    string name;
    int at;
    bit hung_flag;
    bit value;
  } flag_t;

  flag_t flag_checks[$];

  function automatic void plan_clear(bit done_level, bit pass_level);
    for (int t = 0; t < SPAN; t++) begin
      pin_done[t]  = done_level;
      pin_pass[t]  = pass_level;
      go_at[t]     = 1'b0;
      sel_at[t]    = 1'b0;
      expire_at[t] = 1'b0;
    end
    steps.delete();
    flag_checks.delete();
  endfunction

  // D and P seen at edge t from edge t on
  function automatic void d_from(int t, bit value);
    for (int i = (t < 2) ? 0 : t - 2; i < SPAN; i++) pin_done[i] = value;
  endfunction

  function automatic void p_from(int t, bit value);
    for (int i = (t < 2) ? 0 : t - 2; i < SPAN; i++) pin_pass[i] = value;
  endfunction

  function automatic void add_step(string name, int s, int timeout, bit in_step, int want,
                                   int want_o);
    step_t step;
    step.name = name;
    step.s = s;
    step.timeout = timeout;
    step.sel = in_step;
    step.want = want;
    step.want_o = want_o;
    steps.push_back(step);
  endfunction

  function automatic void add_flag_check(string name, int at, bit hung_flag, bit value);
    flag_t check;
    check.name = name;
    check.at = at;
    check.hung_flag = hung_flag;
    check.value = value;
    flag_checks.push_back(check);
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Written from the outcome rules of the engine port. A step is resolved
  // by scanning the seen done level forward from its start edge, and the
  // flags are followed edge by edge. Values are those after each edge.
  bit x_start[SPAN];
  bit x_hung[SPAN];
  bit x_seen[SPAN];
  int x_outcome[SPAN];
  int res_outcome[$];
  int res_o[$];
  bit res_started[$];

  // the synchronizers are cleared by reset, so D and P are 0 at edges 0 and 1
  function automatic bit d_at(int t);
    if (t < 2 || t - 2 >= SPAN) return 1'b0;
    return pin_done[t-2];
  endfunction

  function automatic bit p_at(int t);
    if (t < 2 || t - 2 >= SPAN) return 1'b0;
    return pin_pass[t-2];
  endfunction

  function automatic void resolve(int s, int timeout, bit hung_before, bit seen_before,
                                  output int result, output int o, output bit started);
    int c;
    int e;
    started = 1'b0;
    if (hung_before) begin
      result = AST_STC_OUT_HUNG;
      o = s;
      return;
    end
    if (!d_at(s) && seen_before) begin
      result = AST_STC_OUT_BUSY;
      o = s;
      return;
    end
    started = 1'b1;
    c = -1;
    if (!d_at(s)) begin
      c = s;
    end else if (!d_at(s + ACCEPT)) begin
      c = s + ACCEPT;
    end else begin
      result = AST_STC_OUT_REFUSED;
      o = s + ACCEPT;
    end
    if (c >= 0) begin
      e = c + 1;
      while (!d_at(e) && e <= s + timeout) e++;
      o = e + 1;
      result = p_at(o) ? AST_STC_OUT_PASS : AST_STC_OUT_FAIL;
    end
    if (o >= s + timeout) begin
      o = s + timeout;
      result = AST_STC_OUT_TIMEOUT;
    end
  endfunction

  function automatic void model_run();
    int next_step = 0;
    int active_o = -1;
    int active_result = 0;
    bit active_started = 1'b0;
    int active_s = 0;
    bit hung_now = 1'b0;
    bit seen_now = 1'b0;
    int outcome_now = AST_STC_OUT_NONE;
    res_outcome.delete();
    res_o.delete();
    res_started.delete();
    foreach (steps[k]) begin
      res_outcome.push_back(UNDECIDED);
      res_o.push_back(-1);
      res_started.push_back(1'b0);
    end

    for (int t = 0; t < len; t++) begin
      bit rise = d_at(t) && !d_at(t - 1);
      bit hung_before = hung_now;
      bit seen_before = seen_now;
      seen_now = seen_now || d_at(t);
      if (rise) hung_now = 1'b0;

      // a step starting at this edge
      while (next_step < steps.size() && steps[next_step].s == t) begin
        if (steps[next_step].sel) begin
          resolve(t, steps[next_step].timeout, hung_before, seen_before, active_result, active_o,
                  active_started);
          active_s = t;
          res_started[next_step] = active_started;
          if (active_o < len) begin
            res_outcome[next_step] = active_result;
            res_o[next_step] = active_o;
          end
        end else begin
          res_outcome[next_step] = NO_OUTCOME;
        end
        next_step++;
      end

      if (active_o == t) begin
        outcome_now = active_result;
        if (active_result == AST_STC_OUT_TIMEOUT && !d_at(t)) hung_now = 1'b1;
      end

      x_start[t]   = active_started && (t >= active_s) && (t < active_o);
      x_hung[t]    = hung_now;
      x_seen[t]    = seen_now;
      x_outcome[t] = outcome_now;
    end
  endfunction

  // expiry at s + T, unless the next step's start has restarted the watchdog
  function automatic void place_controls();
    foreach (steps[k]) begin
      int next_s = (k + 1 < steps.size()) ? steps[k+1].s : len;
      int expiry = steps[k].s + steps[k].timeout;
      go_at[steps[k].s]  = 1'b1;
      sel_at[steps[k].s] = steps[k].sel;
      if (expiry <= next_s && expiry < len) expire_at[expiry] = 1'b1;
    end
  endfunction

  // the plan's intended outcomes and flags against the reference
  function automatic void check_plan();
    foreach (steps[k]) begin
      if (steps[k].want != UNDECIDED || steps[k].want_o >= 0) begin
        checks++;
        if (res_outcome[k] != steps[k].want || (steps[k].want_o >= 0 && res_o[k] != steps[k].want_o))
        begin
          errors++;
          $error(
              "ACCEPT %0d %s: plan of '%s' wants outcome %0d at edge %0d, reference gives %0d at %0d",
              ACCEPT, epoch_name, steps[k].name, steps[k].want, steps[k].want_o, res_outcome[k],
              res_o[k]);
        end
      end
      if (res_outcome[k] >= 0) outcome_count[res_outcome[k]]++;
      if (steps[k].want != UNDECIDED) cases_hit[steps[k].name] = 1;
    end
    foreach (flag_checks[i]) begin
      bit value = flag_checks[i].hung_flag ? x_hung[flag_checks[i].at] : x_seen[flag_checks[i].at];
      checks++;
      if (value != flag_checks[i].value) begin
        errors++;
        $error("ACCEPT %0d %s: plan check '%s' at edge %0d fails in the reference", ACCEPT,
               epoch_name, flag_checks[i].name, flag_checks[i].at);
      end
    end
  endfunction

  // ==========================================================================
  // Cycle driver and checker
  // ==========================================================================
  task automatic drive_controls(int t);
    go     <= go_at[t];
    sel    <= sel_at[t] || (!go_at[t] && rnd() % 2 == 1);
    expire <= expire_at[t];
  endtask

  // pins change inside the cycle, away from both edges
  task automatic drive_pins(int t);
    repeat (pick(2, PERIOD - 2)) #1;
    eng_done = pin_done[t];
    eng_pass = pin_pass[t];
  endtask

  function automatic void check_edge(int t);
    expect_int("eng_start", t, eng_start, x_start[t]);
    expect_int("running", t, running, x_start[t]);
    expect_int("outcome", t, outcome, x_outcome[t]);
    expect_int("hung", t, hung, x_hung[t]);
    expect_int("seen", t, seen, x_seen[t]);
    expect_int("done_seen", t, done_seen, d_at(t + 1));
  endfunction

  function automatic void check_reset();
    expect_int("eng_start in reset", -1, eng_start, 0);
    expect_int("running in reset", -1, running, 0);
    expect_int("outcome in reset", -1, outcome, AST_STC_OUT_NONE);
    expect_int("hung in reset", -1, hung, 0);
    expect_int("seen in reset", -1, seen, 0);
    expect_int("done_seen in reset", -1, done_seen, 0);
  endfunction

  // runs the planned epoch from the reset release to a reset after edge
  // len - 1, which may fall inside a run
  task automatic run_epoch(string name);
    epoch_name = name;
    model_run();
    place_controls();
    check_plan();

    @(negedge clk);
    rst_n = 1'b1;
    drive_controls(0);
    eng_done = pin_done[0];
    eng_pass = pin_pass[0];
    for (int t = 0; t < len; t++) begin
      @(posedge clk);
      #1;
      check_edge(t);
      if (t + 1 < len) begin
        drive_controls(t + 1);
        drive_pins(t + 1);
      end
    end
    #2 rst_n = 1'b0;
    #1 check_reset();
    go     <= 1'b0;
    sel    <= 1'b0;
    expire <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // Directed epochs
  // ==========================================================================
  task automatic directed_rules();
    int timeout = ACCEPT + GAP + 16;
    int s;
    int x;
    plan_clear(1'b0, 1'b0);

    // seen clear from reset, accepted at the start edge
    s = 8;
    add_flag_check("SEEN clear from reset", s - 1, 1'b0, 1'b0);
    d_from(s + 12, 1'b1);
    p_from(s + 12, 1'b1);
    add_step("accepted at once", s, timeout, 1'b1, AST_STC_OUT_PASS, s + 13);
    add_flag_check("SEEN set by the first done", s + 12, 1'b0, 1'b1);

    // done falls inside the window, run fails
    s = s + 13 + GAP;
    d_from(s + 2, 1'b0);
    p_from(s + 2, 1'b0);
    d_from(s + ACCEPT + 6, 1'b1);
    add_step("accepted at the window end", s, timeout, 1'b1, AST_STC_OUT_FAIL, s + ACCEPT + 7);

    // done low exactly at s + ACCEPT
    s = s + ACCEPT + 7 + GAP;
    d_from(s + ACCEPT, 1'b0);
    d_from(s + ACCEPT + 3, 1'b1);
    p_from(s + ACCEPT + 3, 1'b1);
    add_step("done low exactly at the window end", s, timeout, 1'b1, AST_STC_OUT_PASS,
             s + ACCEPT + 4);

    // done still high at s + ACCEPT, low one edge later
    s = s + ACCEPT + 4 + GAP;
    d_from(s + ACCEPT + 1, 1'b0);
    d_from(s + ACCEPT + 4, 1'b1);
    add_step("done high at the window end", s, timeout, 1'b1, AST_STC_OUT_REFUSED, s + ACCEPT);

    // one-cycle refusal pulse
    s = s + ACCEPT + 4 + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + 3, 1'b1);
    add_step("short refusal pulse", s, timeout, 1'b1, AST_STC_OUT_REFUSED, s + ACCEPT);

    // refusal pulse that ends at the window's last edge
    s = s + ACCEPT + GAP;
    d_from(s + 1, 1'b0);
    d_from(s + ACCEPT, 1'b1);
    add_step("refusal pulse ending at the window end", s, timeout, 1'b1, AST_STC_OUT_REFUSED,
             s + ACCEPT);

    // pass rises one cycle after done
    s = s + ACCEPT + GAP;
    d_from(s + 2, 1'b0);
    p_from(s + 2, 1'b0);
    d_from(s + ACCEPT + 5, 1'b1);
    p_from(s + ACCEPT + 6, 1'b1);
    add_step("pass one cycle after done", s, timeout, 1'b1, AST_STC_OUT_PASS, s + ACCEPT + 6);

    // pass high with done but low one cycle later
    s = s + ACCEPT + 6 + GAP;
    d_from(s + 2, 1'b0);
    p_from(s + 2, 1'b0);
    d_from(s + ACCEPT + 5, 1'b1);
    p_from(s + ACCEPT + 5, 1'b1);
    p_from(s + ACCEPT + 6, 1'b0);
    add_step("pass sampled one cycle after done", s, timeout, 1'b1, AST_STC_OUT_FAIL,
             s + ACCEPT + 6);

    // outcome at the last edge before s + T
    s = s + ACCEPT + 6 + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + timeout - 2, 1'b1);
    p_from(s + timeout - 2, 1'b1);
    add_step("outcome one edge before the timeout", s, timeout, 1'b1, AST_STC_OUT_PASS,
             s + timeout - 1);

    // an outcome of rule 5 at s + T is a timeout, done is high there
    s = s + timeout - 1 + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + timeout - 1, 1'b1);
    add_step("outcome at the timeout edge", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    add_flag_check("no HUNG with done high at the timeout", s + timeout, 1'b1, 1'b0);

    // done rises at s + T
    s = s + timeout + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + timeout, 1'b1);
    add_step("done rising at the timeout edge", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    add_flag_check("no HUNG with done rising at the timeout", s + timeout, 1'b1, 1'b0);

    // done rises one edge after s + T
    s = s + timeout + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + timeout + 1, 1'b1);
    add_step("done rising after the timeout", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    add_flag_check("HUNG with done low at the timeout", s + timeout, 1'b1, 1'b1);
    add_flag_check("HUNG cleared by the next seen rise", s + timeout + 1, 1'b1, 1'b0);

    // no done at all: HUNG, then the next step meets a hung engine
    s = s + timeout + GAP;
    d_from(s + 2, 1'b0);
    add_step("no done before the timeout", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    s = s + timeout + GAP;
    add_step("hung at the start edge", s, timeout, 1'b1, AST_STC_OUT_HUNG, s);
    add_flag_check("HUNG kept while done stays low", s + 3, 1'b1, 1'b1);

    // a seen rise clears HUNG, the next step runs
    x = s + 6;
    d_from(x, 1'b1);
    add_flag_check("HUNG kept before the seen rise", x - 1, 1'b1, 1'b1);
    add_flag_check("HUNG cleared at the seen rise", x, 1'b1, 1'b0);
    s = x + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + ACCEPT + 2, 1'b1);
    p_from(s + ACCEPT + 2, 1'b1);
    add_step("run after HUNG cleared", s, timeout, 1'b1, AST_STC_OUT_PASS, s + ACCEPT + 3);

    // HUNG again, cleared by a seen rise exactly at the next start edge
    s = s + ACCEPT + 3 + GAP;
    d_from(s + 2, 1'b0);
    add_step("no done again", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    s = s + timeout + GAP;
    d_from(s, 1'b1);
    add_step("seen rise at the start edge of a hung engine", s, timeout, 1'b1, AST_STC_OUT_HUNG, s);
    add_flag_check("HUNG cleared at that start edge", s, 1'b1, 1'b0);

    // an engine that nobody here started
    s = s + GAP;
    x = s + 4;
    d_from(x, 1'b0);
    s = x + 3;
    add_step("busy engine", s, timeout, 1'b1, AST_STC_OUT_BUSY, s);
    d_from(s + 10, 1'b1);

    // a step without this engine changes nothing
    s = s + 10 + GAP;
    d_from(s - 1, 1'b0);
    add_step("engine not in the step", s, timeout, 1'b0, NO_OUTCOME, -1);

    // HUNG stays set while done stays low
    s = s + timeout + GAP;
    d_from(s, 1'b1);
    d_from(s + 2, 1'b0);
    add_step("no done a third time", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    add_flag_check("HUNG while done stays low", s + timeout + 20, 1'b1, 1'b1);

    // reset in an accepted run
    s = s + timeout + 30;
    d_from(s, 1'b1);
    add_flag_check("HUNG cleared by the seen rise after the timeout", s, 1'b1, 1'b0);
    s = s + GAP;
    d_from(s + 2, 1'b0);
    add_step("reset in an accepted run", s, timeout, 1'b1, UNDECIDED, -1);
    len = s + ACCEPT + 5;
    run_epoch("directed rules");
  endtask

  // the engine still runs its old run after the block's reset
  task automatic directed_after_reset();
    int timeout = ACCEPT + GAP + 16;
    int s = 6;
    plan_clear(1'b0, 1'b0);
    add_flag_check("SEEN clear after a reset in a run", s, 1'b0, 1'b0);
    d_from(s + 9, 1'b1);
    p_from(s + 9, 1'b1);
    add_step("old run's done taken after reset", s, timeout, 1'b1, AST_STC_OUT_PASS, s + 10);
    len = s + timeout + 8;
    run_epoch("directed after a reset in a run");
  endtask

  // done high through the reset release
  task automatic directed_done_high();
    int timeout = ACCEPT + GAP;
    int s = 4;
    plan_clear(1'b1, 1'b1);
    add_flag_check("SEEN clear at edge 1", 1, 1'b0, 1'b0);
    add_flag_check("SEEN set at edge 2", 2, 1'b0, 1'b1);
    d_from(s + 1, 1'b0);
    d_from(s + ACCEPT + 2, 1'b1);
    add_step("done high through reset", s, timeout, 1'b1, AST_STC_OUT_PASS, s + ACCEPT + 3);

    // the shortest legal timeout, run ending at its last edge
    s = s + ACCEPT + 3 + GAP;
    d_from(s + 2, 1'b0);
    d_from(s + timeout - 2, 1'b1);
    add_step("shortest timeout, outcome one edge before", s, timeout, 1'b1, AST_STC_OUT_PASS,
             s + timeout - 1);
    s = s + timeout - 1 + GAP;
    d_from(s + 2, 1'b0);
    add_step("shortest timeout, no done", s, timeout, 1'b1, AST_STC_OUT_TIMEOUT, s + timeout);
    len = s + timeout + 10;
    run_epoch("directed with done high through reset");
  endtask

  // ==========================================================================
  // Random epochs
  // ==========================================================================
  // done and pass wander with runs of random length, and steps follow each
  // other G edges after the last outcome, so every rule meets random edges.
  task automatic random_epoch(int index, int longest_run);
    int t;
    int s;
    bit level;
    plan_clear(1'b0, 1'b0);
    len = SPAN - 64;

    t = 0;
    level = rnd() % 2 == 1;
    while (t < SPAN) begin
      int run = (rnd() % 4 == 0) ? pick(1, 3) : pick(1, longest_run);
      for (int i = t; i < t + run && i < SPAN; i++) pin_done[i] = level;
      t += run;
      level = !level;
    end
    t = 0;
    while (t < SPAN) begin
      int run = pick(1, 12);
      level = rnd() % 2 == 1;
      for (int i = t; i < t + run && i < SPAN; i++) pin_pass[i] = level;
      t += run;
    end

    s = pick(2, 20);
    while (s < len - 1) begin
      int timeout = ACCEPT + GAP + ((rnd() % 3 == 0) ? 0 : pick(0, 3 * longest_run));
      bit in_step = rnd() % 5 != 0;
      int k = steps.size();
      add_step("random", s, timeout, in_step, UNDECIDED, -1);
      model_run();
      if (!in_step) s = s + pick(1, 20);
      else if (res_o[k] < 0) break;
      else s = res_o[k] + GAP + ((rnd() % 2 == 0) ? 0 : pick(1, 20));
    end
    run_epoch($sformatf("random %0d", index));
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  initial begin
    finished = 1'b0;
    errors = 0;
    checks = 0;
    rng = rng ^ SEED;
    repeat (3) @(posedge clk);

    directed_rules();
    directed_after_reset();
    directed_done_high();
    for (int i = 0; i < RANDOM_EPOCHS; i++) random_epoch(i, (i % 2 == 0) ? ACCEPT + 8 : 3 * ACCEPT);

    for (int code = AST_STC_OUT_PASS; code <= AST_STC_OUT_HUNG; code++) begin
      checks++;
      if (outcome_count[code] == 0) begin
        errors++;
        $error("ACCEPT %0d: outcome %0d never reached", ACCEPT, code);
      end
    end
    $display("ACCEPT %0d: %0d checks, %0d errors, %0d directed cases, outcomes PASS %0d FAIL %0d",
             ACCEPT, checks, errors, cases_hit.num(), outcome_count[AST_STC_OUT_PASS],
             outcome_count[AST_STC_OUT_FAIL]);
    $display("ACCEPT %0d: BUSY %0d REFUSED %0d TIMEOUT %0d HUNG %0d", ACCEPT,
             outcome_count[AST_STC_OUT_BUSY], outcome_count[AST_STC_OUT_REFUSED],
             outcome_count[AST_STC_OUT_TIMEOUT], outcome_count[AST_STC_OUT_HUNG]);
    finished = 1'b1;
  end

endmodule
