// ============================================================================
// ast_stc_seq_cov.sv : schedule end, request and collision cover points
// ============================================================================

module ast_stc_seq_cov (
    clk,
    rst_n,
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
    start_taken,
    timer_req,
    timer_taken,
    hold_expire,
    eng_go,
    eng_running,
    status_seq,
    end_flag,
    missed_flag,
    results,
    count_run,
    sys_hold_req,
    fault_crit,
    fault_noncrit,
    irq
);

  `include "ast_stc_defs.vh"

  parameter integer NE = 5;
  parameter integer G = 4;
  parameter integer POR_FIRST = 0;
  parameter integer POR_LAST = 2;

  localparam integer STEPS = AST_STC_STEPS;
  localparam integer COUNT_W = 8;
  localparam [COUNT_W-1:0] G_WAIT = COUNT_W'(G);

  input logic clk;
  input logic rst_n;
  input logic ack_seen;
  input logic [AST_STC_TABLE_W-1:0] step_table;
  input logic [STEPS-1:0] has_engine;
  input logic [STEPS-1:0] long_enough;
  input logic [AST_STC_STEP_IDX_W-1:0] field_first;
  input logic [AST_STC_STEP_IDX_W-1:0] field_last;
  input logic [AST_STC_HOLD_W-1:0] hold_wait;
  input logic end_ie;
  input logic missed_ie;
  input logic cmd_start;
  input logic cmd_abort;
  input logic cmd_clear;
  input logic start_taken;
  input logic timer_req;
  input logic timer_taken;
  input logic hold_expire;
  input logic eng_go;
  input logic [NE-1:0] eng_running;
  input logic [AST_STC_STATUS_SEQ_W-1:0] status_seq;
  input logic end_flag;
  input logic missed_flag;
  input logic [AST_STC_REG_W-1:0] results;
  input logic count_run;
  input logic sys_hold_req;
  input logic fault_crit;
  input logic fault_noncrit;
  input logic irq;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic [STEPS-1:0] range_mask(input logic [3:0] first, input logic [3:0] last);
    for (int i = 0; i < STEPS; i++) range_mask[i] = i >= first && i <= last;
  endfunction

  // ==========================================================================
  // Status fields
  // ==========================================================================
  logic             busy;
  logic             field;
  logic             pass_flag;
  logic             aborted;
  logic             refused;
  logic             no_grant;
  logic             released;
  logic [      2:0] cause;
  logic             ack_drop;
  logic [STEPS-1:0] not_run;
  logic [STEPS-1:0] critical;

  assign busy      = status_seq[AST_STC_ST_BUSY];
  assign field     = status_seq[AST_STC_ST_FIELD];
  assign pass_flag = status_seq[AST_STC_ST_PASS];
  assign aborted   = status_seq[AST_STC_ST_ABORTED];
  assign refused   = status_seq[AST_STC_ST_REFUSED];
  assign no_grant  = status_seq[AST_STC_ST_NO_GRANT];
  assign released  = status_seq[AST_STC_ST_RELEASED];
  assign cause     = status_seq[AST_STC_ST_CAUSE_LSB+:AST_STC_CAUSE_W];
  assign ack_drop  = status_seq[AST_STC_SEQ_ACK_DROP];

  always_comb begin
    for (int i = 0; i < STEPS; i++) begin
      not_run[i]  = results[2*i+:2] == AST_STC_RES_NOT_RUN;
      critical[i] = step_table[AST_STC_ENTRY_W*i+AST_STC_ENTRY_CRIT];
    end
  end

  // ==========================================================================
  // Schedule phase
  // ==========================================================================
  // A step ends at the first edge after its start with no engine running.
  // The next start is due G edges after the grant or the power-on request,
  // or G - 1 edges after a step end.
  logic               busy_q;
  logic               began;
  logic               ended;
  logic               step_on_q;
  logic               step_end;
  logic               after_step_q;
  logic               granted_q;
  logic [COUNT_W-1:0] due_q;
  logic               start_due;
  logic               abort_busy;

  assign began      = busy && !busy_q;
  assign ended      = busy_q && !busy;
  assign step_end   = step_on_q && eng_running == '0 && !eng_go;
  assign start_due  = busy && due_q == 1 && !step_on_q;
  assign abort_busy = cmd_abort && busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      step_on_q    <= 1'b0;
      after_step_q <= 1'b0;
      granted_q    <= 1'b0;
      due_q        <= '0;
    end else begin
      busy_q <= busy;
      if (eng_go) step_on_q <= 1'b1;
      else if (step_end) step_on_q <= 1'b0;

      if (began) after_step_q <= 1'b0;
      else if (step_end) after_step_q <= 1'b1;

      if (began) granted_q <= !field;
      else if (count_run) granted_q <= 1'b1;

      if (began && !field) due_q <= G_WAIT - 1'b1;
      else if (count_run) due_q <= G_WAIT;
      else if (step_end) due_q <= G_WAIT - 1'b1;
      else if (eng_go || !busy) due_q <= '0;
      else if (due_q != '0) due_q <= due_q - 1'b1;
    end
  end

  // ==========================================================================
  // Schedule ends
  // ==========================================================================
  localparam integer PH_HOLD = 0;
  localparam integer PH_START = 1;
  localparam integer PH_RUNNING = 2;
  localparam integer PH_STEP_END = 3;
  localparam integer PH_GAP = 4;
  localparam integer PHASES = 5;

  logic [            PHASES-1:0] abort_phase;
  logic [            PHASES-1:0] abort_phase_q;
  logic                          abort_seen_q;
  logic [AST_STC_STEP_IDX_W-1:0] last_step;
  logic [             STEPS-1:0] range;
  logic                          all_ran;
  logic                          last_not_run;
  logic                          crit_left;
  logic                          crit_rose;
  logic                          fault_crit_q;

  assign abort_phase[PH_HOLD] = field && !granted_q && !count_run;
  assign abort_phase[PH_START] = start_due;
  assign abort_phase[PH_RUNNING] = eng_running != '0;
  assign abort_phase[PH_STEP_END] = step_end;
  assign abort_phase[PH_GAP] = after_step_q && !step_on_q && due_q > 1;

  assign range = field ? range_mask(
      field_first, field_last
  ) : range_mask(
      POR_FIRST[3:0], POR_LAST[3:0]
  );
  assign last_step = field ? field_last : POR_LAST[3:0];
  assign all_ran = (range & not_run) == '0;
  assign last_not_run = not_run[last_step];
  assign crit_left = (range & not_run & critical) != '0;
  assign crit_rose = fault_crit && !fault_crit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_phase_q <= '0;
      abort_seen_q  <= 1'b0;
      fault_crit_q  <= 1'b0;
    end else begin
      fault_crit_q <= fault_crit;
      if (began) begin
        abort_phase_q <= '0;
        abort_seen_q  <= 1'b0;
      end else if (abort_busy && !abort_seen_q) begin
        abort_phase_q <= abort_phase;
        abort_seen_q  <= 1'b1;
      end
    end
  end

  cov_end_por_pass :
  cover property (disable iff (!rst_n) ended && !field && pass_flag);

  cov_end_por_fail :
  cover property (disable iff (!rst_n) ended && !field && !pass_flag && !aborted);

  cov_end_por_abort :
  cover property (disable iff (!rst_n) ended && !field && aborted);

  cov_end_field_pass :
  cover property (disable iff (!rst_n) ended && field && pass_flag);

  cov_end_field_fail :
  cover property (disable iff (!rst_n) ended && field && !pass_flag && !aborted && all_ran);

  cov_end_sof :
  cover property (disable iff (!rst_n) ended && !aborted && !no_grant && last_not_run);

  cov_end_missed :
  cover property (disable iff (!rst_n) ended && field && no_grant);

  cov_end_abort_hold :
  cover property (disable iff (!rst_n) ended && aborted && abort_phase_q[PH_HOLD]);

  cov_end_abort_gap :
  cover property (disable iff (!rst_n) ended && aborted && abort_phase_q[PH_GAP]);

  cov_end_abort_start :
  cover property (disable iff (!rst_n) ended && aborted && abort_phase_q[PH_START]);

  cov_end_abort_running :
  cover property (disable iff (!rst_n) ended && aborted && abort_phase_q[PH_RUNNING]);

  cov_end_abort_step_end :
  cover property (disable iff (!rst_n) ended && aborted && abort_phase_q[PH_STEP_END]);

  cov_crit_left_sof :
  cover property (disable iff (!rst_n)
                  ended && !aborted && !no_grant && last_not_run && crit_left && crit_rose);

  cov_crit_left_abort :
  cover property (disable iff (!rst_n) ended && aborted && crit_left && crit_rose);

  // ==========================================================================
  // Requests and collisions
  // ==========================================================================
  cov_req_start :
  cover property (disable iff (!rst_n) start_taken && !timer_req);

  cov_req_timer :
  cover property (disable iff (!rst_n) timer_taken && !cmd_start);

  cov_req_join :
  cover property (disable iff (!rst_n) start_taken && timer_taken);

  cov_start_busy :
  cover property (disable iff (!rst_n) cmd_start && !start_taken && busy);

  cov_start_unreleased :
  cover property (disable iff (!rst_n) cmd_start && !start_taken && !released);

  cov_timer_busy :
  cover property (disable iff (!rst_n) timer_req && !timer_taken && busy);

  cov_timer_unreleased :
  cover property (disable iff (!rst_n) timer_req && !timer_taken && !released);

  cov_start_abort_idle :
  cover property (disable iff (!rst_n) cmd_start && cmd_abort && start_taken);

  cov_start_abort_busy :
  cover property (disable iff (!rst_n) cmd_start && cmd_abort && busy);

  // ==========================================================================
  // Hold handshake
  // ==========================================================================
  logic ack_q;
  logic hold_req_q;
  logic stale_q;
  logic ack_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q      <= 1'b0;
      hold_req_q <= 1'b0;
      stale_q    <= 1'b0;
      ack_drop_q <= 1'b0;
    end else begin
      ack_q      <= ack_seen;
      hold_req_q <= sys_hold_req;
      ack_drop_q <= ack_drop;
      if (began) stale_q <= field && ack_q;
      else if (!busy) stale_q <= 1'b0;
    end
  end

  cov_stale_ack :
  cover property (disable iff (!rst_n) stale_q && sys_hold_req && !hold_req_q);

  cov_grant_at_expire :
  cover property (disable iff (!rst_n) count_run && hold_expire);

  cov_ack_drop :
  cover property (disable iff (!rst_n) ack_drop && !ack_drop_q);

  // ==========================================================================
  // Refusals
  // ==========================================================================
  // The causes are taken from the settings in force before the request edge.
  logic [      4:1] causes;
  logic [      4:1] causes_q;
  logic [STEPS-1:0] field_range;
  logic             request_q;
  logic             refusal;

  assign field_range = range_mask(field_first, field_last);
  assign causes[1]   = field_first > field_last;
  assign causes[2]   = (field_range & ~has_engine) != '0;
  assign causes[3]   = (field_range & ~long_enough) != '0;
  assign causes[4]   = hold_wait == '0;
  assign refusal     = request_q && refused && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      causes_q  <= '0;
    end else begin
      request_q <= start_taken || timer_taken;
      causes_q  <= causes;
    end
  end

  cov_refuse_range :
  cover property (disable iff (!rst_n) refusal && cause == AST_STC_CAUSE_RANGE);

  cov_refuse_no_engine :
  cover property (disable iff (!rst_n) refusal && cause == AST_STC_CAUSE_NO_ENGINE);

  cov_refuse_short :
  cover property (disable iff (!rst_n) refusal && cause == AST_STC_CAUSE_SHORT);

  cov_refuse_no_wait :
  cover property (disable iff (!rst_n) refusal && cause == AST_STC_CAUSE_NO_WAIT);

  cov_refuse_several :
  cover property (disable iff (!rst_n) refusal && $countones(causes_q) > 1);

  // ==========================================================================
  // Flags, interrupt and CLEAR
  // ==========================================================================
  logic clear_q;
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      irq_q   <= 1'b0;
    end else begin
      clear_q <= cmd_clear;
      irq_q   <= irq;
    end
  end

  // A flag still set after a CLEAR was set again at the CLEAR edge.
  cov_clear_meets_set :
  cover property (disable iff (!rst_n)
                  clear_q && (end_flag || missed_flag || ack_drop || fault_crit || fault_noncrit));

  cov_irq_end :
  cover property (disable iff (!rst_n) irq && !irq_q && end_flag && end_ie);

  cov_irq_missed :
  cover property (disable iff (!rst_n) irq && !irq_q && missed_flag && missed_ie);

  // ==========================================================================
  // Start low time of a shared engine
  // ==========================================================================
  // eng_start rises at s and falls at o together with running.
  localparam integer GAP_W = 8;

  logic [   NE-1:0] running_q;
  logic [GAP_W-1:0] low_q     [NE];
  logic [   NE-1:0] reuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      for (int j = 0; j < NE; j++) low_q[j] <= '0;
    end else begin
      running_q <= eng_running;
      for (int j = 0; j < NE; j++) begin
        if (running_q[j] && !eng_running[j]) low_q[j] <= 2;
        else if (low_q[j] != '0 && low_q[j] != '1) low_q[j] <= low_q[j] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NE; j++)
    reuse[j] = !running_q[j] && eng_running[j] && low_q[j] == GAP_W'(G + 1);
  end

  cov_eng_reuse_g :
  cover property (disable iff (!rst_n) reuse != '0);

  // ==========================================================================
  // Reset in every phase
  // ==========================================================================
  // These flops are never reset, so they hold the phase of the last cycle
  // before rst_n fell.
  logic rst_q = 1'b0;
  logic [3:0] reset_phase_q = '0;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n)
      reset_phase_q <= {
        released && !busy,
        busy && after_step_q && !step_on_q,
        step_on_q || eng_running != '0,
        busy && field && !granted_q
      };
  end

  cov_reset_hold :
  cover property (!rst_n && rst_q && reset_phase_q[0]);

  cov_reset_step :
  cover property (!rst_n && rst_q && reset_phase_q[1]);

  cov_reset_gap :
  cover property (!rst_n && rst_q && reset_phase_q[2]);

  cov_reset_released :
  cover property (!rst_n && rst_q && reset_phase_q[3]);

endmodule

bind ast_stc_seq ast_stc_seq_cov #(
    .NE       (NE),
    .G        (G),
    .POR_FIRST(POR_FIRST),
    .POR_LAST (POR_LAST)
) u_seq_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .ack_seen     (ack_seen),
    .step_table   (step_table),
    .has_engine   (has_engine),
    .long_enough  (long_enough),
    .field_first  (field_first),
    .field_last   (field_last),
    .hold_wait    (hold_wait),
    .end_ie       (end_ie),
    .missed_ie    (missed_ie),
    .cmd_start    (cmd_start),
    .cmd_abort    (cmd_abort),
    .cmd_clear    (cmd_clear),
    .start_taken  (start_taken),
    .timer_req    (timer_req),
    .timer_taken  (timer_taken),
    .hold_expire  (hold_expire),
    .eng_go       (eng_go),
    .eng_running  (eng_running),
    .status_seq   (status_seq),
    .end_flag     (end_flag),
    .missed_flag  (missed_flag),
    .results      (results),
    .count_run    (count_run),
    .sys_hold_req (sys_hold_req),
    .fault_crit   (fault_crit),
    .fault_noncrit(fault_noncrit),
    .irq          (irq)
);
