// ============================================================================
// ast_stc_seq.v : self-test controller schedule sequencer
// ============================================================================

module ast_stc_seq (
    clk,
    rst_n,
    por_seen,
    ack_seen,
    step_table,
    has_engine,
    long_enough,
    field_first,
    field_last,
    hold_wait,
    end_ie,
    missed_ie,
    cmd_start,
    cmd_abort,
    cmd_clear,
    key_error,
    start_taken,
    timer_req,
    timer_taken,
    hold_start,
    hold_expire,
    wd_start,
    wd_timeout,
    wd_expire,
    eng_go,
    eng_sel,
    eng_running,
    outcomes,
    status_seq,
    end_flag,
    missed_flag,
    results,
    count_run,
    count_missed,
    sys_hold_req,
    sys_release,
    done,
    pass,
    fault_crit,
    fault_noncrit,
    irq
);

  `include "ast_stc_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  parameter integer NE = 5;
  parameter integer G = 4;
  parameter integer POR_FIRST = 0;
  parameter integer POR_LAST = 2;

  localparam integer STEPS = AST_STC_STEPS;
  localparam integer STEP_W = AST_STC_STEP_IDX_W;
  localparam integer ENTRY_W = AST_STC_ENTRY_W;
  localparam integer OUTCOME_W = AST_STC_OUTCOME_W;
  localparam integer RESULT_W = AST_STC_RESULT_W;
  localparam integer CAUSE_W = AST_STC_CAUSE_W;
  localparam integer TIMEOUT_W = AST_STC_TIMEOUT_W;
  localparam integer GAP_W = AST_STC_G_W;
  localparam integer RESULTS_W = STEPS * RESULT_W;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_HOLD = 2'd1;
  localparam [1:0] PHASE_GAP = 2'd2;
  localparam [1:0] PHASE_STEP = 2'd3;

  // The gap count reaches 0 one edge ahead of the start edge, where the
  // entry is read. The first start is G edges after the go edge and every
  // later one G - 1 edges after the previous step's end.
  localparam integer GAP_FIRST_COUNT = G - 2;
  localparam integer GAP_NEXT_COUNT = G - 3;
  localparam [GAP_W-1:0] GAP_FIRST = GAP_FIRST_COUNT[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_NEXT = GAP_NEXT_COUNT[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_ONE = 1;
  localparam [GAP_W-1:0] GAP_ZERO = 0;

  localparam [STEP_W-1:0] STEP_ONE = 1;
  localparam [STEP_W-1:0] POR_FIRST_STEP = POR_FIRST[STEP_W-1:0];
  localparam [STEP_W-1:0] POR_LAST_STEP = POR_LAST[STEP_W-1:0];
  localparam [STEPS-1:0] ALL_STEPS = {STEPS{1'b1}};
  localparam [STEPS-1:0] POR_RANGE = (ALL_STEPS << POR_FIRST) & (ALL_STEPS >> (STEPS - 1 - POR_LAST));

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // synchronized requests
  input wire por_seen;
  input wire ack_seen;

  // settings
  input wire [AST_STC_TABLE_W-1:0] step_table;
  input wire [STEPS-1:0] has_engine;
  input wire [STEPS-1:0] long_enough;
  input wire [STEP_W-1:0] field_first;
  input wire [STEP_W-1:0] field_last;
  input wire [AST_STC_HOLD_W-1:0] hold_wait;
  input wire end_ie;
  input wire missed_ie;

  // commands
  input wire cmd_start;
  input wire cmd_abort;
  input wire cmd_clear;
  input wire key_error;
  output wire start_taken;
  input wire timer_req;
  output wire timer_taken;

  // timers
  output wire hold_start;
  input wire hold_expire;
  output wire wd_start;
  output reg [TIMEOUT_W-1:0] wd_timeout;
  // The step end follows eng_running, and the engine ports already act on
  // the watchdog, so the sequencer has no use for its expiry.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire wd_expire;
  /* verilator lint_on UNUSEDSIGNAL */

  // engine ports
  output wire eng_go;
  output reg [NE-1:0] eng_sel;
  input wire [NE-1:0] eng_running;
  input wire [NE*OUTCOME_W-1:0] outcomes;

  // status
  output wire [AST_STC_STATUS_SEQ_W-1:0] status_seq;
  output reg end_flag;
  output reg missed_flag;
  output reg [RESULTS_W-1:0] results;
  output wire count_run;
  output wire [1:0] count_missed;

  // system pins
  output reg sys_hold_req;
  output reg sys_release;
  output reg done;
  output reg pass;
  output reg fault_crit;
  output reg fault_noncrit;
  output reg irq;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [1:0] phase_q;
  reg [GAP_W-1:0] gap_q;
  reg go_q;
  reg abort_pend_q;
  reg granted_q;
  reg all_pass_q;
  reg por_q;
  reg [STEP_W-1:0] last_q;
  reg [STEPS-1:0] range_q;
  reg crit_q;
  reg sof_q;

  // STATUS fields
  reg busy_q;
  reg field_q;
  reg aborted_q;
  reg refused_q;
  reg no_grant_q;
  reg [STEP_W-1:0] step_q;
  reg [CAUSE_W-1:0] cause_q;
  reg ack_drop_q;

  reg [1:0] phase_d;
  reg [GAP_W-1:0] gap_d;
  reg go_d;
  reg abort_pend_d;
  reg granted_d;
  reg all_pass_d;
  reg [STEP_W-1:0] last_d;
  reg [STEPS-1:0] range_d;
  reg crit_d;
  reg sof_d;
  reg busy_d;
  reg field_d;
  reg aborted_d;
  reg refused_d;
  reg no_grant_d;
  reg [STEP_W-1:0] step_d;
  reg [CAUSE_W-1:0] cause_d;
  reg [RESULTS_W-1:0] results_d;
  reg [NE-1:0] eng_sel_d;
  reg [TIMEOUT_W-1:0] wd_timeout_d;
  reg hold_req_d;
  reg release_d;
  reg done_d;
  reg pass_d;
  reg end_set;
  reg crit_set;
  reg noncrit_set;

  // ==========================================================================
  // Requests and range check
  // ==========================================================================
  wire por_take = por_seen & ~por_q;
  wire can_take = sys_release & ~busy_q;
  wire field_take = (cmd_start | timer_req) & can_take;

  assign start_taken = cmd_start & can_take;
  assign timer_taken = timer_req & can_take;

  wire [STEPS-1:0] field_range = (ALL_STEPS << field_first) & (ALL_STEPS >> ~field_last);
  wire range_order = (field_first > field_last);
  wire no_engine = |(field_range & ~has_engine);
  wire too_short = |(field_range & ~long_enough);
  wire no_wait = (hold_wait == {AST_STC_HOLD_W{1'b0}});
  wire refuse = range_order | no_engine | too_short | no_wait;

  reg [CAUSE_W-1:0] refuse_cause;
  always @* begin
    if (range_order) refuse_cause = AST_STC_CAUSE_RANGE;
    else if (no_engine) refuse_cause = AST_STC_CAUSE_NO_ENGINE;
    else if (too_short) refuse_cause = AST_STC_CAUSE_SHORT;
    else if (no_wait) refuse_cause = AST_STC_CAUSE_NO_WAIT;
    else refuse_cause = AST_STC_CAUSE_NONE;
  end

  wire field_accept = field_take & ~refuse;
  wire field_refuse = field_take & refuse;

  // ==========================================================================
  // Hold handshake
  // ==========================================================================
  wire abort_hit = cmd_abort & busy_q;
  wire hold_phase = (phase_q == PHASE_HOLD);
  wire hold_rise = hold_phase & ~sys_hold_req & ~ack_seen & ~hold_expire;
  wire grant = hold_phase & sys_hold_req & ack_seen & ~abort_hit;
  wire window_missed = hold_phase & hold_expire & ~grant & ~abort_hit;
  wire timer_missed = timer_req & ~can_take;

  assign hold_start = field_accept;
  assign count_run = grant;

  // a missed window and a timer request not taken at one edge count two
  assign count_missed = {window_missed & timer_missed, window_missed ^ timer_missed};

  // ==========================================================================
  // Step entry and result
  // ==========================================================================
  // Engine bits at or above NE are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] entry = step_table[step_q*ENTRY_W+:ENTRY_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [STEPS-1:0] crit_mask;
  reg [STEPS-1:0] not_run;
  integer step_index;
  always @* begin
    for (step_index = 0; step_index < STEPS; step_index = step_index + 1) begin
      crit_mask[step_index] = step_table[step_index*ENTRY_W+AST_STC_ENTRY_CRIT];
      not_run[step_index]   = (results[step_index*RESULT_W+:RESULT_W] == AST_STC_RES_NOT_RUN);
    end
  end

  reg [NE-1:0] engine_pass;
  reg [NE-1:0] engine_timeout;
  integer engine;
  always @* begin
    for (engine = 0; engine < NE; engine = engine + 1) begin
      engine_pass[engine] = ~eng_sel[engine] |
          (outcomes[engine*OUTCOME_W+:OUTCOME_W] == AST_STC_OUT_PASS);
      engine_timeout[engine] = eng_sel[engine] &
          (outcomes[engine*OUTCOME_W+:OUTCOME_W] == AST_STC_OUT_TIMEOUT);
    end
  end

  reg [RESULT_W-1:0] step_result;
  always @* begin
    if (|engine_timeout) step_result = AST_STC_RES_TIMEOUT;
    else if (&engine_pass) step_result = AST_STC_RES_PASS;
    else step_result = AST_STC_RES_FAIL;
  end

  // ==========================================================================
  // Schedule walk events
  // ==========================================================================
  wire step_phase = (phase_q == PHASE_STEP);
  wire step_end = step_phase & ~go_q & ~|eng_running;
  wire step_fail = (step_result != AST_STC_RES_PASS);
  wire step_abort = abort_pend_q | abort_hit;
  wire step_stop = sof_q & step_fail;
  wire step_last = (step_q == last_q);
  wire walk_end = step_end & (step_abort | step_stop | step_last);

  // ABORT ends the schedule at its own edge unless a step is running
  wire abort_now = abort_hit & (hold_phase | (phase_q == PHASE_GAP) | (step_phase & go_q));

  assign eng_go   = go_q & ~cmd_abort;
  assign wd_start = eng_go;

  // Critical steps left NOT_RUN, counting a result written at this edge
  wire [STEPS-1:0] step_onehot = {{(STEPS - 1) {1'b0}}, 1'b1} << step_q;
  wire [STEPS-1:0] left_out = range_q & crit_mask & not_run & ~(step_end ? step_onehot : {STEPS{1'b0}});
  wire crit_left = |left_out;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @* begin
    phase_d      = phase_q;
    gap_d        = gap_q;
    go_d         = 1'b0;
    abort_pend_d = abort_pend_q;
    granted_d    = granted_q;
    all_pass_d   = all_pass_q;
    last_d       = last_q;
    range_d      = range_q;
    crit_d       = crit_q;
    sof_d        = sof_q;
    busy_d       = busy_q;
    field_d      = field_q;
    aborted_d    = aborted_q;
    refused_d    = refused_q;
    no_grant_d   = no_grant_q;
    step_d       = step_q;
    cause_d      = cause_q;
    results_d    = results;
    eng_sel_d    = eng_sel;
    wd_timeout_d = wd_timeout;
    hold_req_d   = sys_hold_req;
    release_d    = sys_release;
    done_d       = done;
    pass_d       = pass;
    end_set      = 1'b0;
    crit_set     = 1'b0;
    noncrit_set  = key_error | field_refuse;

    // power-on request
    if (por_take) begin
      phase_d      = PHASE_GAP;
      gap_d        = GAP_FIRST;
      abort_pend_d = 1'b0;
      all_pass_d   = 1'b1;
      last_d       = POR_LAST_STEP;
      range_d      = POR_RANGE;
      busy_d       = 1'b1;
      field_d      = 1'b0;
      done_d       = 1'b0;
      pass_d       = 1'b0;
      aborted_d    = 1'b0;
      refused_d    = 1'b0;
      no_grant_d   = 1'b0;
      cause_d      = AST_STC_CAUSE_NONE;
      step_d       = POR_FIRST_STEP;
      results_d    = {RESULTS_W{1'b0}};
    end

    // field request
    if (field_refuse) begin
      field_d    = 1'b1;
      done_d     = 1'b1;
      pass_d     = 1'b0;
      aborted_d  = 1'b0;
      refused_d  = 1'b1;
      no_grant_d = 1'b0;
      cause_d    = refuse_cause;
      end_set    = 1'b1;
    end

    if (field_accept) begin
      phase_d      = PHASE_HOLD;
      abort_pend_d = 1'b0;
      all_pass_d   = 1'b1;
      last_d       = field_last;
      range_d      = field_range;
      busy_d       = 1'b1;
      field_d      = 1'b1;
      done_d       = 1'b0;
      pass_d       = 1'b0;
      aborted_d    = 1'b0;
      refused_d    = 1'b0;
      no_grant_d   = 1'b0;
      cause_d      = AST_STC_CAUSE_NONE;
      step_d       = field_first;
      results_d    = {RESULTS_W{1'b0}};
    end

    // schedule in progress
    case (phase_q)
      PHASE_HOLD: begin
        // NO_GRANT is left clear when an ABORT ends the wait, because the
        // window did not expire.
        if (grant) begin
          phase_d   = PHASE_GAP;
          gap_d     = GAP_FIRST;
          granted_d = 1'b1;
        end else if (window_missed) begin
          no_grant_d  = 1'b1;
          noncrit_set = 1'b1;
        end else if (hold_rise) begin
          hold_req_d = 1'b1;
        end
      end

      PHASE_GAP: begin
        if (!abort_hit) begin
          if (gap_q == GAP_ZERO) begin
            phase_d      = PHASE_STEP;
            go_d         = 1'b1;
            eng_sel_d    = entry[AST_STC_ENTRY_ENGINES_LSB+:NE];
            wd_timeout_d = entry[AST_STC_ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
            crit_d       = entry[AST_STC_ENTRY_CRIT];
            sof_d        = entry[AST_STC_ENTRY_SOF];
          end else begin
            gap_d = gap_q - GAP_ONE;
          end
        end
      end

      PHASE_STEP: begin
        if (step_end) begin
          results_d[step_q*RESULT_W+:RESULT_W] = step_result;
          if (step_fail) begin
            all_pass_d  = 1'b0;
            crit_set    = crit_q;
            noncrit_set = noncrit_set | ~crit_q;
          end
          if (!walk_end) begin
            phase_d = PHASE_GAP;
            gap_d   = GAP_NEXT;
            step_d  = step_q + STEP_ONE;
          end
        end else if (abort_hit && !go_q) begin
          abort_pend_d = 1'b1;
        end
      end

      default: ;
    endcase

    // schedule end
    if (abort_now || walk_end || window_missed) begin
      phase_d      = PHASE_IDLE;
      abort_pend_d = 1'b0;
      granted_d    = 1'b0;
      busy_d       = 1'b0;
      done_d       = 1'b1;
      pass_d       = walk_end & ~step_abort & ~step_fail & all_pass_q;
      aborted_d    = abort_now | (walk_end & step_abort);
      hold_req_d   = 1'b0;
      end_set      = 1'b1;
      crit_set     = crit_set | ((abort_now | walk_end) & crit_left);
      if (!field_q) release_d = 1'b1;
    end
  end

  // ==========================================================================
  // Sticky flags and interrupt
  // ==========================================================================
  // A flag set at the edge of a CLEAR stays set.
  wire end_flag_d = end_set | (end_flag & ~cmd_clear);
  wire missed_flag_d = window_missed | timer_missed | (missed_flag & ~cmd_clear);
  wire ack_drop_d = (granted_q & ~ack_seen) | (ack_drop_q & ~cmd_clear);
  wire fault_crit_d = crit_set | (fault_crit & ~cmd_clear);
  wire fault_noncrit_d = noncrit_set | (fault_noncrit & ~cmd_clear);
  wire irq_d = (end_flag_d & end_ie) | (missed_flag_d & missed_ie);

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PHASE_IDLE;
      gap_q         <= GAP_ZERO;
      go_q          <= 1'b0;
      abort_pend_q  <= 1'b0;
      granted_q     <= 1'b0;
      all_pass_q    <= 1'b0;
      por_q         <= 1'b0;
      last_q        <= {STEP_W{1'b0}};
      range_q       <= {STEPS{1'b0}};
      crit_q        <= 1'b0;
      sof_q         <= 1'b0;
      busy_q        <= 1'b0;
      field_q       <= 1'b0;
      aborted_q     <= 1'b0;
      refused_q     <= 1'b0;
      no_grant_q    <= 1'b0;
      step_q        <= {STEP_W{1'b0}};
      cause_q       <= AST_STC_CAUSE_NONE;
      ack_drop_q    <= 1'b0;
      results       <= {RESULTS_W{1'b0}};
      eng_sel       <= {NE{1'b0}};
      wd_timeout    <= {TIMEOUT_W{1'b0}};
      end_flag      <= 1'b0;
      missed_flag   <= 1'b0;
      sys_hold_req  <= 1'b0;
      sys_release   <= 1'b0;
      done          <= 1'b0;
      pass          <= 1'b0;
      fault_crit    <= 1'b0;
      fault_noncrit <= 1'b0;
      irq           <= 1'b0;
    end else begin
      phase_q       <= phase_d;
      gap_q         <= gap_d;
      go_q          <= go_d;
      abort_pend_q  <= abort_pend_d;
      granted_q     <= granted_d;
      all_pass_q    <= all_pass_d;
      por_q         <= por_q | por_seen;
      last_q        <= last_d;
      range_q       <= range_d;
      crit_q        <= crit_d;
      sof_q         <= sof_d;
      busy_q        <= busy_d;
      field_q       <= field_d;
      aborted_q     <= aborted_d;
      refused_q     <= refused_d;
      no_grant_q    <= no_grant_d;
      step_q        <= step_d;
      cause_q       <= cause_d;
      ack_drop_q    <= ack_drop_d;
      results       <= results_d;
      eng_sel       <= eng_sel_d;
      wd_timeout    <= wd_timeout_d;
      end_flag      <= end_flag_d;
      missed_flag   <= missed_flag_d;
      sys_hold_req  <= hold_req_d;
      sys_release   <= release_d;
      done          <= done_d;
      pass          <= pass_d;
      fault_crit    <= fault_crit_d;
      fault_noncrit <= fault_noncrit_d;
      irq           <= irq_d;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign status_seq[AST_STC_ST_BUSY] = busy_q;
  assign status_seq[AST_STC_ST_FIELD] = field_q;
  assign status_seq[AST_STC_ST_DONE] = done;
  assign status_seq[AST_STC_ST_PASS] = pass;
  assign status_seq[AST_STC_ST_ABORTED] = aborted_q;
  assign status_seq[AST_STC_ST_REFUSED] = refused_q;
  assign status_seq[AST_STC_ST_NO_GRANT] = no_grant_q;
  assign status_seq[AST_STC_ST_RELEASED] = sys_release;
  assign status_seq[AST_STC_ST_STEP_LSB+:STEP_W] = step_q;
  assign status_seq[AST_STC_ST_CAUSE_LSB+:CAUSE_W] = cause_q;
  assign status_seq[AST_STC_SEQ_ACK_DROP] = ack_drop_q;
  assign status_seq[AST_STC_SEQ_FAULT_CRIT] = fault_crit;
  assign status_seq[AST_STC_SEQ_FAULT_NONCRIT] = fault_noncrit;

endmodule
