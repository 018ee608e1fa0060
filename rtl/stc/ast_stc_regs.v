// ============================================================================
// ast_stc_regs.v : self-test controller APB registers and step table
// ============================================================================

module ast_stc_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pslverr,
    step_table,
    has_engine,
    long_enough,
    field_first,
    field_last,
    shift,
    period,
    periodic,
    periodic_set,
    hold_wait,
    end_ie,
    missed_ie,
    cmd_start,
    cmd_abort,
    cmd_clear,
    key_error,
    start_taken,
    timer_taken,
    busy,
    released,
    status_seq,
    end_flag,
    missed_flag,
    results,
    outcomes,
    hung,
    count_run,
    count_missed
);

  `include "ast_stc_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  parameter integer NE = 5;
  parameter integer G = 4;
  parameter integer ACCEPT = 16;
  parameter [AST_STC_TABLE_W-1:0] RST_TABLE = {AST_STC_TABLE_W{1'b0}};
  parameter [AST_STC_REG_W-1:0] RST_SCHED = {AST_STC_REG_W{1'b0}};
  parameter [AST_STC_PERIOD_W-1:0] RST_PERIOD = {AST_STC_PERIOD_W{1'b0}};
  parameter [AST_STC_HOLD_W-1:0] RST_HOLD_WAIT = 24'd1;

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam integer REG_W = AST_STC_REG_W;
  localparam integer STRB_W = 4;
  localparam integer WORD_LSB = 2;
  localparam integer WORD_W = AST_STC_ADDR_W - WORD_LSB;
  localparam integer STEP_W = AST_STC_STEP_IDX_W;
  localparam integer KEY_W = 16;
  localparam integer SEQ_LOW_W = AST_STC_ST_LOCKED;
  localparam integer ENTRY_W = AST_STC_ENTRY_W;
  localparam integer TIMEOUT_W = AST_STC_TIMEOUT_W;
  localparam integer SHIFT_W = AST_STC_SHIFT_W;
  localparam integer COUNT_W = AST_STC_COUNT_W;
  localparam integer OUTCOME_W = AST_STC_OUTCOME_W;
  localparam integer NIBBLE_W = 4;
  localparam integer OUTCOME_WORDS_W = AST_STC_MAX_NE * NIBBLE_W;

  localparam [WORD_W-1:0] WORD_CTRL = AST_STC_R_CTRL[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_STATUS = AST_STC_R_STATUS[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_SCHED = AST_STC_R_SCHED[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_PERIOD = AST_STC_R_PERIOD[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_HOLD_WAIT = AST_STC_R_HOLD_WAIT[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_RESULTS = AST_STC_R_RESULTS[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_HUNG = AST_STC_R_HUNG[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_COUNTS = AST_STC_R_COUNTS[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_OUTCOME_LO = AST_STC_R_OUTCOME_LO[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_OUTCOME_HI = AST_STC_R_OUTCOME_HI[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_CONFIG = AST_STC_R_CONFIG[AST_STC_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_STEP0 = AST_STC_R_STEP0[AST_STC_ADDR_W-1:WORD_LSB];

  localparam [REG_W-1:0] CONFIG_WORD = (NE << AST_STC_CONFIG_NE_LSB) |
      (G << AST_STC_CONFIG_G_LSB) | (ACCEPT << AST_STC_CONFIG_ACCEPT_LSB);

  // row values of the settings
  localparam [STEP_W-1:0] POR_FIRST = RST_SCHED[AST_STC_SCHED_POR_FIRST_LSB+:STEP_W];
  localparam [STEP_W-1:0] POR_LAST = RST_SCHED[AST_STC_SCHED_POR_LAST_LSB+:STEP_W];
  localparam [SHIFT_W-1:0] SHIFT_MAX = AST_STC_MAX_SHIFT[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] RST_SHIFT = RST_SCHED[AST_STC_SCHED_SHIFT_LSB+:SHIFT_W];
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ==========================================================================
  // Timeout thresholds
  // ==========================================================================
  // TIMEOUT x 2^SHIFT >= ACCEPT + G holds exactly when TIMEOUT is at least
  // ceil((ACCEPT + G) / 2^SHIFT), a constant for each SHIFT code (codes above
  // 20 take the bound of 20). Each bound has a 32-bit slot whose low TIMEOUT
  // bits are read.
  localparam integer MIN_TIMEOUT = ACCEPT + G;
  localparam integer SHIFT_CODES = 1 << SHIFT_W;
  localparam integer BOUND_W = 32;
  localparam integer THRESHOLDS_W = SHIFT_CODES * BOUND_W;

  function [THRESHOLDS_W-1:0] threshold_table;
    input integer min_timeout;
    integer code;
    integer scale;
    begin
      threshold_table = {THRESHOLDS_W{1'b0}};
      for (code = 0; code < SHIFT_CODES; code = code + 1) begin
        scale = 1 << ((code > AST_STC_MAX_SHIFT) ? AST_STC_MAX_SHIFT : code);
        threshold_table[code*BOUND_W+:BOUND_W] = (min_timeout + scale - 1) / scale;
      end
    end
  endfunction

  localparam [THRESHOLDS_W-1:0] THRESHOLDS = threshold_table(MIN_TIMEOUT);
  localparam [TIMEOUT_W-1:0] RST_THRESHOLD = THRESHOLDS[RST_SHIFT*BOUND_W+:TIMEOUT_W];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AST_STC_ADDR_W-1:0] paddr;
  input wire [REG_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [REG_W-1:0] prdata;
  output wire pslverr;

  // settings
  output wire [AST_STC_TABLE_W-1:0] step_table;
  output wire [AST_STC_STEPS-1:0] has_engine;
  output wire [AST_STC_STEPS-1:0] long_enough;
  output wire [STEP_W-1:0] field_first;
  output wire [STEP_W-1:0] field_last;
  output wire [SHIFT_W-1:0] shift;
  output wire [AST_STC_PERIOD_W-1:0] period;
  output wire periodic;
  output wire periodic_set;
  output wire [AST_STC_HOLD_W-1:0] hold_wait;
  output wire end_ie;
  output wire missed_ie;

  // commands
  output wire cmd_start;
  output wire cmd_abort;
  output wire cmd_clear;
  output wire key_error;
  input wire start_taken;
  input wire timer_taken;

  // sequencer state
  input wire busy;
  input wire released;
  input wire [AST_STC_STATUS_SEQ_W-1:0] status_seq;
  input wire end_flag;
  input wire missed_flag;
  input wire [REG_W-1:0] results;

  // engine ports
  input wire [NE*OUTCOME_W-1:0] outcomes;
  input wire [NE-1:0] hung;

  // counter pulses
  input wire count_run;
  input wire [1:0] count_missed;

  // ==========================================================================
  // Decode
  // ==========================================================================
  // pready is the synchronized reset, so no access completes while it is low.
  wire bus_ready = rst_n;
  wire access = psel & penable & bus_ready;
  wire write = access & pwrite;
  wire read = access & ~pwrite;
  wire [WORD_W-1:0] word = paddr[AST_STC_ADDR_W-1:WORD_LSB];
  wire aligned = (paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  wire full_strobe = (pstrb == {STRB_W{1'b1}});

  wire sel_ctrl = aligned & (word == WORD_CTRL);
  wire sel_status = aligned & (word == WORD_STATUS);
  wire sel_sched = aligned & (word == WORD_SCHED);
  wire sel_period = aligned & (word == WORD_PERIOD);
  wire sel_hold_wait = aligned & (word == WORD_HOLD_WAIT);
  wire sel_results = aligned & (word == WORD_RESULTS);
  wire sel_hung = aligned & (word == WORD_HUNG);
  wire sel_counts = aligned & (word == WORD_COUNTS);
  wire sel_outcome_lo = aligned & (word == WORD_OUTCOME_LO);
  wire sel_outcome_hi = aligned & (word == WORD_OUTCOME_HI);
  wire sel_config = aligned & (word == WORD_CONFIG);

  wire [AST_STC_STEPS-1:0] sel_step;

  genvar step;

  generate
    for (step = 0; step < AST_STC_STEPS; step = step + 1) begin : g_sel_step
      localparam [WORD_W-1:0] WORD_THIS = WORD_STEP0 + step[WORD_W-1:0];
      assign sel_step[step] = aligned & (word == WORD_THIS);
    end
  endgenerate

  wire sel_setting = sel_sched | sel_period | sel_hold_wait | (|sel_step);
  wire sel_writable = sel_ctrl | sel_setting;
  wire sel_readonly = sel_status | sel_results | sel_hung | sel_counts | sel_outcome_lo |
      sel_outcome_hi | sel_config;
  wire sel_mapped = sel_writable | sel_readonly;

  // ==========================================================================
  // Write checks
  // ==========================================================================
  reg locked_q;

  // The first matching case decides, so a write refused for its address or
  // strobes sets no flag. write_clean leaves the address to each user, so
  // that the late write enables do not wait for the map selects.
  wire write_bad_addr = write & ~sel_writable;
  wire write_bad_strobe = write & sel_writable & ~full_strobe;
  wire write_clean = write & full_strobe;
  wire read_bad_addr = read & ~sel_mapped;

  // CTRL
  wire key_match = (pwdata[AST_STC_CTRL_KEY_LSB+:KEY_W] == AST_STC_KEY);
  wire ctrl_write = write_clean & (paddr == AST_STC_R_CTRL);
  wire ctrl_keyed = ctrl_write & key_match;
  wire ctrl_unkeyed = ctrl_write & ~key_match;
  wire start_write = ctrl_keyed & pwdata[AST_STC_CTRL_START];
  wire start_ignored = start_write & ~start_taken;
  wire lock_write = ctrl_keyed & pwdata[AST_STC_CTRL_LOCK];
  wire stop_write = ctrl_keyed & pwdata[AST_STC_CTRL_STOP];
  wire stop_refused = stop_write & locked_q;
  wire stop_taken = stop_write & ~locked_q;

  // The sequencer reads the table during a schedule, and a timer request
  // taken at this edge checks the settings held before it.
  wire setting_blocked = locked_q | busy | ~released | timer_taken;
  wire write_locked = write_clean & sel_setting & setting_blocked;
  wire setting_ok = write_clean & ~setting_blocked;

  wire write_sched = setting_ok & sel_sched;
  wire write_period = setting_ok & sel_period;
  wire write_hold_wait = setting_ok & sel_hold_wait;
  wire [AST_STC_STEPS-1:0] write_step = {AST_STC_STEPS{setting_ok}} & sel_step;

  // ==========================================================================
  // Schedule settings
  // ==========================================================================
  reg [STEP_W-1:0] field_first_q;
  reg [STEP_W-1:0] field_last_q;
  reg [SHIFT_W-1:0] shift_q;
  reg periodic_q;
  reg end_ie_q;
  reg missed_ie_q;

  // SHIFT keeps the written code and reads it back. Codes above 20 act as 20.
  wire [SHIFT_W-1:0] write_shift = pwdata[AST_STC_SCHED_SHIFT_LSB+:SHIFT_W];
  wire [SHIFT_W-1:0] shift_acting = (shift_q > SHIFT_MAX) ? SHIFT_MAX : shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_first_q <= RST_SCHED[AST_STC_SCHED_FIELD_FIRST_LSB+:STEP_W];
      field_last_q  <= RST_SCHED[AST_STC_SCHED_FIELD_LAST_LSB+:STEP_W];
      shift_q       <= RST_SHIFT;
      end_ie_q      <= RST_SCHED[AST_STC_SCHED_END_IE];
      missed_ie_q   <= RST_SCHED[AST_STC_SCHED_MISSED_IE];
    end else if (write_sched) begin
      field_first_q <= pwdata[AST_STC_SCHED_FIELD_FIRST_LSB+:STEP_W];
      field_last_q  <= pwdata[AST_STC_SCHED_FIELD_LAST_LSB+:STEP_W];
      shift_q       <= write_shift;
      end_ie_q      <= pwdata[AST_STC_SCHED_END_IE];
      missed_ie_q   <= pwdata[AST_STC_SCHED_MISSED_IE];
    end
  end

  // STOP is a CTRL write, so it never meets a SCHED write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) periodic_q <= RST_SCHED[AST_STC_SCHED_PERIODIC];
    else if (write_sched) periodic_q <= pwdata[AST_STC_SCHED_PERIODIC];
    else if (stop_taken) periodic_q <= 1'b0;
  end

  reg [AST_STC_PERIOD_W-1:0] period_q;
  reg [  AST_STC_HOLD_W-1:0] hold_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) period_q <= RST_PERIOD;
    else if (write_period) period_q <= pwdata[0+:AST_STC_PERIOD_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_wait_q <= RST_HOLD_WAIT;
    else if (write_hold_wait) hold_wait_q <= pwdata[0+:AST_STC_HOLD_W];
  end

  // ==========================================================================
  // Step table
  // ==========================================================================
  // Entry writes compare with the bound of the SHIFT in force, SCHED writes
  // with the bound of the SHIFT being written.
  wire [TIMEOUT_W-1:0] threshold_held = THRESHOLDS[shift_q*BOUND_W+:TIMEOUT_W];
  wire [TIMEOUT_W-1:0] threshold_written = THRESHOLDS[write_shift*BOUND_W+:TIMEOUT_W];
  wire [TIMEOUT_W-1:0] write_timeout = pwdata[AST_STC_ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
  wire write_long_enough = (write_timeout >= threshold_held);
  wire write_has_engine = |pwdata[AST_STC_ENTRY_ENGINES_LSB+:NE];

  generate
    for (step = 0; step < AST_STC_STEPS; step = step + 1) begin : g_step
      localparam integer LSB = step * ENTRY_W;
      localparam [ENTRY_W-1:0] RST_ENTRY = RST_TABLE[LSB+:ENTRY_W];
      localparam [NE-1:0] RST_ENGINES = RST_ENTRY[AST_STC_ENTRY_ENGINES_LSB+:NE];
      localparam [TIMEOUT_W-1:0] RST_TIMEOUT = RST_ENTRY[AST_STC_ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
      localparam RST_HAS_ENGINE = (RST_ENGINES != {NE{1'b0}});
      localparam RST_LONG_ENOUGH = (RST_TIMEOUT >= RST_THRESHOLD);

      // only engines below NE are stored
      reg [NE-1:0] engines_q;
      reg [TIMEOUT_W-1:0] timeout_q;
      reg crit_q;
      reg sof_q;
      reg has_engine_q;
      reg long_enough_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          engines_q <= RST_ENGINES;
          timeout_q <= RST_TIMEOUT;
          crit_q    <= RST_ENTRY[AST_STC_ENTRY_CRIT];
          sof_q     <= RST_ENTRY[AST_STC_ENTRY_SOF];
        end else if (write_step[step]) begin
          engines_q <= pwdata[AST_STC_ENTRY_ENGINES_LSB+:NE];
          timeout_q <= write_timeout;
          crit_q    <= pwdata[AST_STC_ENTRY_CRIT];
          sof_q     <= pwdata[AST_STC_ENTRY_SOF];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          has_engine_q  <= RST_HAS_ENGINE;
          long_enough_q <= RST_LONG_ENOUGH;
        end else if (write_step[step]) begin
          has_engine_q  <= write_has_engine;
          long_enough_q <= write_long_enough;
        end else if (write_sched) begin
          long_enough_q <= (timeout_q >= threshold_written);
        end
      end

      wire [AST_STC_MAX_NE-1:0] engines_word;

      if (NE < AST_STC_MAX_NE) begin : g_pad
        assign engines_word = {{(AST_STC_MAX_NE - NE) {1'b0}}, engines_q};
      end else begin : g_full
        assign engines_word = engines_q;
      end

      assign step_table[LSB+:ENTRY_W] = {sof_q, crit_q, timeout_q, engines_word};
      assign has_engine[step] = has_engine_q;
      assign long_enough[step] = long_enough_q;
    end
  endgenerate

  // ==========================================================================
  // Lock and sticky flags
  // ==========================================================================
  reg start_ignored_q;
  reg write_locked_q;
  reg key_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) locked_q <= 1'b0;
    else if (lock_write) locked_q <= 1'b1;
  end

  // A flag raised at the edge of a CLEAR stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ignored_q <= 1'b0;
      write_locked_q  <= 1'b0;
      key_error_q     <= 1'b0;
    end else begin
      start_ignored_q <= (start_ignored_q & ~cmd_clear) | start_ignored;
      write_locked_q  <= (write_locked_q & ~cmd_clear) | write_locked | stop_refused;
      key_error_q     <= (key_error_q & ~cmd_clear) | ctrl_unkeyed;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The count pulses come late from the APB decode, so they are held one
  // cycle and added at the next edge. COUNTS reads the sums, so a count
  // still shows from the edge of its pulse.
  reg [COUNT_W-1:0] runs_q;
  reg [COUNT_W-1:0] missed_q;
  reg run_held_q;
  reg [1:0] missed_held_q;

  wire [COUNT_W:0] runs_sum = {1'b0, runs_q} + {{COUNT_W{1'b0}}, run_held_q};
  wire [COUNT_W:0] missed_sum = {1'b0, missed_q} + {{(COUNT_W - 1) {1'b0}}, missed_held_q};
  wire [COUNT_W-1:0] runs_now = runs_sum[COUNT_W] ? COUNT_MAX : runs_sum[COUNT_W-1:0];
  wire [COUNT_W-1:0] missed_now = missed_sum[COUNT_W] ? COUNT_MAX : missed_sum[COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_q        <= {COUNT_W{1'b0}};
      missed_q      <= {COUNT_W{1'b0}};
      run_held_q    <= 1'b0;
      missed_held_q <= 2'd0;
    end else begin
      runs_q        <= runs_now;
      missed_q      <= missed_now;
      run_held_q    <= count_run;
      missed_held_q <= count_missed;
    end
  end

  // ==========================================================================
  // Read words
  // ==========================================================================
  reg [REG_W-1:0] status_word;

  always @* begin
    status_word = {REG_W{1'b0}};
    status_word[SEQ_LOW_W-1:0] = status_seq[SEQ_LOW_W-1:0];
    status_word[AST_STC_ST_LOCKED] = locked_q;
    status_word[AST_STC_ST_END] = end_flag;
    status_word[AST_STC_ST_MISSED] = missed_flag;
    status_word[AST_STC_ST_START_IGNORED] = start_ignored_q;
    status_word[AST_STC_ST_WRITE_LOCKED] = write_locked_q;
    status_word[AST_STC_ST_KEY_ERROR] = key_error_q;
    status_word[AST_STC_ST_ACK_DROP] = status_seq[AST_STC_SEQ_ACK_DROP];
    status_word[AST_STC_ST_FAULT_CRIT] = status_seq[AST_STC_SEQ_FAULT_CRIT];
    status_word[AST_STC_ST_FAULT_NONCRIT] = status_seq[AST_STC_SEQ_FAULT_NONCRIT];
  end

  reg [REG_W-1:0] sched_word;

  always @* begin
    sched_word = {REG_W{1'b0}};
    sched_word[AST_STC_SCHED_FIELD_FIRST_LSB+:STEP_W] = field_first_q;
    sched_word[AST_STC_SCHED_FIELD_LAST_LSB+:STEP_W] = field_last_q;
    sched_word[AST_STC_SCHED_POR_FIRST_LSB+:STEP_W] = POR_FIRST;
    sched_word[AST_STC_SCHED_POR_LAST_LSB+:STEP_W] = POR_LAST;
    sched_word[AST_STC_SCHED_SHIFT_LSB+:SHIFT_W] = shift_q;
    sched_word[AST_STC_SCHED_PERIODIC] = periodic_q;
    sched_word[AST_STC_SCHED_END_IE] = end_ie_q;
    sched_word[AST_STC_SCHED_MISSED_IE] = missed_ie_q;
  end

  // engine outcomes and hung flags padded to sixteen engines
  wire [AST_STC_MAX_NE*OUTCOME_W-1:0] outcomes_pad;
  wire [AST_STC_MAX_NE-1:0] hung_pad;

  generate
    if (NE < AST_STC_MAX_NE) begin : g_engine_pad
      assign outcomes_pad = {{((AST_STC_MAX_NE - NE) * OUTCOME_W) {1'b0}}, outcomes};
      assign hung_pad = {{(AST_STC_MAX_NE - NE) {1'b0}}, hung};
    end else begin : g_engine_full
      assign outcomes_pad = outcomes;
      assign hung_pad = hung;
    end
  endgenerate

  // OUTCOME_LO in the low half, OUTCOME_HI in the high half
  wire [OUTCOME_WORDS_W-1:0] outcome_words;

  genvar engine;

  generate
    for (engine = 0; engine < AST_STC_MAX_NE; engine = engine + 1) begin : g_outcome
      assign outcome_words[engine*NIBBLE_W+:NIBBLE_W] = {
        1'b0, outcomes_pad[engine*OUTCOME_W+:OUTCOME_W]
      };
    end
  endgenerate

  wire [REG_W-1:0] hung_word = {{(REG_W - AST_STC_MAX_NE) {1'b0}}, hung_pad};
  wire [REG_W-1:0] counts_word = {missed_now, runs_now};
  wire [REG_W-1:0] period_word = period_q;
  wire [REG_W-1:0] hold_wait_word = {{(REG_W - AST_STC_HOLD_W) {1'b0}}, hold_wait_q};

  // ==========================================================================
  // Read mux
  // ==========================================================================
  // Every select is one-hot or clear, so the mux is an AND-OR tree. CTRL
  // reads 0.
  reg [REG_W-1:0] read_data;

  integer read_step;

  always @* begin
    read_data = ({REG_W{sel_status}} & status_word) |
        ({REG_W{sel_sched}} & sched_word) |
        ({REG_W{sel_period}} & period_word) |
        ({REG_W{sel_hold_wait}} & hold_wait_word) |
        ({REG_W{sel_results}} & results) |
        ({REG_W{sel_hung}} & hung_word) |
        ({REG_W{sel_counts}} & counts_word) |
        ({REG_W{sel_outcome_lo}} & outcome_words[0+:REG_W]) |
        ({REG_W{sel_outcome_hi}} & outcome_words[REG_W+:REG_W]) |
        ({REG_W{sel_config}} & CONFIG_WORD);
    for (read_step = 0; read_step < AST_STC_STEPS; read_step = read_step + 1) begin
      read_data = read_data | ({REG_W{sel_step[read_step]}} &
          {{(REG_W - ENTRY_W) {1'b0}}, step_table[read_step*ENTRY_W+:ENTRY_W]});
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign prdata = {REG_W{read}} & read_data;
  assign pslverr = write_bad_addr | write_bad_strobe | ctrl_unkeyed | write_locked |
      start_ignored | stop_refused | read_bad_addr;

  assign field_first = field_first_q;
  assign field_last = field_last_q;
  assign shift = shift_acting;
  assign period = period_q;
  assign periodic = periodic_q;
  assign periodic_set = write_sched & pwdata[AST_STC_SCHED_PERIODIC] & ~periodic_q;
  assign hold_wait = hold_wait_q;

  // The enables give the value held from this edge, because the sequencer's
  // irq register must change at the edge at which an enable is written.
  assign end_ie = write_sched ? pwdata[AST_STC_SCHED_END_IE] : end_ie_q;
  assign missed_ie = write_sched ? pwdata[AST_STC_SCHED_MISSED_IE] : missed_ie_q;

  assign cmd_start = start_write;
  assign cmd_abort = ctrl_keyed & pwdata[AST_STC_CTRL_ABORT];
  assign cmd_clear = ctrl_keyed & pwdata[AST_STC_CTRL_CLEAR];
  assign key_error = ctrl_unkeyed;

endmodule
