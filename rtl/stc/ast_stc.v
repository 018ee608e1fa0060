// ============================================================================
// ast_stc.v : self-test controller, top level
// ============================================================================

module ast_stc #(
    parameter integer CONFIG = 0
) (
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
    pready,
    pslverr,
    por_go,
    eng_start,
    eng_done,
    eng_pass,
    sys_release,
    sys_hold_req,
    sys_hold_ack,
    done,
    pass,
    fault_crit,
    fault_noncrit,
    irq
);

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"

  localparam integer NE = AST_STC_NE;
  localparam integer REG_W = AST_STC_REG_W;
  localparam integer STRB_W = 4;
  localparam integer PROT_W = 3;
  localparam integer STEPS = AST_STC_STEPS;
  localparam integer STEP_W = AST_STC_STEP_IDX_W;
  localparam integer OUTCOME_W = AST_STC_OUTCOME_W;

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
  input wire [PROT_W-1:0] pprot;
  output wire [REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // engines
  input wire por_go;
  output wire [NE-1:0] eng_start;
  input wire [NE-1:0] eng_done;
  input wire [NE-1:0] eng_pass;

  // functional system
  output wire sys_release;
  output wire sys_hold_req;
  input wire sys_hold_ack;

  // results
  output wire done;
  output wire pass;
  output wire fault_crit;
  output wire fault_noncrit;
  output wire irq;

  // ==========================================================================
  // Configuration check
  // ==========================================================================
  // Verilog-2005 has no elaboration-time error, so a refused row
  // instantiates a module that does not exist and names the fault.
  generate
    if (AST_STC_CFG_OK == 0) begin : g_cfg_refused
      ast_stc_config_row_breaks_a_limit u_refused ();
    end
  endgenerate

  // ==========================================================================
  // Reset and synchronizers
  // ==========================================================================
  wire rst_sync_n;
  wire por_seen;
  wire ack_seen;

  ast_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ast_sync #(
      .WIDTH(1)
  ) u_por_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (por_go),
      .q    (por_seen)
  );

  ast_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (sys_hold_ack),
      .q    (ack_seen)
  );

  assign pready = rst_sync_n;

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire [AST_STC_TABLE_W-1:0] step_table;
  wire [STEPS-1:0] has_engine;
  wire [STEPS-1:0] long_enough;
  wire [STEP_W-1:0] field_first;
  wire [STEP_W-1:0] field_last;
  wire [AST_STC_SHIFT_W-1:0] sched_shift;
  wire [AST_STC_PERIOD_W-1:0] period;
  wire periodic;
  wire periodic_set;
  wire [AST_STC_HOLD_W-1:0] hold_wait;
  wire end_ie;
  wire missed_ie;
  wire cmd_start;
  wire cmd_abort;
  wire cmd_clear;
  wire key_error;
  wire start_taken;
  wire timer_taken;
  wire [AST_STC_STATUS_SEQ_W-1:0] status_seq;
  wire end_flag;
  wire missed_flag;
  wire [REG_W-1:0] results;
  wire [NE*OUTCOME_W-1:0] outcomes;
  wire [NE-1:0] hung;
  wire count_run;
  wire [1:0] count_missed;

  ast_stc_regs #(
      .NE           (NE),
      .G            (AST_STC_G),
      .ACCEPT       (AST_STC_ACCEPT),
      .RST_TABLE    (AST_STC_TABLE),
      .RST_SCHED    (AST_STC_SCHED),
      .RST_PERIOD   (AST_STC_PERIOD),
      .RST_HOLD_WAIT(AST_STC_HOLD_WAIT)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .step_table  (step_table),
      .has_engine  (has_engine),
      .long_enough (long_enough),
      .field_first (field_first),
      .field_last  (field_last),
      .shift       (sched_shift),
      .period      (period),
      .periodic    (periodic),
      .periodic_set(periodic_set),
      .hold_wait   (hold_wait),
      .end_ie      (end_ie),
      .missed_ie   (missed_ie),
      .cmd_start   (cmd_start),
      .cmd_abort   (cmd_abort),
      .cmd_clear   (cmd_clear),
      .key_error   (key_error),
      .start_taken (start_taken),
      .timer_taken (timer_taken),
      .busy        (status_seq[AST_STC_ST_BUSY]),
      .released    (status_seq[AST_STC_ST_RELEASED]),
      .status_seq  (status_seq),
      .end_flag    (end_flag),
      .missed_flag (missed_flag),
      .results     (results),
      .outcomes    (outcomes),
      .hung        (hung),
      .count_run   (count_run),
      .count_missed(count_missed)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire timer_req;
  wire hold_start;
  wire hold_expire;
  wire wd_start;
  wire [AST_STC_TIMEOUT_W-1:0] wd_timeout;
  wire wd_expire;
  wire eng_go;
  wire [NE-1:0] eng_sel;
  wire [NE-1:0] eng_running;

  ast_stc_seq #(
      .NE       (NE),
      .G        (AST_STC_G),
      .POR_FIRST(AST_STC_POR_FIRST),
      .POR_LAST (AST_STC_POR_LAST)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .por_seen     (por_seen),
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
      .key_error    (key_error),
      .start_taken  (start_taken),
      .timer_req    (timer_req),
      .timer_taken  (timer_taken),
      .hold_start   (hold_start),
      .hold_expire  (hold_expire),
      .wd_start     (wd_start),
      .wd_timeout   (wd_timeout),
      .wd_expire    (wd_expire),
      .eng_go       (eng_go),
      .eng_sel      (eng_sel),
      .eng_running  (eng_running),
      .outcomes     (outcomes),
      .status_seq   (status_seq),
      .end_flag     (end_flag),
      .missed_flag  (missed_flag),
      .results      (results),
      .count_run    (count_run),
      .count_missed (count_missed),
      .sys_hold_req (sys_hold_req),
      .sys_release  (sys_release),
      .done         (done),
      .pass         (pass),
      .fault_crit   (fault_crit),
      .fault_noncrit(fault_noncrit),
      .irq          (irq)
  );

  // ==========================================================================
  // Timers
  // ==========================================================================
  ast_stc_timer #(
      .RST_PERIOD  (AST_STC_PERIOD),
      .RST_PERIODIC(AST_STC_SCHED[AST_STC_SCHED_PERIODIC])
  ) u_timer (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .shift       (sched_shift),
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
  // Engine ports
  // ==========================================================================
  // SEEN and the synchronized done of each port drive no logic. They are
  // kept as nets for the bound checkers and the waveforms.
  wire [NE-1:0] eng_seen;
  wire [NE-1:0] eng_done_seen;

  genvar engine;
  generate
    for (engine = 0; engine < NE; engine = engine + 1) begin : g_engine
      ast_stc_engine #(
          .ACCEPT(AST_STC_ACCEPT)
      ) u_engine (
          .clk      (clk),
          .rst_n    (rst_sync_n),
          .eng_done (eng_done[engine]),
          .eng_pass (eng_pass[engine]),
          .go       (eng_go),
          .sel      (eng_sel[engine]),
          .expire   (wd_expire),
          .eng_start(eng_start[engine]),
          .running  (eng_running[engine]),
          .outcome  (outcomes[engine*OUTCOME_W+:OUTCOME_W]),
          .hung     (hung[engine]),
          .seen     (eng_seen[engine]),
          .done_seen(eng_done_seen[engine])
      );
    end
  endgenerate

endmodule
