// ============================================================================
// ast_reg_command.v : CTRL commands, pending start and clear registers
// ============================================================================

module ast_reg_command #(
    parameter integer NUM_PORTS = 1
) (
    clk,
    rst_n,
    bus_valid,
    bus_write,
    lane0_data,
    lane0_strb,
    sel_ctrl,
    sel_config,
    sel_blocked,
    sel_fail_pop,
    sel_count_clear,
    por_start,
    st_busy,
    check_err_base,
    check_err_base_tr,
    check_rerun_ok,
    check_transp_ok,
    check_tr_size_ok,
    cmd_start,
    cmd_abort,
    cmd_continue,
    cmd_mode,
    cmd_transparent,
    cmd_start_err,
    start_access,
    start_kept,
    abort_access,
    abort_kept,
    continue_access,
    start_err_access,
    start_err_kept,
    start_pending,
    mode_q,
    transp_q,
    head_valid,
    pop,
    blocked,
    blocked_q,
    count_clear
);

  `include "ast_defs.vh"

  localparam integer LANE_W = 8;

  // CTRL fields
  localparam integer CTRL_START_BIT = 0;
  localparam integer CTRL_ABORT_BIT = 1;
  localparam integer CTRL_CONTINUE_BIT = 2;
  localparam integer CTRL_MODE_LSB = 4;
  localparam integer CTRL_TRANSP_BIT = 6;
  localparam [1:0] MODE_REFUSED = 2'd3;

  // edges after a configuration write until its check is complete
  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_EDGES = 2'd2;

  // ports that exist in this cluster
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register bus
  input wire bus_valid;
  input wire bus_write;
  // every command and clear bit sits in byte lane 0
  input wire [LANE_W-1:0] lane0_data;
  input wire lane0_strb;
  input wire sel_ctrl;
  input wire sel_config;
  input wire sel_blocked;
  input wire sel_fail_pop;
  input wire sel_count_clear;

  // start requests and the check
  input wire por_start;
  input wire st_busy;
  input wire [AST_ERR_W-1:0] check_err_base;
  input wire [AST_ERR_W-1:0] check_err_base_tr;
  input wire check_rerun_ok;
  input wire check_transp_ok;
  input wire check_tr_size_ok;

  // commands
  output wire cmd_start;
  output wire cmd_abort;
  output wire cmd_continue;
  output wire [1:0] cmd_mode;
  output wire cmd_transparent;
  output reg [AST_ERR_W-1:0] cmd_start_err;
  // the commands split by whether the bus access takes place, for bus_valid to
  // select last in the sequencer
  output wire start_access;
  output wire start_kept;
  output wire abort_access;
  output wire abort_kept;
  output wire continue_access;
  output wire [AST_ERR_W-1:0] start_err_access;
  output wire [AST_ERR_W-1:0] start_err_kept;
  output wire start_pending;
  output reg [1:0] mode_q;
  output reg transp_q;

  // fail FIFO, collars and counters
  input wire head_valid;
  output wire pop;
  input wire [AST_MAX_PORTS-1:0] blocked;
  output reg [AST_MAX_PORTS-1:0] blocked_q;
  output wire count_clear;

  // ==========================================================================
  // Write qualification
  // ==========================================================================
  wire write_access = bus_valid & bus_write;
  wire ctrl_write_field = bus_write & sel_ctrl & lane0_strb;
  wire ctrl_write = bus_valid & ctrl_write_field;

  // ==========================================================================
  // Check settling
  // ==========================================================================
  // Every configuration write accepted without pslverr restarts the
  // two-stage check, whatever its strobes.
  // The count is the number of edges still to come before the check of the
  // last write is complete, and it is 0 after reset, because the check
  // registers reset to the check of the reset configuration.
  reg [SETTLE_W-1:0] settle_q;
  reg pending_q;

  wire config_field = bus_write & sel_config & ~st_busy & ~pending_q;
  wire config_taken = bus_valid & config_field;
  wire check_settled = (settle_q == {SETTLE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= {SETTLE_W{1'b0}};
    else if (config_taken) settle_q <= SETTLE_EDGES;
    else if (!check_settled) settle_q <= settle_q - 1'b1;
  end

  // ==========================================================================
  // CTRL and commands
  // ==========================================================================
  reg por_sample_q;

  // MODE and TRANSPARENT keep their values while busy
  wire ctrl_fields_field = ctrl_write_field & ~st_busy;
  wire ctrl_fields_write = bus_valid & ctrl_fields_field;
  wire [1:0] mode_written = lane0_data[CTRL_MODE_LSB+:2];
  wire transp_written = lane0_data[CTRL_TRANSP_BIT];
  wire [1:0] mode_next = ctrl_fields_write ? mode_written : mode_q;
  wire transp_next = ctrl_fields_write ? transp_written : transp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= AST_MODE_NORMAL;
      transp_q     <= 1'b0;
      por_sample_q <= 1'b0;
    end else begin
      mode_q       <= mode_next;
      transp_q     <= transp_next;
      por_sample_q <= por_start;
    end
  end

  // An ABORT written while a start is pending is held, and acts in the cycle
  // after the start edge as if written then. It is dropped if the start was
  // refused, because the block is then not busy.
  reg abort_held_q;

  wire abort_written = ctrl_write & lane0_data[CTRL_ABORT_BIT];
  wire write_start = ctrl_write & lane0_data[CTRL_START_BIT];
  wire write_abort = abort_written | abort_held_q;
  wire por_rise = por_start & ~por_sample_q;

  // Of the command bits written together, ABORT alone acts when busy and
  // START alone when idle. A write and a por_start rise make one request.
  wire start_request = (write_start & ~(st_busy & write_abort)) | por_rise;

  // An idle request waits while the check is incomplete, including a
  // por_start rise at the edge of a configuration write. A request while busy
  // goes to the sequencer at once to be refused. bus_valid arrives late, so
  // it only selects between the two precomputed start pulses.
  wire may_start = st_busy | check_settled;
  wire fire_pending = pending_q & check_settled;
  wire write_start_field = ctrl_write_field & lane0_data[CTRL_START_BIT] &
      ~(st_busy & (lane0_data[CTRL_ABORT_BIT] | abort_held_q));
  wire start_with_access = fire_pending | (may_start & (write_start_field |
      (por_rise & ~config_field)));
  wire start_without_access = fire_pending | (may_start & por_rise);
  wire request_now = start_request & (st_busy | (check_settled & ~config_taken));
  wire pending_next = pending_q ? ~check_settled : (start_request & ~request_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      abort_held_q <= 1'b0;
    end else begin
      pending_q    <= pending_next;
      abort_held_q <= pending_q & write_abort;
    end
  end

  // ABORT and CONTINUE as they are with and without the access
  wire abort_field = ctrl_write_field & lane0_data[CTRL_ABORT_BIT];
  wire continue_field = ctrl_write_field & lane0_data[CTRL_CONTINUE_BIT];

  assign abort_access = (abort_field | abort_held_q) & st_busy;
  assign abort_kept = abort_held_q & st_busy;
  assign continue_access = continue_field & st_busy & ~(abort_field | abort_held_q);
  assign start_access = start_with_access;
  assign start_kept = start_without_access;

  assign start_pending = pending_q;
  assign cmd_start = bus_valid ? start_access : start_kept;
  assign cmd_abort = bus_valid ? abort_access : abort_kept;
  assign cmd_continue = bus_valid & continue_access;
  assign cmd_mode = mode_next;
  assign cmd_transparent = transp_next;

  // start code for the written and for the kept MODE and TRANSPARENT
  function [AST_ERR_W-1:0] start_code;
    input [1:0] mode;
    input transp;
    input [AST_ERR_W-1:0] base_march;
    input [AST_ERR_W-1:0] base_transp;
    input rerun_ok;
    input transp_ok;
    reg [AST_ERR_W-1:0] base;
    begin
      base = transp ? base_transp : base_march;
      if (base != AST_ERR_NONE) start_code = base;
      else if (mode == MODE_REFUSED || (transp && mode != AST_MODE_NORMAL) ||
               (mode == AST_MODE_RERUN && !rerun_ok))
        start_code = AST_ERR_MODE;
      else if (transp && !transp_ok) start_code = AST_ERR_TRANSP;
      else start_code = AST_ERR_NONE;
    end
  endfunction

  wire transp_ready = check_transp_ok & check_tr_size_ok;
  wire [AST_ERR_W-1:0] start_code_written = start_code(
      mode_written, transp_written, check_err_base, check_err_base_tr, check_rerun_ok, transp_ready
  );
  wire [AST_ERR_W-1:0] start_code_kept = start_code(
      mode_q, transp_q, check_err_base, check_err_base_tr, check_rerun_ok, transp_ready
  );

  // bus_valid selects last, between codes that come from flops alone
  wire [AST_ERR_W-1:0] start_code_access = ctrl_fields_field ? start_code_written : start_code_kept;

  assign start_err_access = start_code_access;
  assign start_err_kept   = start_code_kept;

  always @(*) begin
    cmd_start_err = bus_valid ? start_err_access : start_err_kept;
  end

  // ==========================================================================
  // BLOCKED, FAIL_POP and COUNT_CLEAR
  // ==========================================================================
  wire [AST_MAX_PORTS-1:0] blocked_clear =
      (write_access & sel_blocked & lane0_strb) ? lane0_data[AST_MAX_PORTS-1:0] : {AST_MAX_PORTS{1'b0}};

  // a blocked pulse at the clearing edge stays recorded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocked_q <= {AST_MAX_PORTS{1'b0}};
    else blocked_q <= ((blocked_q & ~blocked_clear) | blocked) & EXIST_PORTS;
  end

  assign pop = write_access & sel_fail_pop & lane0_strb & lane0_data[0] & head_valid;
  assign count_clear = write_access & sel_count_clear & lane0_strb & lane0_data[0];

endmodule
