// ============================================================================
// sys_mbist.sv : memory BIST engine with its SRAM models
// ============================================================================

module sys_mbist #(
    parameter integer CLUSTER = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic reset_seen,
    input  logic por_start,
    output logic done,
    output logic pass
);

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  localparam integer NP = AST_MAX_PORTS;
  localparam integer DW = AST_DATA_W;
  localparam integer AW = AST_ADDR_W;

  function automatic integer port_words(input integer p);
    port_words = AST_PORT_WORDS[p*AST_CFG_WORDS_W+:AST_CFG_WORDS_W];
  endfunction

  function automatic integer port_cmux(input integer p);
    port_cmux = AST_PORT_CMUX[p*AST_CFG_CMUX_W+:AST_CFG_CMUX_W];
  endfunction

  function automatic integer port_width(input integer p);
    port_width = AST_PORT_WIDTH[p*AST_CFG_WIDTH_W+:AST_CFG_WIDTH_W];
  endfunction

  function automatic integer port_lat(input integer p);
    port_lat = AST_PORT_LAT[p*AST_CFG_LAT_W+:AST_CFG_LAT_W];
  endfunction

  wire [   31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          tdo;
  wire [NP*DW-1:0] func_rdata;
  wire [   NP-1:0] mem_req;
  wire [   NP-1:0] mem_we;
  wire [NP*AW-1:0] mem_addr;
  wire [NP*DW-1:0] mem_wdata;
  wire [NP*DW-1:0] mem_wmask;
  wire [NP*DW-1:0] mem_rdata;
  wire [   NP-1:0] hold_req;
  wire [   NP-1:0] fail_event_valid;
  wire [NP*AW-1:0] fail_event_addr;
  wire [NP*DW-1:0] fail_event_bits;

  // The functional masters are idle, so every hold is granted at once.
  ast_mbist #(
      .CLUSTER(CLUSTER)
  ) u_mbist (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_start       (por_start),
      .done            (done),
      .pass            (pass),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .paddr           (12'h000),
      .pwdata          (32'h0),
      .pstrb           (4'h0),
      .pprot           (3'b000),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .tck             (1'b0),
      .trst_n          (1'b0),
      .tdr_sel         (1'b0),
      .tdr_capture     (1'b0),
      .tdr_shift       (1'b0),
      .tdr_update      (1'b0),
      .tdi             (1'b0),
      .tdo             (tdo),
      .func_req        ({NP{1'b0}}),
      .func_we         ({NP{1'b0}}),
      .func_addr       ({(NP * AW) {1'b0}}),
      .func_wdata      ({(NP * DW) {1'b0}}),
      .func_wmask      ({(NP * DW) {1'b0}}),
      .func_rdata      (func_rdata),
      .mem_req         (mem_req),
      .mem_we          (mem_we),
      .mem_addr        (mem_addr),
      .mem_wdata       (mem_wdata),
      .mem_wmask       (mem_wmask),
      .mem_rdata       (mem_rdata),
      .hold_req        (hold_req),
      .hold_ack        ({NP{1'b1}}),
      .fail_event_valid(fail_event_valid),
      .fail_event_addr (fail_event_addr),
      .fail_event_bits (fail_event_bits)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================
  int port_errors[NP];

  for (genvar p = 0; p < NP; p++) begin : g_port
    if (p < AST_NUM_PORTS) begin : g_mem
      sram_model #(
          .WORDS(port_words(p)),
          .WIDTH(port_width(p)),
          .LAT  (port_lat(p)),
          .CMUX (port_cmux(p))
      ) u_sram (
          .clk  (clk),
          .active(reset_seen),
          .req  (mem_req[p]),
          .we   (mem_we[p]),
          .addr (mem_addr[p*AW+:AW]),
          .wdata(mem_wdata[p*DW+:DW]),
          .wmask(mem_wmask[p*DW+:DW]),
          .rdata(mem_rdata[p*DW+:DW])
      );

      always @(posedge clk) port_errors[p] <= u_sram.errors;
    end else begin : g_none
      assign mem_rdata[p*DW+:DW] = {DW{1'b0}};
    end
  end

  function automatic int errors();
    int total;
    total = 0;
    for (int p = 0; p < NP; p++) total += port_errors[p];
    return total;
  endfunction

  // a stuck-at cell of port 0 (fault kind 0 of the SRAM model)
  task automatic stick(input int addr, input int bit_index, input int value);
    g_port[0].g_mem.u_sram.add_fault(0, addr, bit_index, value, 0, 0, 0);
  endtask

  // k x N + Lg + 4 cycles from the grant for a run of k ops a word on one
  // group, with Lg the group's latency
  function automatic int group_cycles(input int k);
    int lat;
    lat = 0;
    for (int p = 0; p < AST_NUM_PORTS; p++) if (port_lat(p) > lat) lat = port_lat(p);
    return k * port_words(0) + lat + 4;
  endfunction

  // one group only, so the words and latency of port 0 give the run
  initial begin
    for (int p = 1; p < AST_NUM_PORTS; p++) begin
      if (AST_PORT_GROUP[p*AST_CFG_GROUP_W+:AST_CFG_GROUP_W] != AST_PORT_GROUP[0+:AST_CFG_GROUP_W])
        $fatal(1, "sys_mbist: cluster %0d has more than one group", CLUSTER);
    end
  end

endmodule
