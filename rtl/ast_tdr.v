// ============================================================================
// ast_tdr.v : serial test data register, tck side
// ============================================================================

module ast_tdr (
    tck,
    trst_n,
    core_rst_n,
    tdr_sel,
    tdr_capture,
    tdr_shift,
    tdr_update,
    tdi,
    tdo,
    req_toggle,
    cmd_write,
    cmd_addr,
    cmd_wdata,
    ack_toggle,
    rsp_rdata,
    rsp_err
);

  `include "ast_defs.vh"

  localparam integer WORD_LSB = 2;
  localparam integer TDR_W = 44;
  localparam integer CMD_W = 43;

  // command fields
  localparam integer CMD_DATA_LSB = 0;
  localparam integer CMD_ADDR_LSB = 32;
  localparam integer CMD_WRITE_BIT = 42;
  localparam integer CMD_ISSUE_BIT = 43;

  // result fields
  localparam integer RES_VALID_BIT = 32;
  localparam integer RES_NOT_READY_BIT = 33;
  localparam integer RES_OVERRUN_BIT = 34;
  localparam integer RES_CORE_RESET_BIT = 35;
  localparam integer RES_ERROR_BIT = 36;

  input wire tck;
  input wire trst_n;
  input wire core_rst_n;
  input wire tdr_sel;
  input wire tdr_capture;
  input wire tdr_shift;
  input wire tdr_update;
  input wire tdi;
  output wire tdo;
  output wire req_toggle;
  output wire cmd_write;
  output wire [AST_PADDR_W-1:WORD_LSB] cmd_addr;
  output wire [AST_REG_W-1:0] cmd_wdata;
  input wire ack_toggle;
  input wire [AST_REG_W-1:0] rsp_rdata;
  input wire rsp_err;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // The handshake is reset by the clk side's reset only, which reaches both
  // halves at the same instant, so both toggles restart from 0 together and a
  // trst_n pulse neither cancels nor repeats an issued command.
  wire tdr_rst_n;
  wire core_up;

  ast_reset_sync u_tck_reset (
      .clk       (tck),
      .rst_n     (trst_n),
      .rst_sync_n(tdr_rst_n)
  );

  ast_reset_sync u_core_reset (
      .clk       (tck),
      .rst_n     (core_rst_n),
      .rst_sync_n(core_up)
  );

  wire link_rst_n = core_up;

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Either reset can clear its flops at a tck edge, and the clear reaches
  // them at slightly different times. Every decision that crosses between
  // the trst_n flops and the handshake flops is therefore taken by one flop,
  // and the others follow that flop one edge later.
  wire ack_sync;

  ast_sync u_ack_sync (
      .clk  (tck),
      .rst_n(link_rst_n),
      .d    (ack_toggle),
      .q    (ack_sync)
  );

  reg req_q;
  reg pending_q;
  reg complete_q;
  reg [CMD_W-1:0] cmd_q;
  reg [TDR_W-1:0] shift_q;
  reg command_q;
  reg issue_q;
  reg load_q;

  // busy from Update-DR until VALID is set
  wire pending = req_q ^ ack_sync;
  wire busy = issue_q | pending | pending_q | complete_q | load_q;
  wire not_ready = ~core_up | busy;

  wire capture = tdr_sel & tdr_capture;
  wire shift = tdr_sel & tdr_shift;
  wire update = tdr_sel & tdr_update;
  wire command = update & shift_q[CMD_ISSUE_BIT];
  wire take = command & ~not_ready;
  wire drop = command_q & ~issue_q;
  wire complete = pending_q & ~pending;

  always @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) begin
      command_q <= 1'b0;
      issue_q <= 1'b0;
      load_q <= 1'b0;
    end else begin
      command_q <= command;
      issue_q <= take;
      load_q <= complete_q & ~load_q;
    end
  end

  // A taken command is loaded at Update-DR, and its request toggles one edge
  // later, so a trst_n that clears the shift register at that edge clears
  // issue_q too and no partly cleared command is requested. The command is
  // held until the next take, which waits for VALID, so it needs no reset.
  always @(posedge tck) begin
    if (take) cmd_q <= shift_q[CMD_W-1:0];
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================
  // complete_q holds a completion until load_q takes it, also across trst_n.
  always @(posedge tck or negedge link_rst_n) begin
    if (!link_rst_n) begin
      req_q <= 1'b0;
      pending_q <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      if (issue_q) req_q <= ~req_q;
      pending_q  <= pending;
      complete_q <= complete | (complete_q & ~load_q);
    end
  end

  assign req_toggle = req_q;
  assign cmd_write  = cmd_q[CMD_WRITE_BIT];
  assign cmd_addr   = cmd_q[CMD_ADDR_LSB+:AST_PADDR_W-WORD_LSB];
  assign cmd_wdata  = cmd_q[CMD_DATA_LSB+:AST_REG_W];

  // ==========================================================================
  // Result and sticky bits
  // ==========================================================================
  reg valid_q;
  reg error_q;
  reg [AST_REG_W-1:0] rdata_q;
  reg overrun_q;
  reg core_reset_q;

  always @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) begin
      valid_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= {AST_REG_W{1'b0}};
    end else begin
      if (issue_q) valid_q <= 1'b0;
      else if (load_q) valid_q <= 1'b1;
      if (load_q) begin
        error_q <= rsp_err;
        rdata_q <= rsp_rdata;
      end
    end
  end

  // a capture clears what it shows, an event at the same edge is kept
  always @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) begin
      overrun_q <= 1'b0;
      core_reset_q <= 1'b0;
    end else begin
      overrun_q <= drop | (overrun_q & ~capture);
      core_reset_q <= ~core_up | (core_reset_q & ~capture);
    end
  end

  // ==========================================================================
  // Shift register
  // ==========================================================================
  wire [TDR_W-1:0] result;

  assign result[RES_VALID_BIT-1:0] = rdata_q;
  assign result[RES_VALID_BIT] = valid_q;
  assign result[RES_NOT_READY_BIT] = not_ready;
  assign result[RES_OVERRUN_BIT] = overrun_q;
  assign result[RES_CORE_RESET_BIT] = core_reset_q | ~core_up;
  assign result[RES_ERROR_BIT] = error_q;
  assign result[TDR_W-1:RES_ERROR_BIT+1] = {(TDR_W - RES_ERROR_BIT - 1) {1'b0}};

  always @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) begin
      shift_q <= {TDR_W{1'b0}};
    end else if (capture) begin
      shift_q <= result;
    end else if (shift) begin
      shift_q <= {tdi, shift_q[TDR_W-1:1]};
    end
  end

  assign tdo = shift_q[0];

endmodule
