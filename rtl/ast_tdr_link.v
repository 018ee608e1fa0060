// ============================================================================
// ast_tdr_link.v : serial test data register, clk side
// ============================================================================

module ast_tdr_link (
    clk,
    rst_n,
    req_toggle,
    cmd_write,
    cmd_addr,
    cmd_wdata,
    ack_toggle,
    rsp_rdata,
    rsp_err,
    tdr_req,
    tdr_write,
    tdr_addr,
    tdr_wdata,
    tdr_write_next,
    tdr_addr_next,
    tdr_wdata_next,
    tdr_grant,
    bus_rdata,
    bus_err
);

  `include "ast_defs.vh"

  localparam integer WORD_LSB = 2;

  input wire clk;
  input wire rst_n;
  input wire req_toggle;
  input wire cmd_write;
  input wire [AST_PADDR_W-1:WORD_LSB] cmd_addr;
  input wire [AST_REG_W-1:0] cmd_wdata;
  output wire ack_toggle;
  output wire [AST_REG_W-1:0] rsp_rdata;
  output wire rsp_err;
  output wire tdr_req;
  output wire tdr_write;
  output wire [AST_PADDR_W-1:WORD_LSB] tdr_addr;
  output wire [AST_REG_W-1:0] tdr_wdata;
  output wire tdr_write_next;
  output wire [AST_PADDR_W-1:WORD_LSB] tdr_addr_next;
  output wire [AST_REG_W-1:0] tdr_wdata_next;
  input wire tdr_grant;
  input wire [AST_REG_W-1:0] bus_rdata;
  input wire bus_err;

  // ==========================================================================
  // Request detection
  // ==========================================================================
  // The handshake half is reset by rst_n only. The tck side clears its half
  // from the same reset at the same instant, and trst_n leaves both alone.
  wire req_sync;

  ast_sync u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_toggle),
      .q    (req_sync)
  );

  reg  seen_q;
  reg  ack_q;
  reg  busy_q;

  wire take = (req_sync ^ seen_q) & ~busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      ack_q  <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      if (take) seen_q <= req_sync;
      if (tdr_grant) ack_q <= ~ack_q;
      if (take) busy_q <= 1'b1;
      else if (tdr_grant) busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Command and response registers
  // ==========================================================================
  // The command is stable from the request toggle until the acknowledge, so
  // it is sampled once here. Both registers are data and carry no reset.
  reg write_q;
  reg [AST_PADDR_W-1:WORD_LSB] addr_q;
  reg [AST_REG_W-1:0] wdata_q;
  reg [AST_REG_W-1:0] rdata_q;
  reg err_q;

  always @(posedge clk) begin
    if (take) begin
      write_q <= cmd_write;
      addr_q  <= cmd_addr;
      wdata_q <= cmd_wdata;
    end
    if (tdr_grant) begin
      rdata_q <= bus_rdata;
      err_q   <= bus_err;
    end
  end

  assign tdr_req = busy_q;
  assign tdr_write = write_q;
  assign tdr_addr = addr_q;
  assign tdr_wdata = wdata_q;

  // command after this edge, for the register bus flops
  assign tdr_write_next = take ? cmd_write : write_q;
  assign tdr_addr_next = take ? cmd_addr : addr_q;
  assign tdr_wdata_next = take ? cmd_wdata : wdata_q;
  assign ack_toggle = ack_q;
  assign rsp_rdata = rdata_q;
  assign rsp_err = err_q;

endmodule
