// ============================================================================
// sys_lbist.sv : logic BIST engine with its clock control and scan core
// ============================================================================

module sys_lbist #(
    parameter integer CONFIG = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic por_start,
    output logic done,
    output logic pass
);

  `include "ast_lbist_defs.vh"
  `include "ast_lbist_cfg.vh"

  localparam integer CH = AST_LBIST_CH;
  localparam integer E = AST_LBIST_E;
  localparam integer K = AST_LBIST_K;
  localparam integer LCHAIN = AST_LBIST_LCHAIN;

  // reset settings of the row, which every por_start run takes
  localparam integer N = AST_LBIST_N;
  localparam integer L = AST_LBIST_L;
  localparam integer D = AST_LBIST_D;
  localparam integer S = AST_LBIST_S;
  localparam integer P = AST_LBIST_P;

  wire [  31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          test_mode;
  wire          scan_en;
  wire          core_clk_en;
  wire          core_clk;
  wire [CH-1:0] chain_si;
  wire [CH-1:0] chain_so;
  wire          ch_out_valid;
  wire [ K-1:0] ch_out;

  ast_lbist #(
      .CONFIG(CONFIG)
  ) u_lbist (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (1'b0),
      .penable     (1'b0),
      .pwrite      (1'b0),
      .paddr       (8'h00),
      .pwdata      (32'h0),
      .pstrb       (4'h0),
      .pprot       (3'b000),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .por_start   (por_start),
      .done        (done),
      .pass        (pass),
      .test_mode   (test_mode),
      .scan_en     (scan_en),
      .core_clk_en (core_clk_en),
      .chain_si    (chain_si),
      .chain_so    (chain_so),
      .ch_in_valid (1'b0),
      .ch_in       ({E{1'b0}}),
      .ch_out_valid(ch_out_valid),
      .ch_out      (ch_out)
  );

  ast_lbist_occ u_occ (
      .clk        (clk),
      .test_mode  (test_mode),
      .test_clk_en(core_clk_en),
      .func_clk_en(1'b0),
      .core_clk   (core_clk)
  );

  lbist_core #(
      .CH    (CH),
      .LCHAIN(LCHAIN)
  ) u_core (
      .core_clk(core_clk),
      .scan_en (scan_en),
      .chain_si(chain_si),
      .chain_so(chain_so)
  );

  // Run length of a self-test run, from the request edge a to the edge at
  // which done rises
  function automatic int run_cycles();
    return (N + 1) * (L - 1) * D + N * (4 * S + P - 1) + 4 * S + 3;
  endfunction

endmodule
