// ============================================================================
// ast_mbist_gates.sv : parameter shell around the synthesized netlist
// ============================================================================
// The netlist is built for one geometry, has no CLUSTER parameter and is read
// under the name ast_mbist_netlist. This shell takes the testbench's
// parameter, so tb_top instantiates the netlist exactly as it does the RTL.

module ast_mbist #(
    parameter integer CLUSTER = 0
) (
    clk,
    rst_n,
    por_start,
    done,
    pass,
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
    tck,
    trst_n,
    tdr_sel,
    tdr_capture,
    tdr_shift,
    tdr_update,
    tdi,
    tdo,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_wmask,
    func_rdata,
    mem_req,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    hold_req,
    hold_ack,
    fail_event_valid,
    fail_event_addr,
    fail_event_bits
);

  `include "ast_defs.vh"

  localparam integer ALL_ADDR_W = AST_MAX_PORTS * AST_ADDR_W;
  localparam integer ALL_DATA_W = AST_MAX_PORTS * AST_DATA_W;

  // --------------------------------------------------------------------------
  // Pins
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire por_start;
  output wire done;
  output wire pass;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AST_PADDR_W-1:0] paddr;
  input wire [AST_REG_W-1:0] pwdata;
  input wire [AST_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [AST_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire tck;
  input wire trst_n;
  input wire tdr_sel;
  input wire tdr_capture;
  input wire tdr_shift;
  input wire tdr_update;
  input wire tdi;
  output wire tdo;

  input wire [AST_MAX_PORTS-1:0] func_req;
  input wire [AST_MAX_PORTS-1:0] func_we;
  input wire [ALL_ADDR_W-1:0] func_addr;
  input wire [ALL_DATA_W-1:0] func_wdata;
  input wire [ALL_DATA_W-1:0] func_wmask;
  input wire [ALL_DATA_W-1:0] mem_rdata;
  output wire [ALL_DATA_W-1:0] func_rdata;
  output wire [AST_MAX_PORTS-1:0] mem_req;
  output wire [AST_MAX_PORTS-1:0] mem_we;
  output wire [ALL_ADDR_W-1:0] mem_addr;
  output wire [ALL_DATA_W-1:0] mem_wdata;
  output wire [ALL_DATA_W-1:0] mem_wmask;
  output wire [AST_MAX_PORTS-1:0] hold_req;
  input wire [AST_MAX_PORTS-1:0] hold_ack;
  output wire [AST_MAX_PORTS-1:0] fail_event_valid;
  output wire [ALL_ADDR_W-1:0] fail_event_addr;
  output wire [ALL_DATA_W-1:0] fail_event_bits;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  ast_mbist_netlist u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_start       (por_start),
      .done            (done),
      .pass            (pass),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .tck             (tck),
      .trst_n          (trst_n),
      .tdr_sel         (tdr_sel),
      .tdr_capture     (tdr_capture),
      .tdr_shift       (tdr_shift),
      .tdr_update      (tdr_update),
      .tdi             (tdi),
      .tdo             (tdo),
      .func_req        (func_req),
      .func_we         (func_we),
      .func_addr       (func_addr),
      .func_wdata      (func_wdata),
      .func_wmask      (func_wmask),
      .func_rdata      (func_rdata),
      .mem_req         (mem_req),
      .mem_we          (mem_we),
      .mem_addr        (mem_addr),
      .mem_wdata       (mem_wdata),
      .mem_wmask       (mem_wmask),
      .mem_rdata       (mem_rdata),
      .hold_req        (hold_req),
      .hold_ack        (hold_ack),
      .fail_event_valid(fail_event_valid),
      .fail_event_addr (fail_event_addr),
      .fail_event_bits (fail_event_bits)
  );

endmodule
