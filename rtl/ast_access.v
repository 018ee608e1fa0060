// ============================================================================
// ast_access.v : APB4 completer onto the register bus
// ============================================================================

module ast_access (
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
    rst_done,
    bus_valid,
    bus_write,
    bus_write_next,
    bus_addr,
    bus_addr_next,
    bus_wdata,
    bus_strb,
    bus_strb_next,
    bus_rdata,
    bus_err,
    tdr_req,
    tdr_write_next,
    tdr_addr_next,
    tdr_wdata_next,
    tdr_grant
);

  `include "ast_defs.vh"

  localparam integer WORD_LSB = 2;

  input wire clk;
  input wire rst_n;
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
  output wire bus_write_next;
  output wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  output wire [AST_PADDR_W-1:WORD_LSB] bus_addr_next;
  output wire [AST_REG_W-1:0] bus_wdata;
  output wire [AST_STRB_W-1:0] bus_strb;
  output wire [AST_STRB_W-1:0] bus_strb_next;
  input wire [AST_REG_W-1:0] bus_rdata;
  input wire bus_err;
  input wire tdr_req;
  input wire tdr_write_next;
  input wire [AST_PADDR_W-1:WORD_LSB] tdr_addr_next;
  input wire [AST_REG_W-1:0] tdr_wdata_next;
  output wire tdr_grant;

  // ==========================================================================
  // APB access phase
  // ==========================================================================
  // Every transfer completes in its first access cycle, except during reset,
  // where pready stays low and the transfer waits.
  wire apb_access = psel & penable & rst_done;

  // Read data is only valid in the access phase, so it comes from the
  // register flops alone and the late select pins reach pslverr only.
  assign pready  = rst_done;
  assign prdata  = bus_rdata;
  assign pslverr = apb_access & bus_err;

  // ==========================================================================
  // Register bus fields
  // ==========================================================================
  // The bus fields are one set of flops, so the register decode starts from
  // them and only the access strobe comes from the pins. They take the APB
  // pins in a setup phase and in a waited access phase, and the TDR command
  // otherwise, which the TDR side gives as the value it holds after this
  // edge. The capture also runs through reset, so an access phase that waited
  // in reset completes in the first cycle after it.
  wire apb_load = psel & ~apb_access;

  reg apb_next_q;
  reg write_q;
  reg [AST_PADDR_W-1:WORD_LSB] addr_q;
  reg [AST_REG_W-1:0] wdata_q;
  reg [AST_STRB_W-1:0] strb_q;

  // The register file decodes the address, direction and strobes as they are loaded
  // here, so its selects are flops aligned with addr_q and write_q.
  wire write_next = apb_load ? pwrite : tdr_write_next;
  wire [AST_PADDR_W-1:WORD_LSB] addr_next =
      apb_load ? paddr[AST_PADDR_W-1:WORD_LSB] : tdr_addr_next;
  wire [AST_STRB_W-1:0] strb_next = apb_load ? pstrb : {AST_STRB_W{1'b1}};

  always @(posedge clk) begin
    write_q <= write_next;
    addr_q  <= addr_next;
    strb_q  <= strb_next;
    wdata_q <= apb_load ? pwdata : tdr_wdata_next;
  end

  // an access phase follows a setup phase and every waited access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_next_q <= 1'b0;
    else apb_next_q <= apb_load;
  end

  // ==========================================================================
  // Register bus source
  // ==========================================================================
  // The APB access owns the bus whenever it is present. A TDR access that
  // meets it waits one cycle, and it cannot wait longer because an APB access
  // phase always follows a setup cycle.
  assign tdr_grant = tdr_req & ~apb_next_q & ~apb_access & rst_done;

  assign bus_valid = apb_access | tdr_grant;
  assign bus_write = write_q;
  assign bus_addr = addr_q;
  assign bus_write_next = write_next;
  assign bus_addr_next = addr_next;
  assign bus_strb_next = strb_next;
  assign bus_wdata = wdata_q;
  assign bus_strb = strb_q;

endmodule
