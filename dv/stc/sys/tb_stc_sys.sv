// ============================================================================
// tb_stc_sys.sv : self-test controller with real engines, system test
// ============================================================================

module tb_stc_sys;

  localparam integer CONFIG = 3;
  localparam integer MBIST_CLUSTER = 0;
  localparam integer LBIST_CONFIG = 1;
  localparam integer PSN_CONFIG = 5;

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"

  localparam integer NE = AST_STC_NE;
  localparam integer G = AST_STC_G;
  localparam integer ACCEPT = AST_STC_ACCEPT;

  // engines of the row's steps
  localparam integer ENG_GOOD = 0;
  localparam integer ENG_STUCK = 1;
  localparam integer ENG_LOGIC = 2;
  localparam integer ENG_SPARE = 3;

  // power-on program: March C-, ten operations a word
  localparam integer MARCH_OPS = 10;

  // step of the watchdog part, outside the row's power-on and field ranges
  localparam integer WD_STEP = 15;

  // the functional system grants a hold this many cycles after it sees the
  // request
  localparam integer ACK_DELAY = 3;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic reset_seen = 1'b0;

  // A falling edge at time 1 resets every register before the first clock
  // edge, also when the simulator starts them from random values.
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic          psel = 1'b0;
  logic          penable = 1'b0;
  logic          pwrite = 1'b0;
  logic [   7:0] paddr = '0;
  logic [  31:0] pwdata = '0;
  logic [   3:0] pstrb = '0;
  wire  [  31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           repair_done;
  wire  [NE-1:0] eng_start;
  wire  [NE-1:0] eng_done;
  wire  [NE-1:0] eng_pass;
  wire           sys_release;
  wire           sys_hold_req;
  logic          sys_hold_ack = 1'b0;
  wire           done;
  wire           pass;
  wire           fault_crit;
  wire           fault_noncrit;
  wire           irq;

  // ==========================================================================
  // Design
  // ==========================================================================
  sys_psn #(
      .CONFIG(PSN_CONFIG)
  ) u_psn (
      .clk        (clk),
      .rst_n      (rst_n),
      .repair_done(repair_done)
  );

  ast_stc #(
      .CONFIG(CONFIG)
  ) u_stc (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .por_go       (repair_done),
      .eng_start    (eng_start),
      .eng_done     (eng_done),
      .eng_pass     (eng_pass),
      .sys_release  (sys_release),
      .sys_hold_req (sys_hold_req),
      .sys_hold_ack (sys_hold_ack),
      .done         (done),
      .pass         (pass),
      .fault_crit   (fault_crit),
      .fault_noncrit(fault_noncrit),
      .irq          (irq)
  );

  // Every engine is reset with the block.
  sys_mbist #(
      .CLUSTER(MBIST_CLUSTER)
  ) u_mbist_good (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .por_start (eng_start[ENG_GOOD]),
      .done      (eng_done[ENG_GOOD]),
      .pass      (eng_pass[ENG_GOOD])
  );

  sys_mbist #(
      .CLUSTER(MBIST_CLUSTER)
  ) u_mbist_stuck (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .por_start (eng_start[ENG_STUCK]),
      .done      (eng_done[ENG_STUCK]),
      .pass      (eng_pass[ENG_STUCK])
  );

  sys_lbist #(
      .CONFIG(LBIST_CONFIG)
  ) u_lbist (
      .clk      (clk),
      .rst_n    (rst_n),
      .por_start(eng_start[ENG_LOGIC]),
      .done     (eng_done[ENG_LOGIC]),
      .pass     (eng_pass[ENG_LOGIC])
  );

  sys_mbist #(
      .CLUSTER(MBIST_CLUSTER)
  ) u_mbist_spare (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .por_start (eng_start[ENG_SPARE]),
      .done      (eng_done[ENG_SPARE]),
      .pass      (eng_pass[ENG_SPARE])
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int edge_n = 0;
  int max_cycles = 20_000;
  int error_count = 0;

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= 60) $error("[edge %0d] %s", edge_n, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  function automatic void check_value(input string name, input longint seen, input longint expected);
    if (seen != expected) fail($sformatf("%s is %0d, expected %0d", name, seen, expected));
  endfunction

  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  bit sram_failed = 1'b0;

  always @(posedge clk) begin
    if (!sram_failed && u_mbist_good.errors() + u_mbist_stuck.errors() + u_mbist_spare.errors() != 0)
    begin
      sram_failed = 1'b1;
      fail("an SRAM model saw a bad operation");
    end
  end

  // ==========================================================================
  // Functional system
  // ==========================================================================
  // The acknowledge rises ACK_DELAY cycles after the request and falls with
  // it.
  int ack_wait = 0;

  always @(posedge clk) begin
    if (!sys_hold_req) begin
      sys_hold_ack <= 1'b0;
      ack_wait     <= 0;
    end else if (!sys_hold_ack) begin
      if (ack_wait >= ACK_DELAY) sys_hold_ack <= 1'b1;
      else ack_wait <= ack_wait + 1;
    end
  end

  // ==========================================================================
  // Edge monitor
  // ==========================================================================
  // Every value below is the one sampled at edge edge_n. An output set at
  // edge t is first sampled at t + 1.
  int          start_edge   [NE];
  int          done_edge    [NE];
  bit          done_low     [NE];
  bit          pass_at_done [NE];
  bit          runs_open    [NE];
  int          runs         [NE];
  int          por_go_edge = -1;
  int          release_edge = -1;
  int          req_rise_edge = -1;
  int          req_fall_edge = -1;
  int          ack_rise_edge = -1;
  logic [NE-1:0] start_prev = '0;
  logic        release_prev = 1'b0;
  logic        req_prev = 1'b0;
  logic        ack_prev = 1'b0;

  always @(posedge clk) begin
    edge_n <= edge_n + 1;
    if (edge_n > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
    if (rst_n && pready) begin
      if (repair_done && por_go_edge < 0) por_go_edge <= edge_n;
      if (sys_release && !release_prev) release_edge <= edge_n - 1;
      if (sys_hold_req && !req_prev) req_rise_edge <= edge_n - 1;
      if (!sys_hold_req && req_prev) req_fall_edge <= edge_n - 1;
      if (sys_hold_ack && !ack_prev) ack_rise_edge <= edge_n;

      for (int j = 0; j < NE; j++) begin
        if (eng_start[j] && !start_prev[j]) begin
          start_edge[j] <= edge_n - 1;
          done_low[j]   <= 1'b0;
          runs_open[j]  <= 1'b1;
        end else if (runs_open[j]) begin
          if (!eng_done[j]) done_low[j] <= 1'b1;
          if (eng_done[j] && done_low[j]) begin
            done_edge[j]    <= edge_n;
            pass_at_done[j] <= eng_pass[j];
            runs_open[j]    <= 1'b0;
            runs[j]         <= runs[j] + 1;
          end
        end
      end
    end
    start_prev   <= eng_start;
    release_prev <= sys_release;
    req_prev     <= sys_hold_req;
    ack_prev     <= sys_hold_ack;
  end

  // ==========================================================================
  // APB
  // ==========================================================================
  task automatic apb(input bit write, input logic [7:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output int access_edge);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    tick();
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    read_data   = prdata;
    access_edge = edge_n;
    check(pslverr === 1'b0, $sformatf("APB access to %02h got pslverr", address));
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic read_reg(input logic [7:0] address, output logic [31:0] value);
    int access_edge;
    apb(1'b0, address, 32'h0, value, access_edge);
  endtask

  task automatic check_reg(input string name, input logic [7:0] address,
                           input logic [31:0] expected);
    logic [31:0] value;
    read_reg(address, value);
    check_value(name, value, expected);
  endtask

  // A keyed START at access edge a, then the wait for the field schedule's
  // end (the request's fall). s is the first start edge, G edges after the
  // grant g, which sees the acknowledge two edges after its rise.
  task automatic field_schedule(output int a, output int s);
    logic [31:0] unused;
    apb(1'b1, AST_STC_R_CTRL, {AST_STC_KEY, 16'h0001}, unused, a);
    while (req_fall_edge <= a) tick();
    tick(2);
    s = ack_rise_edge + 2 + G;
  endtask

  // ==========================================================================
  // Engine models
  // ==========================================================================
  // Memory BIST: the rise is sampled at s + 1, which is also its start edge
  // with no configuration write, and raises hold_req there. The always-high
  // acknowledge grants at s + 2, the group is released at g + k N + Lg + 4,
  // and done is sampled high one edge later.
  function automatic int mbist_run();
    return 2 + u_mbist_good.group_cycles(MARCH_OPS) + 1;
  endfunction

  // Logic BIST: the rise passes a two-flop synchronizer, so the request edge
  // is a = s + 3, and done, written at a plus the run length, is sampled high
  // one edge later.
  function automatic int lbist_run();
    return 3 + u_lbist.run_cycles() + 1;
  endfunction

  function automatic int model_run(input int j);
    return (j == ENG_LOGIC) ? lbist_run() : mbist_run();
  endfunction

  // Time of a step from its start edge to its last outcome edge: R + 3 for
  // a PASS or a FAIL
  function automatic int step_time(input logic [NE-1:0] engines);
    int longest;
    longest = 0;
    for (int j = 0; j < NE; j++) begin
      if (engines[j] && model_run(j) + 3 > longest) longest = model_run(j) + 3;
    end
    return longest;
  endfunction

  function automatic logic [NE-1:0] step_engines(input int k);
    return AST_STC_TABLE[k*AST_STC_ENTRY_W+:NE];
  endfunction

  function automatic int step_timeout(input int k);
    return int'(AST_STC_TABLE[k*AST_STC_ENTRY_W+AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W])
        << AST_STC_SHIFT;
  endfunction

  function automatic bit step_stops(input int k);
    bit passed;
    passed = 1'b1;
    for (int j = 0; j < NE; j++) if (step_engines(k)[j] && !engine_passes(j)) passed = 1'b0;
    return AST_STC_TABLE[k*AST_STC_ENTRY_W+AST_STC_ENTRY_SOF] && !passed;
  endfunction

  // expected PASS of each engine's run: only the stuck cell fails
  function automatic bit engine_passes(input int j);
    return j != ENG_STUCK;
  endfunction

  // ==========================================================================
  // Schedule check
  // ==========================================================================
  // Each step starts G edges after the previous step's last outcome edge
  // (or after go for the first), and the schedule ends at
  // z = go + sum (G + D_k) + 1.
  task automatic check_schedule(input string name, input int go, input int first, input int last,
                                output int z);
    int s;
    int total;
    s = go + G;
    total = 0;
    for (int k = first; k <= last; k++) begin
      logic [NE-1:0] engines;
      engines = step_engines(k);
      check(step_time(engines) < step_timeout(k),
            $sformatf("%s step %0d: the model's run does not fit the timeout", name, k));
      for (int j = 0; j < NE; j++) begin
        if (engines[j]) begin
          check_value($sformatf("%s step %0d engine %0d start edge", name, k, j), start_edge[j], s);
          check_value($sformatf("%s step %0d engine %0d run time (start to done)", name, k, j),
                      done_edge[j] - start_edge[j], model_run(j));
          check_value($sformatf("%s step %0d engine %0d pass at done", name, k, j),
                      pass_at_done[j], engine_passes(j));
        end
      end
      total += G + step_time(engines);
      s += step_time(engines) + G;
      if (k < last && step_stops(k))
        fail($sformatf("%s step %0d stops the schedule, which this test does not model", name, k));
    end
    z = go + total + 1;
  endtask

  // RESULTS and OUTCOME words of the model
  function automatic logic [31:0] results_word(input int first, input int last);
    logic [31:0] word;
    word = '0;
    for (int k = first; k <= last; k++) begin
      bit passed;
      passed = 1'b1;
      for (int j = 0; j < NE; j++) if (step_engines(k)[j] && !engine_passes(j)) passed = 1'b0;
      word[2*k+:2] = passed ? AST_STC_RES_PASS : AST_STC_RES_FAIL;
    end
    return word;
  endfunction

  function automatic logic [31:0] outcome_word();
    logic [31:0] word;
    word = '0;
    for (int j = 0; j < NE; j++)
      word[4*j+:3] = engine_passes(j) ? AST_STC_OUT_PASS : AST_STC_OUT_FAIL;
    return word;
  endfunction

  // OUTCOME_LO with engine j's field replaced by code
  function automatic logic [31:0] outcome_with(input int j, input logic [2:0] code);
    return (outcome_word() & ~(32'hF << (4 * j))) | (32'(code) << (4 * j));
  endfunction

  // a step entry of the given engines and timeout in cycles, neither
  // critical nor stop-on-fail
  function automatic logic [31:0] entry_word(input logic [NE-1:0] engines, input int cycles);
    return ((cycles >> AST_STC_SHIFT) << AST_STC_ENTRY_TIMEOUT_LSB) |
        (32'(engines) << AST_STC_ENTRY_ENGINES_LSB);
  endfunction

  // fault outputs of a schedule from the step flags
  function automatic bit step_critical(input int k);
    return AST_STC_TABLE[k*AST_STC_ENTRY_W+AST_STC_ENTRY_CRIT];
  endfunction

  function automatic bit range_fault(input int first, input int last, input bit critical);
    bit fault;
    fault = 1'b0;
    for (int k = first; k <= last; k++) begin
      if (results_word(first, last)[2*k+:2] != AST_STC_RES_PASS && step_critical(k) == critical)
        fault = 1'b1;
    end
    return fault;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    logic [31:0] value;
    int          z;
    int          p;
    int          a;
    int          g;
    int          access_edge;
    bit          crit_expected;
    bit          noncrit_expected;
    logic [31:0] sched;
    int          t_wd;
    int          s;
    int          s_timed;
    int          runs_before;

    tick(4);
    rst_n = 1'b1;

    // Faults: a stuck-at-0 and a stuck-at-1 cell of the second memory
    u_mbist_stuck.stick(5, 3, 0);
    u_mbist_stuck.stick(12, 0, 1);

    // ------------------------------------------------------------------------
    // Power-on schedule
    // ------------------------------------------------------------------------
    while (!sys_release) tick();
    tick(2);
    check(por_go_edge >= 0, "repair_done never rose");

    // por_go is sampled at the pin at por_go_edge and seen two edges later
    p = por_go_edge + 2;
    check_schedule("power-on", p, AST_STC_POR_FIRST, AST_STC_POR_LAST, z);
    check_value("power-on end edge (sys_release rise)", release_edge, z);

    crit_expected    = range_fault(AST_STC_POR_FIRST, AST_STC_POR_LAST, 1'b1);
    noncrit_expected = range_fault(AST_STC_POR_FIRST, AST_STC_POR_LAST, 1'b0);
    check_value("done pin", done, 1);
    check_value("pass pin", pass, 0);
    check_value("fault_crit pin", fault_crit, crit_expected);
    check_value("fault_noncrit pin", fault_noncrit, noncrit_expected);
    check_value("sys_hold_req pin", sys_hold_req, 0);

    read_reg(AST_STC_R_STATUS, value);
    check_value("STATUS.BUSY", value[AST_STC_ST_BUSY], 0);
    check_value("STATUS.FIELD", value[AST_STC_ST_FIELD], 0);
    check_value("STATUS.DONE", value[AST_STC_ST_DONE], 1);
    check_value("STATUS.PASS", value[AST_STC_ST_PASS], 0);
    check_value("STATUS.RELEASED", value[AST_STC_ST_RELEASED], 1);
    check_value("STATUS.END", value[AST_STC_ST_END], 1);
    check_value("STATUS.FAULT_CRIT", value[AST_STC_ST_FAULT_CRIT], crit_expected);
    check_reg("power-on RESULTS", AST_STC_R_RESULTS,
              results_word(AST_STC_POR_FIRST, AST_STC_POR_LAST));
    check_reg("power-on OUTCOME_LO", AST_STC_R_OUTCOME_LO, outcome_word());
    check_reg("HUNG", AST_STC_R_HUNG, 0);
    for (int j = 0; j < NE; j++) check_value($sformatf("engine %0d runs", j), runs[j], 1);

    // ------------------------------------------------------------------------
    // Field schedule
    // ------------------------------------------------------------------------
    apb(1'b1, AST_STC_R_CTRL, {AST_STC_KEY, 16'h0001}, value, a);
    while (req_rise_edge < 0 || req_fall_edge <= req_rise_edge) tick();
    tick(2);

    // The acknowledge was low, so the request rises at a + 1. The grant g
    // is the edge that sees the acknowledge, two edges after it is first
    // sampled high at the pin.
    check_value("field request rise edge", req_rise_edge, a + 1);
    check(ack_rise_edge > req_rise_edge, "the acknowledge did not rise after the request");
    g = ack_rise_edge + 2;
    check_schedule("field", g, AST_STC_FIELD_FIRST, AST_STC_FIELD_LAST, z);
    check_value("field end edge (sys_hold_req fall)", req_fall_edge, z);

    crit_expected    = crit_expected || range_fault(AST_STC_FIELD_FIRST, AST_STC_FIELD_LAST, 1'b1);
    noncrit_expected = noncrit_expected || range_fault(AST_STC_FIELD_FIRST, AST_STC_FIELD_LAST, 1'b0);
    check_value("done pin", done, 1);
    check_value("pass pin", pass, 0);
    check_value("fault_crit pin", fault_crit, crit_expected);
    check_value("fault_noncrit pin", fault_noncrit, noncrit_expected);
    check_value("sys_release pin", sys_release, 1);

    read_reg(AST_STC_R_STATUS, value);
    check_value("STATUS.BUSY", value[AST_STC_ST_BUSY], 0);
    check_value("STATUS.FIELD", value[AST_STC_ST_FIELD], 1);
    check_value("STATUS.DONE", value[AST_STC_ST_DONE], 1);
    check_value("STATUS.NO_GRANT", value[AST_STC_ST_NO_GRANT], 0);
    check_value("STATUS.ACK_DROP", value[AST_STC_ST_ACK_DROP], 0);
    check_reg("field RESULTS", AST_STC_R_RESULTS,
              results_word(AST_STC_FIELD_FIRST, AST_STC_FIELD_LAST));
    check_reg("field OUTCOME_LO", AST_STC_R_OUTCOME_LO, outcome_word());
    check_reg("COUNTS", AST_STC_R_COUNTS, 32'h0000_0001);
    for (int j = 0; j < NE; j++) begin
      bit in_field;
      in_field = 1'b0;
      for (int k = AST_STC_FIELD_FIRST; k <= AST_STC_FIELD_LAST; k++)
        if (step_engines(k)[j]) in_field = 1'b1;
      check_value($sformatf("engine %0d runs", j), runs[j], 1 + in_field);
    end

    // ------------------------------------------------------------------------
    // CLEAR
    // ------------------------------------------------------------------------
    apb(1'b1, AST_STC_R_CTRL, {AST_STC_KEY, 16'h0004}, value, access_edge);
    tick();
    check_value("fault_crit pin after CLEAR", fault_crit, 0);
    check_value("fault_noncrit pin after CLEAR", fault_noncrit, 0);
    check_value("sys_release pin after CLEAR", sys_release, 1);

    // ------------------------------------------------------------------------
    // Watchdog shorter than a memory BIST run: TIMEOUT, HUNG and recovery
    // ------------------------------------------------------------------------
    // The field range becomes step WD_STEP alone, naming the good memory
    // BIST with a timeout of about half its run. The memory BIST has no abort
    // pin and runs on after its start falls.
    t_wd = ((mbist_run() / 2) >> AST_STC_SHIFT) << AST_STC_SHIFT;
    check(t_wd >= ACCEPT + G && t_wd < mbist_run(),
          "the watchdog part's timeout is not between ACCEPT + G and the run");
    read_reg(AST_STC_R_SCHED, sched);
    sched[AST_STC_SCHED_FIELD_FIRST_LSB+:AST_STC_STEP_IDX_W] = WD_STEP;
    sched[AST_STC_SCHED_FIELD_LAST_LSB+:AST_STC_STEP_IDX_W]  = WD_STEP;
    apb(1'b1, AST_STC_R_SCHED, sched, value, access_edge);
    apb(1'b1, AST_STC_R_STEP0 + 8'(4 * WD_STEP), entry_word(1 << ENG_GOOD, t_wd), value,
        access_edge);

    // TIMEOUT at s + T with done low, so HUNG is set, and the schedule ends
    // one edge later.
    field_schedule(a, s_timed);
    check_value("timeout schedule: request rise edge", req_rise_edge, a + 1);
    check_value("timeout schedule: start edge", start_edge[ENG_GOOD], s_timed);
    check_value("timeout schedule: end edge (sys_hold_req fall)", req_fall_edge,
                s_timed + t_wd + 1);
    check_value("timeout schedule: done pin", done, 1);
    check_value("timeout schedule: pass pin", pass, 0);
    check_value("timeout schedule: fault_crit pin", fault_crit, 0);
    check_value("timeout schedule: fault_noncrit pin", fault_noncrit, 1);
    check_reg("timeout schedule: RESULTS", AST_STC_R_RESULTS,
              32'(AST_STC_RES_TIMEOUT) << (2 * WD_STEP));
    check_reg("timeout schedule: OUTCOME_LO", AST_STC_R_OUTCOME_LO,
              outcome_with(ENG_GOOD, AST_STC_OUT_TIMEOUT));
    check_reg("timeout schedule: HUNG", AST_STC_R_HUNG, 1 << ENG_GOOD);
    check_reg("timeout schedule: COUNTS", AST_STC_R_COUNTS, 32'h0000_0002);

    // While the run goes on, the next schedule finds the engine HUNG: the
    // outcome is HUNG at s, the start does not rise and the step takes no
    // time.
    runs_before = runs[ENG_GOOD];
    field_schedule(a, s);
    check(s < s_timed + mbist_run(), "the hung schedule started after the memory BIST's run");
    check_value("hung schedule: start edge of the hung engine", start_edge[ENG_GOOD], s_timed);
    check_value("hung schedule: end edge (sys_hold_req fall)", req_fall_edge, s + 1);
    check_value("hung schedule: pass pin", pass, 0);
    check_reg("hung schedule: RESULTS", AST_STC_R_RESULTS, 32'(AST_STC_RES_FAIL) << (2 * WD_STEP));
    check_reg("hung schedule: OUTCOME_LO", AST_STC_R_OUTCOME_LO,
              outcome_with(ENG_GOOD, AST_STC_OUT_HUNG));
    check_reg("hung schedule: HUNG", AST_STC_R_HUNG, 1 << ENG_GOOD);

    // The run ends with its own length and pass, and its seen done rise
    // clears HUNG.
    while (runs[ENG_GOOD] == runs_before) tick();
    tick(4);
    check_value("timed-out run: run time (start to done)", done_edge[ENG_GOOD] - s_timed,
                mbist_run());
    check_value("timed-out run: pass at done", pass_at_done[ENG_GOOD], 1);
    check_reg("HUNG after the run's done rise", AST_STC_R_HUNG, 0);

    // With a timeout longer than the run, the engine runs and passes again.
    apb(1'b1, AST_STC_R_STEP0 + 8'(4 * WD_STEP),
        entry_word(1 << ENG_GOOD, step_timeout(AST_STC_FIELD_FIRST)), value, access_edge);
    field_schedule(a, s);
    check(step_time(1 << ENG_GOOD) < step_timeout(AST_STC_FIELD_FIRST),
          "recovery schedule: the model's run does not fit the timeout");
    check_value("recovery schedule: start edge", start_edge[ENG_GOOD], s);
    check_value("recovery schedule: run time (start to done)", done_edge[ENG_GOOD] - s,
                mbist_run());
    check_value("recovery schedule: end edge (sys_hold_req fall)", req_fall_edge,
                s + step_time(1 << ENG_GOOD) + 1);
    check_value("recovery schedule: pass pin", pass, 1);
    check_reg("recovery schedule: RESULTS", AST_STC_R_RESULTS,
              32'(AST_STC_RES_PASS) << (2 * WD_STEP));
    check_reg("recovery schedule: HUNG", AST_STC_R_HUNG, 0);
    check_reg("recovery schedule: COUNTS", AST_STC_R_COUNTS, 32'h0000_0004);

    tick(4);
    $display("power-on release at edge %0d, field end at edge %0d, %0d errors", release_edge,
             req_fall_edge, error_count);
    $display("engine runs: memory BIST %0d cycles, logic BIST %0d cycles", mbist_run(),
             lbist_run());
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

endmodule
