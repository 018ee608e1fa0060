// ============================================================================
// tb_ctrl.sv : run controller against the run schedule
// ============================================================================

module tb_ctrl;

  `include "ast_lbist_defs.vh"

  // offset o from edge a is stored at index o + BASE
  localparam int BASE = 16;
  localparam int SPAN = 1 << 14;
  localparam int GAP = 5;
  localparam int TAIL = 3;
  localparam int PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int REPORT_LIMIT = 30;

  // where an ABORT fell
  localparam int AT_NONE = 0;
  localparam int AT_ENTRY = 1;
  localparam int AT_LOAD = 2;
  localparam int AT_CAPTURE = 3;
  localparam int AT_SETTLE = 4;
  localparam int AT_EXIT = 5;
  localparam int AT_KINDS = 6;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run_go = 1'b0;
  logic run_mode = 1'b0;
  logic abort_req = 1'b0;
  logic ch_word_valid = 1'b0;
  logic [AST_LBIST_N_W-1:0] set_n = '0;
  logic [AST_LBIST_L_W-1:0] set_l = '0;
  logic [AST_LBIST_D_W-1:0] set_d = '0;
  logic [AST_LBIST_I_W-1:0] set_i = '0;
  logic [AST_LBIST_S_W-1:0] set_s = '0;
  logic [AST_LBIST_P_W-1:0] set_p = '0;
  logic test_mode;
  logic scan_en;
  logic core_clk_en;
  logic prpg_seed;
  logic prpg_clear;
  logic prpg_step;
  logic chain_load;
  logic unload_sample;
  logic unload_valid;
  logic misr_clear;
  logic run_end;
  logic overrun;
  logic [AST_LBIST_LOAD_W-1:0] pattern;

  ast_lbist_ctrl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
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

  bind ast_lbist_ctrl ast_lbist_ctrl_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_go       (run_go),
      .phase_q      (phase_q),
      .set_s        (set_s),
      .test_mode    (test_mode),
      .scan_en      (scan_en),
      .core_clk_en  (core_clk_en),
      .prpg_step    (prpg_step),
      .chain_load   (chain_load),
      .unload_sample(unload_sample),
      .unload_valid (unload_valid),
      .run_end      (run_end),
      .overrun      (overrun)
  );

  always #(PERIOD / 2) clk = ~clk;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int errors = 0;
  int checks = 0;
  int cycles = 0;
  int runs = 0;
  int abort_kinds[AT_KINDS];
  string run_name = "";
  int unsigned rng = 32'h2545_f491;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic string at(int offset);
    return (offset < 0) ? $sformatf("a-%0d", -offset) : $sformatf("a+%0d", offset);
  endfunction

  function automatic void expect_int(string what, int offset, longint seen, longint want);
    checks++;
    if (seen != want) begin
      errors++;
      if (errors <= REPORT_LIMIT)
        $error("%s: %s at %s is %0d, expected %0d", run_name, what, at(offset), seen, want);
    end
  endfunction

  function automatic void expect_true(string what, int offset, bit ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= REPORT_LIMIT) $error("%s: %s at %s", run_name, what, at(offset));
    end
  endfunction

  // ==========================================================================
  // Run settings
  // ==========================================================================
  int p_n;
  int p_l;
  int p_d;
  int p_i;
  int p_s;
  int p_p;
  bit p_mode;
  int p_abort;  // edge b - a of the ABORT, or -1
  int p_density;  // percent of cycles with a channel word

  // ==========================================================================
  // Reference schedule
  // ==========================================================================
  // Built edge by edge from the run's edge table, the load windows and the
  // ABORT rules, with nothing taken from the design's counters. Register
  // values are those after the edge, strobes those in the cycle that ends at
  // the edge.
  bit m_word[SPAN];
  bit m_shift[SPAN];
  bit m_capture[SPAN];
  bit m_step[SPAN];
  bit m_accept[SPAN];
  bit m_clear[SPAN];
  bit m_valid[SPAN];
  bit m_overrun[SPAN];
  bit m_scan[SPAN];
  bit m_test[SPAN];
  int m_pattern[SPAN];
  int m_done;
  bit m_natural;
  int m_abort_kind;
  int m_used = SPAN - BASE - 1;
  int prev_pattern = 0;

  function automatic void model_clear();
    for (int o = -BASE; o <= m_used; o++) begin
      m_shift[o+BASE]   = 1'b0;
      m_capture[o+BASE] = 1'b0;
      m_step[o+BASE]    = 1'b0;
      m_accept[o+BASE]  = 1'b0;
      m_clear[o+BASE]   = 1'b0;
      m_valid[o+BASE]   = 1'b0;
      m_overrun[o+BASE] = 1'b0;
      m_scan[o+BASE]    = 1'b0;
      m_test[o+BASE]    = 1'b0;
      m_pattern[o+BASE] = prev_pattern;
    end
  endfunction

  function automatic void model_run();
    int rises[$];
    int falls[$];
    int steps_up[$];
    int open_edge;
    int g;
    int lp;
    int x;
    int fall_edge;
    int load_open;
    int inits;
    int shifts;
    int scan;
    int count;
    bit complete;

    model_clear();
    lp = -1;
    g = 0;
    fall_edge = 0;
    m_natural = 1'b0;
    m_abort_kind = (p_abort < 0) ? AT_NONE : AT_EXIT;
    open_edge = 1 + 2 * p_s;
    load_open = open_edge;
    rises.push_back(2 + p_s);

    for (int k = 1; k <= p_n + 1; k++) begin
      complete  = 1'b0;
      load_open = open_edge;

      // load k
      if (!p_mode) begin
        for (int j = 0; j < p_l; j++) begin
          int e = open_edge + j * p_d;
          if (p_abort >= 0 && e > p_abort) break;
          m_shift[e+BASE] = 1'b1;
          m_step[e+BASE] = 1'b1;
          m_valid[e+BASE] = (k > 1);
          lp = e + 1;
          if (j == p_l - 1) begin
            complete = 1'b1;
            g = e;
          end
        end
      end else begin
        inits  = 0;
        shifts = 0;
        for (int t = open_edge; t < SPAN - BASE - 1; t++) begin
          if (p_abort >= 0 && t > p_abort) break;
          if (m_word[t+BASE]) begin
            m_step[t+BASE]   = 1'b1;
            m_accept[t+BASE] = 1'b1;
            if (inits < p_i) begin
              inits++;
            end else begin
              m_shift[t+BASE] = 1'b1;
              m_valid[t+BASE] = (k > 1);
              lp = t + 1;
              shifts++;
              if (shifts == p_l) begin
                complete = 1'b1;
                g = t;
                break;
              end
            end
          end
        end
        if (!complete && p_abort < 0)
          $fatal(1, "%s: the word stream ends inside load %0d", run_name, k);
      end
      if (!complete) break;

      // capture sequence or end of run
      falls.push_back(g + 1 + p_s);
      if (p_mode) m_clear[g+1+BASE] = 1'b1;
      if (k <= p_n) begin
        for (int i = 0; i < p_p; i++) m_capture[g+2*p_s+i+BASE] = 1'b1;
        lp = g + 2 * p_s + p_p;
        rises.push_back(g + 3 * p_s + p_p);
        steps_up.push_back(g + 3 * p_s + p_p);
        open_edge = g + 4 * p_s + p_p - 1;
      end else begin
        m_natural = 1'b1;
        fall_edge = g + 1 + 2 * p_s;
        m_done = g + 2 + 2 * p_s;
      end
    end

    // ABORT
    x = SPAN;
    if (!m_natural) begin
      if (p_abort >= load_open) m_abort_kind = AT_LOAD;
      else if (load_open == 1 + 2 * p_s) m_abort_kind = AT_ENTRY;
      else if (p_abort < load_open - 2 * p_s + 1) m_abort_kind = AT_CAPTURE;
      else m_abort_kind = AT_SETTLE;
      if (lp < 0) lp = p_abort + 1;
      x = (p_abort + 1 > lp + p_s) ? p_abort + 1 : lp + p_s;
      fall_edge = x + p_s;
      m_done = x + p_s + 1;
      // no scheduled rise and no PATTERN step after b
      for (int i = rises.size() - 1; i >= 0; i--) if (rises[i] > p_abort) rises.delete(i);
      for (int i = steps_up.size() - 1; i >= 0; i--) if (steps_up[i] > p_abort) steps_up.delete(i);
    end
    if (m_done + TAIL + 1 >= SPAN - BASE)
      $fatal(1, "%s: run longer than the bench arrays", run_name);
    m_used = m_done + TAIL + 1;

    // pins and PATTERN after each edge
    scan   = 0;
    count  = 0;
    for (int o = 0; o <= m_used; o++) begin
      foreach (rises[i]) if (rises[i] == o) scan = 1;
      foreach (falls[i]) if (falls[i] == o) scan = 0;
      if (o >= x) scan = 0;
      foreach (steps_up[i]) if (steps_up[i] == o) count++;
      m_scan[o+BASE] = (scan != 0);
      m_test[o+BASE] = (o >= 2) && (o < fall_edge);
      if (o >= 2) m_pattern[o+BASE] = 1 + count;
      m_overrun[o+BASE] = p_mode && (o >= 3) && (o <= m_done) && m_word[o+BASE] &&
          !m_accept[o+BASE];
    end
  endfunction

  // ==========================================================================
  // Cycle driver and checker
  // ==========================================================================
  int   seen_done;
  int   shift_groups  [$];
  int   capture_groups[$];
  int   shift_run;
  int   capture_run;
  int   last_pulse;
  int   last_change;
  logic scan_before;

  task automatic tick();
    @(negedge clk);
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  endtask

  // drives the inputs of cycle a + o
  task automatic drive(int o);
    if (o <= 0) begin
      set_n <= AST_LBIST_N_W'(rnd());
      set_l <= AST_LBIST_L_W'(rnd());
      set_d <= AST_LBIST_D_W'(rnd());
      set_i <= AST_LBIST_I_W'(rnd());
      set_s <= AST_LBIST_S_W'(rnd());
      set_p <= AST_LBIST_P_W'(rnd());
      run_mode <= 1'(rnd());
    end else if (o == 1) begin
      // the latest settings change, from a por_start run
      set_n <= AST_LBIST_N_W'(p_n);
      set_l <= AST_LBIST_L_W'(p_l);
      set_d <= AST_LBIST_D_W'(p_d);
      set_i <= AST_LBIST_I_W'(p_i);
      set_s <= AST_LBIST_S_W'(p_s);
      set_p <= AST_LBIST_P_W'(p_p);
      run_mode <= p_mode;
    end
    run_go <= (o == 2);
    abort_req <= (p_abort >= 0) && (o == p_abort + 1);
    ch_word_valid <= m_word[o+BASE];
  endtask

  // compares the outputs of cycle a + o
  function automatic void check(int o);
    int r = o - 1;
    expect_true("outputs known", o, !$isunknown(
                {
                  test_mode,
                  scan_en,
                  core_clk_en,
                  prpg_seed,
                  prpg_clear,
                  prpg_step,
                  chain_load,
                  unload_sample,
                  unload_valid,
                  misr_clear,
                  run_end,
                  overrun,
                  pattern
                }
                ));
    expect_int("test_mode", o, test_mode, m_test[r+BASE]);
    expect_int("scan_en", o, scan_en, m_scan[r+BASE]);
    expect_int("core_clk_en", o, core_clk_en, m_shift[r+BASE] || m_capture[r+BASE]);
    expect_int("unload_sample", o, unload_sample, m_shift[r+BASE]);
    expect_int("unload_valid", o, unload_valid, m_shift[r+BASE] && m_valid[r+BASE]);
    expect_int("pattern", o, pattern, m_pattern[r+BASE]);
    expect_int("run_end", o, run_end, o == m_done);
    expect_int("prpg_seed", o, prpg_seed, (o == 2) && !p_mode);
    expect_int("prpg_clear", o, prpg_clear, ((o == 2) && p_mode) || m_clear[o+BASE]);
    expect_int("prpg_step", o, prpg_step, m_step[o+BASE]);
    expect_int("chain_load", o, chain_load, m_shift[o+BASE]);
    expect_int("misr_clear", o, misr_clear, o == 2);
    expect_int("overrun", o, overrun, m_overrun[o+BASE]);
  endfunction

  // pulses and scan_en changes seen at the pins, for the rules that do not
  // need the schedule
  function automatic void observe(int o);
    if (run_end) begin
      if (seen_done == -1) seen_done = o;
      else seen_done = -2;
    end

    // a scan_en change at edge o - 1
    if (o > 0 && scan_en !== scan_before) begin
      if (last_pulse > -1000)
        expect_true("scan_en change near a pulse", o, (o - 1) - last_pulse >= p_s);
      last_change = o - 1;
    end
    scan_before = scan_en;

    // a pulse at edge o
    if (core_clk_en) begin
      if (last_change > -1000)
        expect_true("pulse near a scan_en change", o, o - last_change >= p_s);
      last_pulse = o;
      if (scan_en) begin
        if (capture_run > 0) capture_groups.push_back(capture_run);
        capture_run = 0;
        shift_run++;
      end else begin
        if (shift_run > 0) shift_groups.push_back(shift_run);
        shift_run = 0;
        capture_run++;
      end
    end
  endfunction

  task automatic run_case(string name);
    run_name = name;
    runs++;
    model_run();
    seen_done = -1;
    shift_groups.delete();
    capture_groups.delete();
    shift_run   = 0;
    capture_run = 0;
    last_pulse  = -1000;
    last_change = -1000;
    scan_before = scan_en;

    for (int o = -GAP; o <= m_done + TAIL; o++) begin
      tick();
      drive(o);
      #1;
      check(o);
      observe(o);
    end
    if (shift_run > 0) shift_groups.push_back(shift_run);
    if (capture_run > 0) capture_groups.push_back(capture_run);
    prev_pattern = m_pattern[m_done+TAIL+BASE];
    expect_int("done edge seen once at", 0, seen_done, m_done);
    if (m_abort_kind != AT_NONE) abort_kinds[m_abort_kind]++;

    // loads and capture sequences of a full run
    if (m_natural) begin
      expect_int("loads", 0, shift_groups.size(), p_n + 1);
      foreach (shift_groups[i]) expect_int("shifts in a load", i + 1, shift_groups[i], p_l);
      expect_int("capture sequences", 0, capture_groups.size(), p_n);
      foreach (capture_groups[i])
      expect_int("pulses in a capture sequence", i + 1, capture_groups[i], p_p);
    end
  endtask

  // ==========================================================================
  // Run kinds
  // ==========================================================================
  function automatic void set_run(int n, int l, int d, int i, int s, int p, bit mode);
    p_n = n;
    p_l = l;
    p_d = d;
    p_i = i;
    p_s = s;
    p_p = p;
    p_mode = mode;
    p_abort = -1;
  endfunction

  // channel inputs are ignored in self-test mode, so they toggle at random
  function automatic void random_words(int density);
    for (int o = -BASE; o < SPAN - BASE; o++) m_word[o+BASE] = (pick(1, 100) <= density);
  endfunction

  function automatic longint self_test_length(int n, int l, int d, int s, int p);
    return longint'(n + 1) * (l - 1) * d + longint'(n) * (4 * s + p - 1) + 4 * s + 3;
  endfunction

  task automatic self_test(int n, int l, int d, int s, int p);
    string name;
    set_run(n, l, d, pick(0, 15), s, p, 1'b0);
    random_words(50);
    name = $sformatf("self-test N=%0d L=%0d D=%0d S=%0d P=%0d", n, l, d, s, p);
    run_case(name);
    expect_int("run length", 0, seen_done, self_test_length(n, l, d, s, p));
  endtask

  // every ABORT edge from a + 1 to the edge before the done edge
  task automatic abort_sweep(int n, int l, int d, int i, int s, int p, bit mode, int density);
    longint length;
    int first_rng;
    set_run(n, l, d, i, s, p, mode);
    first_rng = rng;
    random_words(density);
    model_run();
    length = m_done;
    for (int b = 1; b < length; b++) begin
      set_run(n, l, d, i, s, p, mode);
      rng = first_rng;
      random_words(density);
      p_abort = b;
      run_case($sformatf(
               "%s ABORT at %s N=%0d L=%0d D=%0d I=%0d S=%0d P=%0d",
               mode ? "compression" : "self-test",
               at(
                   b
               ),
               n,
               l,
               d,
               i,
               s,
               p
               ));
    end
  endtask

  task automatic abort_once(int n, int l, int d, int s, int p, int b);
    set_run(n, l, d, 0, s, p, 1'b0);
    random_words(50);
    p_abort = b;
    run_case($sformatf("self-test ABORT at %s N=%0d L=%0d D=%0d S=%0d P=%0d", at(b), n, l, d, s, p
             ));
  endtask

  // words in every cycle of every window and in no other cycle
  task automatic gapless_stream(int n, int l, int i, int s, int p);
    int open_edge;
    set_run(n, l, 1, i, s, p, 1'b1);
    for (int o = -BASE; o < SPAN - BASE; o++) m_word[o+BASE] = 1'b0;
    open_edge = 1 + 2 * s;
    for (int k = 1; k <= n + 1; k++) begin
      for (int w = 0; w < i + l; w++) m_word[open_edge+w+BASE] = 1'b1;
      open_edge = open_edge + i + l - 1 + 4 * s + p - 1;
    end
    run_case($sformatf("compression gapless N=%0d L=%0d I=%0d S=%0d P=%0d", n, l, i, s, p));
    expect_int("gapless run length", 0, seen_done, self_test_length(n, i + l, 1, s, p));
    for (int o = 0; o <= m_done; o++) expect_int("gapless overrun", o, m_overrun[o+BASE], 0);
  endtask

  task automatic compression(int n, int l, int i, int s, int p, int density);
    int dropped;
    set_run(n, l, 1, i, s, p, 1'b1);
    random_words(density);
    run_case($sformatf(
             "compression N=%0d L=%0d I=%0d S=%0d P=%0d words %0d%%", n, l, i, s, p, density));
    dropped = 0;
    for (int o = 0; o <= m_done; o++) dropped += m_overrun[o+BASE];
    expect_true("compression run drops words", 0, dropped > 0);
  endtask

  // an asynchronous reset in the middle of a load
  task automatic reset_in_run();
    set_run(3, 8, 2, 0, 2, 2, 1'b0);
    random_words(50);
    run_name = "reset in a load";
    model_run();
    for (int o = -GAP; o <= 20; o++) begin
      tick();
      drive(o);
      #1;
      check(o);
    end
    #2 rst_n = 1'b0;
    #1;
    expect_int("test_mode in reset", 0, test_mode, 0);
    expect_int("scan_en in reset", 0, scan_en, 0);
    expect_int("core_clk_en in reset", 0, core_clk_en, 0);
    expect_int("unload_sample in reset", 0, unload_sample, 0);
    expect_int("pattern in reset", 0, pattern, 0);
    expect_int("run_end in reset", 0, run_end, 0);
    run_go <= 1'b0;
    abort_req <= 1'b0;
    repeat (2) tick();
    rst_n = 1'b1;
    prev_pattern = 0;
  endtask

  // ==========================================================================
  // Test list
  // ==========================================================================
  initial begin
    int n;
    int l;
    int d;
    int s;
    int p;
    repeat (3) tick();
    rst_n = 1'b1;

    // run length
    self_test(1, 1, 1, 1, 1);
    self_test(2, 4, 1, 1, 2);
    self_test(3, 5, 2, 2, 3);
    self_test(2, 3, 16, 3, 4);
    self_test(1, 6, 1, 15, 4);
    self_test(2, 2, 16, 15, 1);
    self_test(5, 7, 3, 4, 2);
    self_test(1, 16, 2, 1, 1);
    self_test(12, 1, 1, 1, 1);
    self_test(3, 9, 5, 7, 3);
    self_test(1, 20, 16, 15, 4);
    self_test(1, 4096, 1, 2, 2);
    for (int r = 0; r < 24; r++) begin
      n = pick(1, 4);
      l = pick(1, 12);
      d = pick(1, 16);
      s = pick(1, 15);
      p = pick(1, 4);
      self_test(n, l, d, s, p);
    end

    // ABORT at every edge of a run
    abort_sweep(2, 3, 2, 0, 2, 2, 1'b0, 50);
    abort_sweep(1, 2, 1, 0, 1, 1, 1'b0, 50);
    abort_sweep(2, 2, 6, 0, 3, 3, 1'b0, 50);
    abort_sweep(1, 3, 1, 0, 15, 4, 1'b0, 50);
    abort_sweep(1, 4, 16, 0, 2, 1, 1'b0, 50);
    abort_once(16_777_215, 2, 1, 1, 1, 300);

    // compression
    gapless_stream(2, 4, 3, 2, 2);
    gapless_stream(1, 1, 0, 1, 1);
    gapless_stream(2, 3, 15, 4, 4);
    compression(2, 4, 3, 2, 2, 50);
    compression(3, 1, 0, 1, 1, 70);
    compression(2, 5, 15, 3, 4, 40);
    compression(1, 8, 2, 15, 3, 90);
    abort_sweep(2, 3, 2, 2, 2, 2, 1'b1, 60);
    abort_sweep(1, 2, 1, 0, 1, 1, 1'b1, 30);

    // reset and a run after it
    reset_in_run();
    self_test(2, 3, 2, 2, 2);

    expect_true("ABORT in the entry", 0, abort_kinds[AT_ENTRY] > 0);
    expect_true("ABORT in a load", 0, abort_kinds[AT_LOAD] > 0);
    expect_true("ABORT in a capture sequence", 0, abort_kinds[AT_CAPTURE] > 0);
    expect_true("ABORT between a capture and a load", 0, abort_kinds[AT_SETTLE] > 0);
    expect_true("ABORT in the exit", 0, abort_kinds[AT_EXIT] > 0);

    $display("%0d runs, %0d checks, %0d errors, %0d cycles", runs, checks, errors, cycles);
    $display("ABORT edges: entry %0d, load %0d, capture %0d, settle %0d, exit %0d",
             abort_kinds[AT_ENTRY], abort_kinds[AT_LOAD], abort_kinds[AT_CAPTURE],
             abort_kinds[AT_SETTLE], abort_kinds[AT_EXIT]);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
