// ============================================================================
// ast_psn_repair_host.v : repair host registers, commands and spare pins
// ============================================================================

module ast_psn_repair_host (
    clk,
    rst_n,
    reg_wr,
    reg_bcast,
    reg_rd,
    reg_idx,
    reg_wdata,
    reg_rdata,
    fail_valid,
    fail_addr,
    fail_bits,
    rep_row_en,
    rep_row_addr,
    rep_col_en,
    rep_col_io
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  // The identifier is fixed by position and read nowhere in the host.
  // verilator lint_off UNUSEDPARAM
  parameter integer NODE_ID = 1;
  // verilator lint_on UNUSEDPARAM
  parameter [AST_PSN_DESC_W-1:0] DESC = ast_psn_repair_desc(16, 1, 4, 1, 1);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam integer ROWS = ast_psn_rows(DESC);
  localparam integer COLS = ast_psn_cols(DESC);
  localparam integer WIDTH = ast_psn_width(DESC);
  localparam integer ROW_W = ast_psn_row_w(DESC);
  localparam integer IO_W = ast_psn_io_w(DESC);
  localparam integer CMUX_LOG2 = ast_psn_cmux_log2(DESC);
  localparam integer REP_W = ast_psn_rw(DESC);
  localparam integer ROW_FIELD_W = 1 + ROW_W;
  localparam integer IO_FIELD_W = 1 + IO_W;
  localparam integer IO_BASE = ROWS * ROW_FIELD_W;
  localparam integer LO_W = (REP_W < AST_PSN_REG_W) ? REP_W : AST_PSN_REG_W;
  localparam integer SLOTS = AST_PSN_SPARES;
  localparam integer CMD_W = 4;

  localparam [AST_PSN_REG_W-1:0] ID_VALUE = {
    AST_PSN_ID_TAG,
    AST_PSN_ID_KIND_REPAIR,
    1'b0,
    WIDTH[6:0],
    IO_W[2:0],
    ROW_W[4:0],
    COLS[1:0],
    ROWS[1:0]
  };

  localparam [AST_PSN_EVENT_COUNT_W-1:0] COUNT_MAX = {AST_PSN_EVENT_COUNT_W{1'b1}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register interface
  input wire reg_wr;
  input wire reg_bcast;
  // reads have no side effect, so the snapshot strobe is not needed
  // verilator lint_off UNUSEDSIGNAL
  input wire reg_rd;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AST_PSN_IDX_W-1:0] reg_idx;
  input wire [AST_PSN_REG_W-1:0] reg_wdata;
  output reg [AST_PSN_REG_W-1:0] reg_rdata;

  // fail events, bits at or above WIDTH and rows above the memory ignored
  input wire fail_valid;
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PSN_ADDR_W-1:0] fail_addr;
  input wire [AST_PSN_DATA_W-1:0] fail_bits;
  // verilator lint_on UNUSEDSIGNAL

  // spare-select pins
  output reg [SLOTS-1:0] rep_row_en;
  output reg [SLOTS*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  output reg [SLOTS-1:0] rep_col_en;
  output reg [SLOTS*AST_PSN_IO_IDX_W-1:0] rep_col_io;

  // ==========================================================================
  // Register writes
  // ==========================================================================
  // A broadcast below index 16 belongs to the scan hosts and is dropped
  // without a flag.
  wire write_take = reg_wr && !(reg_bcast && !reg_idx[AST_PSN_IDX_W-1]);

  wire ctrl_write = write_take && (reg_idx == AST_PSN_R_RH_CTRL);
  wire cmd_write = write_take && (reg_idx == AST_PSN_R_RH_CMD);
  wire rep_lo_write = write_take && (reg_idx == AST_PSN_R_RH_REP_LO);
  wire rep_hi_write = write_take && (reg_idx == AST_PSN_R_RH_REP_HI);
  wire load_lo_write = write_take && (reg_idx == AST_PSN_R_RH_LOAD_LO);
  wire load_hi_write = write_take && (reg_idx == AST_PSN_R_RH_LOAD_HI);

  wire write_bad = write_take && !ctrl_write && !cmd_write && !rep_lo_write && !rep_hi_write &&
      !load_lo_write && !load_hi_write;

  // ==========================================================================
  // Commands
  // ==========================================================================
  wire [CMD_W-1:0] cmd_bits = reg_wdata[CMD_W-1:0];
  wire cmd_multi = |(cmd_bits & (cmd_bits - 1'b1));
  wire cmd_bad = cmd_write && (cmd_multi || (|reg_wdata[AST_PSN_REG_W-1:CMD_W]));
  wire cmd_ok = cmd_write && !cmd_bad;

  wire cmd_clear = cmd_ok && cmd_bits[AST_PSN_RHCMD_CLEAR];
  wire cmd_transfer = cmd_ok && cmd_bits[AST_PSN_RHCMD_TRANSFER];
  wire cmd_load_clear = cmd_ok && cmd_bits[AST_PSN_RHCMD_LOAD_CLEAR];
  wire cmd_apply = cmd_ok && cmd_bits[AST_PSN_RHCMD_APPLY];

  // ==========================================================================
  // Control and status flags
  // ==========================================================================
  reg enable_q;
  reg transfer_err_q;
  reg write_err_q;
  reg cmd_err_q;

  wire unrepairable_ss;
  wire transfer_refused = cmd_transfer && unrepairable_ss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      transfer_err_q <= 1'b0;
      write_err_q    <= 1'b0;
      cmd_err_q      <= 1'b0;
    end else begin
      if (ctrl_write) enable_q <= reg_wdata[AST_PSN_RHC_ENABLE];

      if (cmd_clear) begin
        transfer_err_q <= 1'b0;
        write_err_q    <= 1'b0;
        cmd_err_q      <= 1'b0;
      end else begin
        if (transfer_refused) transfer_err_q <= 1'b1;
        if (write_bad) write_err_q <= 1'b1;
        if (cmd_bad) cmd_err_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fail event input stage
  // ==========================================================================
  wire event_take = fail_valid && enable_q;

  reg event_valid_es;
  reg [ROW_W-1:0] event_row_es;
  reg [WIDTH-1:0] event_bits_es;

  // Row and bits load in every cycle and only event_valid_es marks an event,
  // so the fail_valid pin enables no data flop and its fan-out stays small.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_es <= 1'b0;
      event_row_es   <= {ROW_W{1'b0}};
      event_bits_es  <= {WIDTH{1'b0}};
    end else begin
      event_valid_es <= event_take;
      event_row_es   <= fail_addr[CMUX_LOG2+:ROW_W];
      event_bits_es  <= fail_bits[WIDTH-1:0];
    end
  end

  // ==========================================================================
  // Event count and clean flag
  // ==========================================================================
  // These follow the analyzer one stage behind, so they change with the
  // solution. CLEAR drops the events still in the candidate and analysis
  // stages.
  reg event_valid_cs;
  reg event_failing_cs;
  reg event_valid_as;
  reg event_failing_as;
  reg clean_ss;
  reg [AST_PSN_EVENT_COUNT_W-1:0] count_ss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_cs   <= 1'b0;
      event_failing_cs <= 1'b0;
      event_valid_as   <= 1'b0;
      event_failing_as <= 1'b0;
      clean_ss         <= 1'b1;
      count_ss         <= {AST_PSN_EVENT_COUNT_W{1'b0}};
    end else if (cmd_clear) begin
      event_valid_cs   <= 1'b0;
      event_failing_cs <= 1'b0;
      event_valid_as   <= 1'b0;
      event_failing_as <= 1'b0;
      clean_ss         <= 1'b1;
      count_ss         <= {AST_PSN_EVENT_COUNT_W{1'b0}};
    end else begin
      event_valid_cs   <= event_valid_es;
      event_failing_cs <= event_valid_es && (|event_bits_es);
      event_valid_as   <= event_valid_cs;
      event_failing_as <= event_failing_cs;
      if (event_failing_as) clean_ss <= 1'b0;
      if (event_valid_as && count_ss != COUNT_MAX) count_ss <= count_ss + 1'b1;
    end
  end

  // ==========================================================================
  // Repair and load registers
  // ==========================================================================
  reg [REP_W-1:0] rep_q;
  reg [REP_W-1:0] load_q;
  reg [LO_W-1:0] rep_lo_q;
  reg [LO_W-1:0] load_lo_q;

  wire [REP_W-1:0] solution_ss;
  // only the low REP_W bits of a joined word are kept
  // verilator lint_off UNUSEDSIGNAL
  wire [2*AST_PSN_REG_W-1:0] rep_joined = {reg_wdata, {(AST_PSN_REG_W - LO_W) {1'b0}}, rep_lo_q};
  wire [2*AST_PSN_REG_W-1:0] load_joined = {reg_wdata, {(AST_PSN_REG_W - LO_W) {1'b0}}, load_lo_q};
  // verilator lint_on UNUSEDSIGNAL

  wire rep_change = rep_hi_write || cmd_apply || (cmd_transfer && !unrepairable_ss);
  wire [REP_W-1:0] rep_next = rep_hi_write ? rep_joined[REP_W-1:0] :
      cmd_apply ? load_q : solution_ss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_q     <= {REP_W{1'b0}};
      load_q    <= {REP_W{1'b0}};
      rep_lo_q  <= {LO_W{1'b0}};
      load_lo_q <= {LO_W{1'b0}};
    end else begin
      if (rep_lo_write) rep_lo_q <= reg_wdata[LO_W-1:0];
      if (load_lo_write) load_lo_q <= reg_wdata[LO_W-1:0];
      if (rep_change) rep_q <= rep_next;
      if (load_hi_write) load_q <= load_joined[REP_W-1:0];
      else if (cmd_load_clear) load_q <= {REP_W{1'b0}};
    end
  end

  // ==========================================================================
  // Spare-select pins
  // ==========================================================================
  // The pins are their own flops, loaded with the repair register at the same
  // edge, so every pin leaves a register and a disabled spare drives zeros.
  reg [SLOTS-1:0] pin_row_en;
  reg [SLOTS*AST_PSN_ROW_ADDR_W-1:0] pin_row_addr;
  reg [SLOTS-1:0] pin_col_en;
  reg [SLOTS*AST_PSN_IO_IDX_W-1:0] pin_col_io;
  integer slot;

  always @(*) begin
    pin_row_en   = {SLOTS{1'b0}};
    pin_row_addr = {(SLOTS * AST_PSN_ROW_ADDR_W) {1'b0}};
    pin_col_en   = {SLOTS{1'b0}};
    pin_col_io   = {(SLOTS * AST_PSN_IO_IDX_W) {1'b0}};
    for (slot = 0; slot < ROWS; slot = slot + 1) begin
      if (rep_next[slot*ROW_FIELD_W]) begin
        pin_row_en[slot] = 1'b1;
        pin_row_addr[slot*AST_PSN_ROW_ADDR_W+:ROW_W] = rep_next[slot*ROW_FIELD_W+1+:ROW_W];
      end
    end
    for (slot = 0; slot < COLS; slot = slot + 1) begin
      if (rep_next[IO_BASE+slot*IO_FIELD_W]) begin
        pin_col_en[slot] = 1'b1;
        pin_col_io[slot*AST_PSN_IO_IDX_W+:IO_W] = rep_next[IO_BASE+slot*IO_FIELD_W+1+:IO_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_row_en   <= {SLOTS{1'b0}};
      rep_row_addr <= {(SLOTS * AST_PSN_ROW_ADDR_W) {1'b0}};
      rep_col_en   <= {SLOTS{1'b0}};
      rep_col_io   <= {(SLOTS * AST_PSN_IO_IDX_W) {1'b0}};
    end else if (rep_change) begin
      rep_row_en   <= pin_row_en;
      rep_row_addr <= pin_row_addr;
      rep_col_en   <= pin_col_en;
      rep_col_io   <= pin_col_io;
    end
  end

  // ==========================================================================
  // Redundancy analyzer
  // ==========================================================================
  wire [1:0] rows_used_ss;
  wire [1:0] ios_used_ss;

  ast_psn_bira #(
      .ROWS (ROWS),
      .COLS (COLS),
      .ROW_W(ROW_W),
      .IO_W (IO_W),
      .WIDTH(WIDTH)
  ) u_bira (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (cmd_clear),
      .repair_word    (rep_q),
      .event_valid_es (event_valid_es),
      .event_row_es   (event_row_es),
      .event_bits_es  (event_bits_es),
      .solution_ss    (solution_ss),
      .rows_used_ss   (rows_used_ss),
      .ios_used_ss    (ios_used_ss),
      .unrepairable_ss(unrepairable_ss)
  );

  // ==========================================================================
  // Register reads
  // ==========================================================================
  wire [2*AST_PSN_REG_W-1:0] rep_wide = {{(2 * AST_PSN_REG_W - REP_W) {1'b0}}, rep_q};
  wire [2*AST_PSN_REG_W-1:0] load_wide = {{(2 * AST_PSN_REG_W - REP_W) {1'b0}}, load_q};
  wire [2*AST_PSN_REG_W-1:0] solution_wide = {{(2 * AST_PSN_REG_W - REP_W) {1'b0}}, solution_ss};

  reg  [  AST_PSN_REG_W-1:0] status;

  always @(*) begin
    status = {AST_PSN_REG_W{1'b0}};
    status[AST_PSN_RHS_CLEAN] = clean_ss;
    status[AST_PSN_RHS_REPAIRABLE] = !unrepairable_ss;
    status[AST_PSN_RHS_UNREPAIRABLE] = unrepairable_ss;
    status[AST_PSN_RHS_ANALYZING] = enable_q;
    status[AST_PSN_RHS_TRANSFER] = transfer_err_q;
    status[AST_PSN_RHS_WRITE] = write_err_q;
    status[AST_PSN_RHS_CMD] = cmd_err_q;
    status[AST_PSN_RHS_ROWS_LSB+:2] = rows_used_ss;
    status[AST_PSN_RHS_COLS_LSB+:2] = ios_used_ss;
    status[AST_PSN_RHS_COUNT_LSB+:AST_PSN_EVENT_COUNT_W] = count_ss;
  end

  always @(*) begin
    case (reg_idx)
      AST_PSN_R_RH_ID:      reg_rdata = ID_VALUE;
      AST_PSN_R_RH_CTRL:    reg_rdata = {{(AST_PSN_REG_W - 1) {1'b0}}, enable_q};
      AST_PSN_R_RH_STATUS:  reg_rdata = status;
      AST_PSN_R_RH_SOL_LO:  reg_rdata = solution_wide[0+:AST_PSN_REG_W];
      AST_PSN_R_RH_SOL_HI:  reg_rdata = solution_wide[AST_PSN_REG_W+:AST_PSN_REG_W];
      AST_PSN_R_RH_REP_LO:  reg_rdata = rep_wide[0+:AST_PSN_REG_W];
      AST_PSN_R_RH_REP_HI:  reg_rdata = rep_wide[AST_PSN_REG_W+:AST_PSN_REG_W];
      AST_PSN_R_RH_LOAD_LO: reg_rdata = load_wide[0+:AST_PSN_REG_W];
      AST_PSN_R_RH_LOAD_HI: reg_rdata = load_wide[AST_PSN_REG_W+:AST_PSN_REG_W];
      default:              reg_rdata = {AST_PSN_REG_W{1'b0}};
    endcase
  end

endmodule
