// ============================================================================
// ast_compare.v : expected data and per-port read compare
// ============================================================================

module ast_compare #(
    parameter integer NUM_PORTS  = 8,
    parameter         PORT_WIDTH = {8{7'd72}}
) (
    clk,
    rst_n,
    op_valid_is,
    op_read_is,
    op_ports_is,
    op_cls_is,
    op_pa_is,
    op_pb_is,
    op_bg_is,
    op_inv_is,
    rnd_is,
    addr_is,
    op_entry_is,
    op_index_is,
    op_loop0_is,
    op_loop1_is,
    op_num_is,
    grp_lat,
    grp_cmux_log2,
    mask,
    cap_data_cs,
    fail_ports_ks,
    fail_bits_ks,
    tag_addr_ks,
    tag_entry_ks,
    tag_index_ks,
    tag_loop0_ks,
    tag_loop1_ks,
    tag_num_ks,
    tag_num_cs,
    fail_any_ks
);

  `include "ast_defs.vh"

  localparam integer PORTS_DATA_W = AST_MAX_PORTS * AST_DATA_W;

  // ==========================================================================
  // Tag fields
  // ==========================================================================
  localparam integer TAG_NUM_LSB = 0;
  localparam integer TAG_LOOP1_LSB = TAG_NUM_LSB + AST_OPNUM_W;
  localparam integer TAG_LOOP0_LSB = TAG_LOOP1_LSB + AST_LOOP1_W;
  localparam integer TAG_INDEX_LSB = TAG_LOOP0_LSB + AST_LOOP0_W;
  localparam integer TAG_ENTRY_LSB = TAG_INDEX_LSB + AST_OPIDX_W;
  localparam integer TAG_ADDR_LSB = TAG_ENTRY_LSB + AST_ENTRY_W;
  localparam integer TAG_RND_BIT = TAG_ADDR_LSB + AST_ADDR_W;
  localparam integer TAG_INV_BIT = TAG_RND_BIT + 1;
  localparam integer TAG_BG_LSB = TAG_INV_BIT + 1;
  localparam integer TAG_PB_BIT = TAG_BG_LSB + 3;
  localparam integer TAG_PA_BIT = TAG_PB_BIT + 1;
  localparam integer TAG_CLS_LSB = TAG_PA_BIT + 1;
  localparam integer TAG_PORTS_LSB = TAG_CLS_LSB + 2;
  localparam integer TAG_READ_BIT = TAG_PORTS_LSB + AST_MAX_PORTS;
  localparam integer TAG_W = TAG_READ_BIT + 1;

  // I to C takes Lg + 2 edges, the last one into the stage C register
  localparam integer DELAY_STAGES = 4;

  input wire clk;
  input wire rst_n;

  input wire op_valid_is;
  input wire op_read_is;
  input wire [AST_MAX_PORTS-1:0] op_ports_is;
  input wire [1:0] op_cls_is;
  input wire op_pa_is;
  input wire op_pb_is;
  input wire [2:0] op_bg_is;
  input wire op_inv_is;
  input wire rnd_is;
  input wire [AST_ADDR_W-1:0] addr_is;
  input wire [AST_ENTRY_W-1:0] op_entry_is;
  input wire [AST_OPIDX_W-1:0] op_index_is;
  input wire [AST_LOOP0_W-1:0] op_loop0_is;
  input wire [AST_LOOP1_W-1:0] op_loop1_is;
  input wire [AST_OPNUM_W-1:0] op_num_is;

  input wire [AST_LAT_W-1:0] grp_lat;
  input wire [AST_CMUX_LOG2_W-1:0] grp_cmux_log2;
  input wire [AST_DATA_W-1:0] mask;
  input wire [PORTS_DATA_W-1:0] cap_data_cs;

  output reg [AST_MAX_PORTS-1:0] fail_ports_ks;
  output reg [PORTS_DATA_W-1:0] fail_bits_ks;
  output reg [AST_ADDR_W-1:0] tag_addr_ks;
  output reg [AST_ENTRY_W-1:0] tag_entry_ks;
  output reg [AST_OPIDX_W-1:0] tag_index_ks;
  output reg [AST_LOOP0_W-1:0] tag_loop0_ks;
  output reg [AST_LOOP1_W-1:0] tag_loop1_ks;
  output reg [AST_OPNUM_W-1:0] tag_num_ks;
  output wire [AST_OPNUM_W-1:0] tag_num_cs;
  output wire fail_any_ks;

  // ==========================================================================
  // Tag delay line
  // ==========================================================================
  // Only reads need a compare, so writes enter the line as invalid.
  wire [TAG_W-1:0] tag_is = {
    op_valid_is & op_read_is,
    op_ports_is,
    op_cls_is,
    op_pa_is,
    op_pb_is,
    op_bg_is,
    op_inv_is,
    rnd_is,
    addr_is,
    op_entry_is,
    op_index_is,
    op_loop0_is,
    op_loop1_is,
    op_num_is
  };

  reg [DELAY_STAGES*TAG_W-1:0] delay_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= {(DELAY_STAGES * TAG_W) {1'b0}};
    end else begin
      delay_q[0+:TAG_W] <= tag_is;
      for (stage = 1; stage < DELAY_STAGES; stage = stage + 1) begin
        delay_q[stage*TAG_W+:TAG_W] <= delay_q[(stage-1)*TAG_W+:TAG_W];
      end
    end
  end

  // tap loaded Lg + 1 edges after stage I
  reg [TAG_W-1:0] tag_tap;

  always @(*) begin
    case (grp_lat)
      2'd2:    tag_tap = delay_q[2*TAG_W+:TAG_W];
      2'd3:    tag_tap = delay_q[3*TAG_W+:TAG_W];
      default: tag_tap = delay_q[1*TAG_W+:TAG_W];
    endcase
  end

  // ==========================================================================
  // Expected data
  // ==========================================================================
  wire [AST_DATA_W-1:0] expect_tap;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AST_DATA_W-1:0] class_a_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  ast_data_fn u_data_fn (
      .addr     (tag_tap[TAG_ADDR_LSB+:AST_ADDR_W]),
      .cmux_log2(grp_cmux_log2),
      .bg       (tag_tap[TAG_BG_LSB+:3]),
      .cls      (tag_tap[TAG_CLS_LSB+:2]),
      .pa       (tag_tap[TAG_PA_BIT]),
      .pb       (tag_tap[TAG_PB_BIT]),
      .inv      (tag_tap[TAG_INV_BIT]),
      .rnd      (tag_tap[TAG_RND_BIT]),
      .mask     (mask),
      .data     (expect_tap),
      .class_a  (class_a_tap)
  );

  // ==========================================================================
  // Stage C
  // ==========================================================================
  reg read_cs;
  reg [AST_MAX_PORTS-1:0] ports_cs;
  reg [AST_DATA_W-1:0] expect_cs;
  reg [AST_ADDR_W-1:0] addr_cs;
  reg [AST_ENTRY_W-1:0] entry_cs;
  reg [AST_OPIDX_W-1:0] index_cs;
  reg [AST_LOOP0_W-1:0] loop0_cs;
  reg [AST_LOOP1_W-1:0] loop1_cs;
  reg [AST_OPNUM_W-1:0] num_cs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cs   <= 1'b0;
      ports_cs  <= {AST_MAX_PORTS{1'b0}};
      expect_cs <= {AST_DATA_W{1'b0}};
      addr_cs   <= {AST_ADDR_W{1'b0}};
      entry_cs  <= {AST_ENTRY_W{1'b0}};
      index_cs  <= {AST_OPIDX_W{1'b0}};
      loop0_cs  <= {AST_LOOP0_W{1'b0}};
      loop1_cs  <= {AST_LOOP1_W{1'b0}};
      num_cs    <= {AST_OPNUM_W{1'b0}};
    end else begin
      read_cs   <= tag_tap[TAG_READ_BIT];
      ports_cs  <= tag_tap[TAG_PORTS_LSB+:AST_MAX_PORTS];
      expect_cs <= expect_tap;
      addr_cs   <= tag_tap[TAG_ADDR_LSB+:AST_ADDR_W];
      entry_cs  <= tag_tap[TAG_ENTRY_LSB+:AST_ENTRY_W];
      index_cs  <= tag_tap[TAG_INDEX_LSB+:AST_OPIDX_W];
      loop0_cs  <= tag_tap[TAG_LOOP0_LSB+:AST_LOOP0_W];
      loop1_cs  <= tag_tap[TAG_LOOP1_LSB+:AST_LOOP1_W];
      num_cs    <= tag_tap[TAG_NUM_LSB+:AST_OPNUM_W];
    end
  end

  // ==========================================================================
  // Bit compare
  // ==========================================================================
  wire [ PORTS_DATA_W-1:0] diff_bits;
  wire [AST_MAX_PORTS-1:0] diff_ports;

  genvar port;
  generate
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin : g_port
      localparam [AST_CFG_WIDTH_W-1:0] WIDTH = (port < NUM_PORTS) ?
          PORT_WIDTH[port*AST_CFG_WIDTH_W+:AST_CFG_WIDTH_W] : {AST_CFG_WIDTH_W{1'b0}};
      localparam [AST_CFG_WIDTH_W-1:0] UNUSED_BITS = AST_DATA_W[AST_CFG_WIDTH_W-1:0] - WIDTH;
      localparam [AST_DATA_W-1:0] WIDTH_MASK = (WIDTH == 0) ? {AST_DATA_W{1'b0}} :
          ({AST_DATA_W{1'b1}} >> UNUSED_BITS);

      assign diff_bits[port*AST_DATA_W+:AST_DATA_W] =
          (cap_data_cs[port*AST_DATA_W+:AST_DATA_W] ^ expect_cs) & WIDTH_MASK &
          {AST_DATA_W{read_cs & ports_cs[port]}};
      assign diff_ports[port] = |diff_bits[port*AST_DATA_W+:AST_DATA_W];
    end
  endgenerate

  // ==========================================================================
  // Stage K
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_ports_ks <= {AST_MAX_PORTS{1'b0}};
      fail_bits_ks  <= {PORTS_DATA_W{1'b0}};
      tag_addr_ks   <= {AST_ADDR_W{1'b0}};
      tag_entry_ks  <= {AST_ENTRY_W{1'b0}};
      tag_index_ks  <= {AST_OPIDX_W{1'b0}};
      tag_loop0_ks  <= {AST_LOOP0_W{1'b0}};
      tag_loop1_ks  <= {AST_LOOP1_W{1'b0}};
      tag_num_ks    <= {AST_OPNUM_W{1'b0}};
    end else begin
      fail_ports_ks <= diff_ports;
      fail_bits_ks  <= diff_bits;
      tag_addr_ks   <= addr_cs;
      tag_entry_ks  <= entry_cs;
      tag_index_ks  <= index_cs;
      tag_loop0_ks  <= loop0_cs;
      tag_loop1_ks  <= loop1_cs;
      tag_num_ks    <= num_cs;
    end
  end

  assign fail_any_ks = |fail_ports_ks;
  assign tag_num_cs  = num_cs;

endmodule
