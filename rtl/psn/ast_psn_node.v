// ============================================================================
// ast_psn_node.v : chain stage with register framing and host
// ============================================================================

module ast_psn_node (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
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
    rep_col_io
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  parameter integer NODE_ID = 1;
  parameter [AST_PSN_DESC_W-1:0] DESC = ast_psn_scan_desc(1);
  parameter integer W = 16;
  parameter integer FAIL_COUNT_W = AST_PSN_FAIL_COUNT_W;

  localparam integer KIND = ast_psn_kind(DESC);
  localparam integer CH = (KIND == AST_PSN_NODE_SCAN) ? ast_psn_chains(DESC) : 1;
  localparam integer FIELD_W = 3 * CH;
  localparam integer WORDS_PER_REG = AST_PSN_REG_W / W;
  localparam integer LAST_WORD = WORDS_PER_REG - 1;
  localparam [AST_PSN_ID_W-1:0] OWN_ID = NODE_ID[AST_PSN_ID_W-1:0];
  localparam [AST_PSN_ID_W-1:0] BCAST_ID = AST_PSN_BCAST_ID[AST_PSN_ID_W-1:0];
  localparam [AST_PSN_POS_W-1:0] LAST_POS = LAST_WORD[AST_PSN_POS_W-1:0];
  localparam [AST_PSN_POS_W-1:0] FIRST_POS = 0;
  localparam integer REP_ADDR_W = AST_PSN_SPARES * AST_PSN_ROW_ADDR_W;
  localparam integer REP_IO_W = AST_PSN_SPARES * AST_PSN_IO_IDX_W;

  input wire clk;
  input wire rst_n;

  // chain
  input wire in_valid;
  input wire [W-1:0] in_data;
  input wire [AST_PSN_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [W-1:0] out_data;
  output reg [AST_PSN_SB_W-1:0] out_sb;

  // scan host pins, the inputs unused by a repair host
  output wire scan_en;
  output wire scan_shift;
  output wire capture_en;
  output wire [AST_PSN_CHAIN_W-1:0] scan_in;
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PSN_CHAIN_W-1:0] scan_out;

  // repair host pins, the inputs unused by a scan host
  input wire fail_valid;
  input wire [AST_PSN_ADDR_W-1:0] fail_addr;
  input wire [AST_PSN_DATA_W-1:0] fail_bits;
  // verilator lint_on UNUSEDSIGNAL
  output wire [AST_PSN_SPARES-1:0] rep_row_en;
  output wire [REP_ADDR_W-1:0] rep_row_addr;
  output wire [AST_PSN_SPARES-1:0] rep_col_en;
  output wire [REP_IO_W-1:0] rep_col_io;

  // ==========================================================================
  // Sideband fields
  // ==========================================================================
  // The frame fields are unused by a repair host.
  wire [1:0] sb_kind;
  wire [AST_PSN_ID_W-1:0] sb_id;
  wire [AST_PSN_IDX_W-1:0] sb_reg;
  wire [AST_PSN_POS_W-1:0] sb_pos;
  wire sb_write;
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_PSN_SB_FWORD_W-1:0] sb_fword;
  wire sb_fend;
  wire sb_capt;
  wire sb_lshift;
  // verilator lint_on UNUSEDSIGNAL

  assign sb_kind = in_sb[AST_PSN_SB_KIND_LSB+:2];
  assign sb_id = in_sb[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W];
  assign sb_reg = in_sb[AST_PSN_SB_REG_LSB+:AST_PSN_IDX_W];
  assign sb_pos = in_sb[AST_PSN_SB_POS_LSB+:AST_PSN_POS_W];
  assign sb_write = in_sb[AST_PSN_SB_WRITE_BIT];
  assign sb_fword = in_sb[AST_PSN_SB_FWORD_LSB+:AST_PSN_SB_FWORD_W];
  assign sb_fend = in_sb[AST_PSN_SB_FEND_BIT];
  assign sb_capt = in_sb[AST_PSN_SB_CAPT_BIT];
  assign sb_lshift = in_sb[AST_PSN_SB_LSHIFT_BIT];

  // ==========================================================================
  // Register framing
  // ==========================================================================
  wire reg_word;
  wire id_own;
  wire id_bcast;
  wire wr_word;
  wire rd_word;
  wire reg_wr;
  wire reg_bcast;
  // a scan host with W = 32 takes no snapshot
  // verilator lint_off UNUSEDSIGNAL
  wire reg_rd;
  // verilator lint_on UNUSEDSIGNAL
  wire [AST_PSN_IDX_W-1:0] reg_idx;
  wire [AST_PSN_REG_W-1:0] reg_wdata;
  wire [AST_PSN_REG_W-1:0] reg_rdata;
  wire [W-1:0] rd_data;

  assign reg_word = in_valid && (sb_kind == AST_PSN_KIND_REG);
  assign id_own = (sb_id == OWN_ID);
  assign id_bcast = (sb_id == BCAST_ID);
  assign wr_word = reg_word && sb_write && (id_own || id_bcast);
  assign rd_word = reg_word && !sb_write && id_own;

  assign reg_wr = wr_word && (sb_pos == LAST_POS);
  assign reg_bcast = id_bcast;
  assign reg_rd = rd_word && (sb_pos == FIRST_POS);
  assign reg_idx = sb_reg;

  generate
    if (WORDS_PER_REG > 1) begin : g_framed
      localparam integer HELD_W = AST_PSN_REG_W - W;
      localparam integer SEL_W = (WORDS_PER_REG > 2) ? 2 : 1;
      reg [HELD_W-1:0] wr_held_q;
      reg [HELD_W-1:0] rd_snap_q;
      wire [AST_PSN_REG_W-1:0] rd_value;
      wire [SEL_W-1:0] rd_sel;
      integer slot;

      // earlier words of a write
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_held_q <= {HELD_W{1'b0}};
        end else if (wr_word) begin
          for (slot = 0; slot < WORDS_PER_REG - 1; slot = slot + 1) begin
            if (sb_pos == slot[AST_PSN_POS_W-1:0]) begin
              wr_held_q[slot*W+:W] <= in_data;
            end
          end
        end
      end

      // read snapshot, taken at the first word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_snap_q <= {HELD_W{1'b0}};
        end else if (reg_rd) begin
          rd_snap_q <= reg_rdata[AST_PSN_REG_W-1:W];
        end
      end

      // word place within the register, as wide as the register's word count
      assign rd_sel    = sb_pos[SEL_W-1:0];
      assign reg_wdata = {in_data, wr_held_q};
      assign rd_value  = {rd_snap_q, reg_rdata[W-1:0]};
      assign rd_data   = (sb_pos == FIRST_POS) ? reg_rdata[W-1:0] : rd_value[rd_sel*W+:W];
    end else begin : g_single
      assign reg_wdata = in_data;
      assign rd_data   = reg_rdata;
    end
  endgenerate

  // ==========================================================================
  // Host
  // ==========================================================================
  // field_enable and field_offset are also read by the bound node checker.
  // verilator lint_off UNUSEDSIGNAL
  wire field_enable;
  wire [AST_PSN_OFFSET_W-1:0] field_offset;
  // verilator lint_on UNUSEDSIGNAL
  wire [W-1:0] ins_data;

  generate
    if (KIND == AST_PSN_NODE_SCAN) begin : g_scan
      wire scan_word;
      wire frame_end;
      wire field_fits;
      wire [FIELD_W-1:0] field_bits;
      wire [CH-1:0] resp_ins;
      wire compare_next;
      wire [AST_PSN_OFFSET_W-1:0] offset_next;

      assign scan_word = in_valid && (sb_kind == AST_PSN_KIND_SCAN);
      assign frame_end = scan_word && sb_fend;

      ast_psn_field #(
          .W (W),
          .CH(CH)
      ) u_field (
          .clk         (clk),
          .rst_n       (rst_n),
          .word_valid  (scan_word && field_enable),
          .word_data   (in_data),
          .word_index  (sb_fword),
          .offset_next (offset_next),
          .compare_next(compare_next),
          .resp        (resp_ins),
          .field_bits  (field_bits),
          .field_fits  (field_fits),
          .ins_data    (ins_data)
      );

      ast_psn_scan_host #(
          .DESC        (DESC),
          .FAIL_COUNT_W(FAIL_COUNT_W)
      ) u_scan_host (
          .clk             (clk),
          .rst_n           (rst_n),
          .reg_wr          (reg_wr),
          .reg_bcast       (reg_bcast),
          .reg_idx         (reg_idx),
          .reg_wdata       (reg_wdata),
          .reg_rdata       (reg_rdata),
          .frame_end       (frame_end),
          .frame_capture   (sb_capt),
          .frame_last_shift(sb_lshift),
          .field_fits      (field_fits),
          .field_bits      (field_bits),
          .cfg_enable      (field_enable),
          .cfg_offset      (field_offset),
          .cfg_compare_next(compare_next),
          .cfg_offset_next (offset_next),
          .resp_ins        (resp_ins),
          .scan_en         (scan_en),
          .scan_shift      (scan_shift),
          .capture_en      (capture_en),
          .scan_in         (scan_in),
          .scan_out        (scan_out)
      );

      assign rep_row_en   = {AST_PSN_SPARES{1'b0}};
      assign rep_row_addr = {REP_ADDR_W{1'b0}};
      assign rep_col_en   = {AST_PSN_SPARES{1'b0}};
      assign rep_col_io   = {REP_IO_W{1'b0}};
    end else begin : g_repair
      ast_psn_repair_host #(
          .NODE_ID(NODE_ID),
          .DESC   (DESC)
      ) u_repair_host (
          .clk         (clk),
          .rst_n       (rst_n),
          .reg_wr      (reg_wr),
          .reg_bcast   (reg_bcast),
          .reg_rd      (reg_rd),
          .reg_idx     (reg_idx),
          .reg_wdata   (reg_wdata),
          .reg_rdata   (reg_rdata),
          .fail_valid  (fail_valid),
          .fail_addr   (fail_addr),
          .fail_bits   (fail_bits),
          .rep_row_en  (rep_row_en),
          .rep_row_addr(rep_row_addr),
          .rep_col_en  (rep_col_en),
          .rep_col_io  (rep_col_io)
      );

      assign field_enable = 1'b0;
      assign field_offset = {AST_PSN_OFFSET_W{1'b0}};
      assign ins_data     = in_data;
      assign scan_en      = 1'b0;
      assign scan_shift   = 1'b0;
      assign capture_en   = 1'b0;
      assign scan_in      = {AST_PSN_CHAIN_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Output stage
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= {W{1'b0}};
      out_sb    <= {AST_PSN_SB_W{1'b0}};
    end else begin
      out_valid <= in_valid;
      out_data  <= rd_word ? rd_data : ins_data;
      out_sb    <= in_sb;
    end
  end

endmodule
