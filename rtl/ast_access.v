// ============================================================================
// ast_access.v : APB4 completer onto the register bus
// ============================================================================

module ast_access (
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
    rst_done,
    bus_valid,
    bus_write,
    bus_addr,
    bus_wdata,
    bus_strb,
    bus_rdata,
    bus_err,
    tdr_req,
    tdr_write,
    tdr_addr,
    tdr_wdata,
    tdr_grant
);

  `include "ast_defs.vh"

  localparam integer WORD_LSB = 2;

  input wire psel;
  input wire penable;
  input wire pwrite;
  // byte offset and protection are ignored
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:0] paddr;
  input wire [2:0] pprot;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AST_REG_W-1:0] pwdata;
  input wire [AST_STRB_W-1:0] pstrb;
  output wire [AST_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  input wire rst_done;
  output wire bus_valid;
  output wire bus_write;
  output wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  output wire [AST_REG_W-1:0] bus_wdata;
  output wire [AST_STRB_W-1:0] bus_strb;
  input wire [AST_REG_W-1:0] bus_rdata;
  input wire bus_err;
  input wire tdr_req;
  input wire tdr_write;
  input wire [AST_PADDR_W-1:WORD_LSB] tdr_addr;
  input wire [AST_REG_W-1:0] tdr_wdata;
  output wire tdr_grant;

  // ==========================================================================
  // APB access phase
  // ==========================================================================
  // Every transfer completes in its first access cycle, except during reset,
  // where pready stays low and the transfer waits.
  wire apb_access = psel & penable & rst_done;

  assign pready = rst_done;
  assign prdata = apb_access ? bus_rdata : {AST_REG_W{1'b0}};
  assign pslverr = apb_access & bus_err;

  // ==========================================================================
  // Register bus source
  // ==========================================================================
  // The APB access owns the bus whenever it is present. A TDR access that
  // meets it waits one cycle, and it cannot wait longer because an APB access
  // phase always follows a setup cycle.
  assign tdr_grant = tdr_req & ~apb_access & rst_done;

  assign bus_valid = apb_access | tdr_grant;
  assign bus_write = apb_access ? pwrite : tdr_write;
  assign bus_addr = apb_access ? paddr[AST_PADDR_W-1:WORD_LSB] : tdr_addr;
  assign bus_wdata = apb_access ? pwdata : tdr_wdata;
  assign bus_strb = apb_access ? pstrb : {AST_STRB_W{1'b1}};

endmodule
