// ============================================================================
// ast_psn.v : packetized scan network with memory repair, top level
// ============================================================================

module ast_psn #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_data,
    repair_done,
    scan_en,
    scan_shift,
    capture_en,
    scan_in,
    scan_out,
    fail_valid,
    fail_addr,
    fail_bits,
    rep_row_en,
    rep_row_addr,
    rep_col_en,
    rep_col_io,
    fuse_rd_en,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_pgm_en,
    fuse_pgm_addr
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // tester stream
  input wire in_valid;
  input wire [AST_PSN_W-1:0] in_data;
  output wire out_valid;
  output wire [AST_PSN_W-1:0] out_data;
  output wire repair_done;

  // scan hosts
  output wire [AST_PSN_SCAN_PINS-1:0] scan_en;
  output wire [AST_PSN_SCAN_PINS-1:0] scan_shift;
  output wire [AST_PSN_SCAN_PINS-1:0] capture_en;
  output wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_in;
  input wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_out;

  // repair hosts
  input wire [AST_PSN_REP_PINS-1:0] fail_valid;
  input wire [AST_PSN_REP_PINS*AST_PSN_ADDR_W-1:0] fail_addr;
  input wire [AST_PSN_REP_PINS*AST_PSN_DATA_W-1:0] fail_bits;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_row_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_col_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;

  // fuse array
  output wire fuse_rd_en;
  output wire [AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  input wire [31:0] fuse_rd_data;
  output wire fuse_pgm_en;
  output wire [AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  // ==========================================================================
  // Configuration check
  // ==========================================================================
  // Verilog-2005 has no elaboration-time error, so a refused row
  // instantiates a module that does not exist and names the fault.
  generate
    if (AST_PSN_CFG_OK == 0) begin : g_cfg_refused
      ast_psn_config_row_breaks_a_network_limit u_refused ();
    end
  endgenerate

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  ast_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Chain
  // ==========================================================================
  // Stage 0 is the ingress output and stage k the output of node k.
  wire [AST_PSN_NUM_NODES:0] chain_valid;
  wire [(AST_PSN_NUM_NODES+1)*AST_PSN_W-1:0] chain_data;
  wire [(AST_PSN_NUM_NODES+1)*AST_PSN_SB_W-1:0] chain_sb;

  // ==========================================================================
  // Root
  // ==========================================================================
  // frame index within a pattern, up to L + C - 1
  localparam integer PATTERN_W = AST_PSN_L_W + 1;

  wire load_active;
  wire inj_valid;
  wire [AST_PSN_W-1:0] inj_data;
  wire [AST_PSN_SB_FWORD_W-1:0] frame_last_word;
  wire [AST_PSN_L_W-1:0] frame_shift_last;
  wire [PATTERN_W-1:0] frame_pattern_last;

  // node 0 register interface
  wire root_reg_wr;
  wire root_reg_rd;
  wire [AST_PSN_IDX_W-1:0] root_reg_idx;
  wire [AST_PSN_REG_W-1:0] root_reg_wdata;
  wire [AST_PSN_REG_W-1:0] root_reg_rdata;

  // fuse controller register interface
  wire fuse_reg_wr;
  wire fuse_reg_rd;
  wire [AST_PSN_IDX_W-1:0] fuse_reg_idx;
  wire [AST_PSN_REG_W-1:0] fuse_reg_wdata;
  wire [AST_PSN_REG_W-1:0] fuse_reg_rdata;

  // ingress errors
  wire err_crc;
  wire err_opcode;
  wire err_bcast_read;
  wire err_length;
  wire err_absent;
  wire err_drop;

  ast_psn_ingress #(
      .W        (AST_PSN_W),
      .NUM_NODES(AST_PSN_NUM_NODES)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .in_valid          (in_valid),
      .in_data           (in_data),
      .load_active       (load_active),
      .inj_valid         (inj_valid),
      .inj_data          (inj_data),
      .frame_last_word   (frame_last_word),
      .frame_shift_last  (frame_shift_last),
      .frame_pattern_last(frame_pattern_last),
      .reg_wr            (root_reg_wr),
      .reg_rd            (root_reg_rd),
      .reg_idx           (root_reg_idx),
      .reg_wdata         (root_reg_wdata),
      .reg_rdata         (root_reg_rdata),
      .err_crc           (err_crc),
      .err_opcode        (err_opcode),
      .err_bcast_read    (err_bcast_read),
      .err_length        (err_length),
      .err_absent        (err_absent),
      .err_drop          (err_drop),
      .out_valid         (chain_valid[0]),
      .out_data          (chain_data[0+:AST_PSN_W]),
      .out_sb            (chain_sb[0+:AST_PSN_SB_W])
  );

  ast_psn_root_regs #(
      .W        (AST_PSN_W),
      .NUM_NODES(AST_PSN_NUM_NODES),
      .NUM_SCAN (AST_PSN_NUM_SCAN)
  ) u_root_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .reg_wr            (root_reg_wr),
      .reg_rd            (root_reg_rd),
      .reg_idx           (root_reg_idx),
      .reg_wdata         (root_reg_wdata),
      .reg_rdata         (root_reg_rdata),
      .err_crc           (err_crc),
      .err_opcode        (err_opcode),
      .err_bcast_read    (err_bcast_read),
      .err_length        (err_length),
      .err_absent        (err_absent),
      .err_drop          (err_drop),
      .frame_last_word   (frame_last_word),
      .frame_shift_last  (frame_shift_last),
      .frame_pattern_last(frame_pattern_last),
      .fuse_reg_wr       (fuse_reg_wr),
      .fuse_reg_rd       (fuse_reg_rd),
      .fuse_reg_idx      (fuse_reg_idx),
      .fuse_reg_wdata    (fuse_reg_wdata),
      .fuse_reg_rdata    (fuse_reg_rdata)
  );

  ast_psn_fuse #(
      .CONFIG(CONFIG)
  ) u_fuse (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .reg_wr       (fuse_reg_wr),
      .reg_rd       (fuse_reg_rd),
      .reg_idx      (fuse_reg_idx),
      .reg_wdata    (fuse_reg_wdata),
      .reg_rdata    (fuse_reg_rdata),
      .load_active  (load_active),
      .inj_valid    (inj_valid),
      .inj_data     (inj_data),
      .repair_done  (repair_done),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

  // ==========================================================================
  // Nodes
  // ==========================================================================
  genvar id;

  generate
    for (id = 1; id <= AST_PSN_NUM_NODES; id = id + 1) begin : g_node
      localparam [AST_PSN_DESC_W-1:0] DESC = ast_psn_node_desc(AST_PSN_NODE_DESC, id);
      localparam integer KIND = ast_psn_kind(DESC);
      localparam integer SCAN_NUM = ast_psn_host_num(AST_PSN_NODE_DESC, id, AST_PSN_NODE_SCAN);
      localparam integer REP_NUM = ast_psn_host_num(AST_PSN_NODE_DESC, id, AST_PSN_NODE_REPAIR);

      // host pins of this node
      wire node_scan_en;
      wire node_scan_shift;
      wire node_capture_en;
      wire [AST_PSN_CHAIN_W-1:0] node_scan_in;
      wire [AST_PSN_CHAIN_W-1:0] node_scan_out;
      wire node_fail_valid;
      wire [AST_PSN_ADDR_W-1:0] node_fail_addr;
      wire [AST_PSN_DATA_W-1:0] node_fail_bits;
      wire [AST_PSN_SPARES-1:0] node_rep_row_en;
      wire [AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] node_rep_row_addr;
      wire [AST_PSN_SPARES-1:0] node_rep_col_en;
      wire [AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] node_rep_col_io;

      ast_psn_node #(
          .NODE_ID(id),
          .DESC   (DESC),
          .W      (AST_PSN_W)
      ) u_node (
          .clk         (clk),
          .rst_n       (rst_sync_n),
          .in_valid    (chain_valid[id-1]),
          .in_data     (chain_data[(id-1)*AST_PSN_W+:AST_PSN_W]),
          .in_sb       (chain_sb[(id-1)*AST_PSN_SB_W+:AST_PSN_SB_W]),
          .out_valid   (chain_valid[id]),
          .out_data    (chain_data[id*AST_PSN_W+:AST_PSN_W]),
          .out_sb      (chain_sb[id*AST_PSN_SB_W+:AST_PSN_SB_W]),
          .scan_en     (node_scan_en),
          .scan_shift  (node_scan_shift),
          .capture_en  (node_capture_en),
          .scan_in     (node_scan_in),
          .scan_out    (node_scan_out),
          .fail_valid  (node_fail_valid),
          .fail_addr   (node_fail_addr),
          .fail_bits   (node_fail_bits),
          .rep_row_en  (node_rep_row_en),
          .rep_row_addr(node_rep_row_addr),
          .rep_col_en  (node_rep_col_en),
          .rep_col_io  (node_rep_col_io)
      );

      // pins by host number
      if (KIND == AST_PSN_NODE_SCAN) begin : g_scan_pins
        assign scan_en[SCAN_NUM] = node_scan_en;
        assign scan_shift[SCAN_NUM] = node_scan_shift;
        assign capture_en[SCAN_NUM] = node_capture_en;
        assign scan_in[SCAN_NUM*AST_PSN_CHAIN_W+:AST_PSN_CHAIN_W] = node_scan_in;
        assign node_scan_out = scan_out[SCAN_NUM*AST_PSN_CHAIN_W+:AST_PSN_CHAIN_W];
        assign node_fail_valid = 1'b0;
        assign node_fail_addr = {AST_PSN_ADDR_W{1'b0}};
        assign node_fail_bits = {AST_PSN_DATA_W{1'b0}};
      end else begin : g_repair_pins
        assign node_scan_out = {AST_PSN_CHAIN_W{1'b0}};
        assign node_fail_valid = fail_valid[REP_NUM];
        assign node_fail_addr = fail_addr[REP_NUM*AST_PSN_ADDR_W+:AST_PSN_ADDR_W];
        assign node_fail_bits = fail_bits[REP_NUM*AST_PSN_DATA_W+:AST_PSN_DATA_W];
        assign rep_row_en[REP_NUM*AST_PSN_SPARES+:AST_PSN_SPARES] = node_rep_row_en;
        assign rep_row_addr[REP_NUM*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W+:AST_PSN_SPARES*AST_PSN_ROW_ADDR_W] =
            node_rep_row_addr;
        assign rep_col_en[REP_NUM*AST_PSN_SPARES+:AST_PSN_SPARES] = node_rep_col_en;
        assign rep_col_io[REP_NUM*AST_PSN_SPARES*AST_PSN_IO_IDX_W+:AST_PSN_SPARES*AST_PSN_IO_IDX_W] =
            node_rep_col_io;
      end
    end

    // a kind without hosts keeps one pin of each, driven low
    if (AST_PSN_NUM_SCAN == 0) begin : g_no_scan
      assign scan_en = 1'b0;
      assign scan_shift = 1'b0;
      assign capture_en = 1'b0;
      assign scan_in = {AST_PSN_CHAIN_W{1'b0}};
    end

    if (AST_PSN_NUM_REPAIR == 0) begin : g_no_repair
      assign rep_row_en   = {AST_PSN_SPARES{1'b0}};
      assign rep_row_addr = {(AST_PSN_SPARES * AST_PSN_ROW_ADDR_W) {1'b0}};
      assign rep_col_en   = {AST_PSN_SPARES{1'b0}};
      assign rep_col_io   = {(AST_PSN_SPARES * AST_PSN_IO_IDX_W) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Egress
  // ==========================================================================
  ast_psn_egress #(
      .W(AST_PSN_W)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .in_valid (chain_valid[AST_PSN_NUM_NODES]),
      .in_data  (chain_data[AST_PSN_NUM_NODES*AST_PSN_W+:AST_PSN_W]),
      .out_valid(out_valid),
      .out_data (out_data)
  );

endmodule
