// ============================================================================
// ast_psn_ingress_chk.sv : ingress sideband and acceptance assertions
// ============================================================================

module ast_psn_ingress_chk #(
    parameter integer W         = 16,
    parameter integer NUM_NODES = 1
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    load_active,
    inj_valid,
    inj_data,
    frame_last_word,
    valid_is,
    data_is,
    fuse_is,
    restart_is,
    reg_wr,
    reg_rd,
    reg_idx,
    err_drop,
    out_valid,
    out_data,
    out_sb
);

  `include "ast_psn_defs.vh"

  localparam integer WORDS_PER_REG = AST_PSN_REG_W / W;
  localparam logic [AST_PSN_POS_W-1:0] LAST_POS = AST_PSN_POS_W'(WORDS_PER_REG - 1);
  localparam integer FWORD_W = AST_PSN_SB_FWORD_W;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [W-1:0] in_data;
  input logic load_active;
  input logic inj_valid;
  input logic [W-1:0] inj_data;
  input logic [FWORD_W-1:0] frame_last_word;
  input logic valid_is;
  input logic [W-1:0] data_is;
  input logic fuse_is;
  input logic restart_is;
  input logic reg_wr;
  input logic reg_rd;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic err_drop;
  input logic out_valid;
  input logic [W-1:0] out_data;
  input logic [AST_PSN_SB_W-1:0] out_sb;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Sideband fields
  // ==========================================================================
  logic [1:0] kind;
  logic [AST_PSN_ID_W-1:0] id;
  logic [AST_PSN_IDX_W-1:0] reg_num;
  logic [AST_PSN_POS_W-1:0] pos;
  logic write;
  logic [FWORD_W-1:0] fword;
  logic fend;
  logic capt;
  logic lshift;

  assign kind = out_sb[AST_PSN_SB_KIND_LSB+:2];
  assign id = out_sb[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W];
  assign reg_num = out_sb[AST_PSN_SB_REG_LSB+:AST_PSN_IDX_W];
  assign pos = out_sb[AST_PSN_SB_POS_LSB+:AST_PSN_POS_W];
  assign write = out_sb[AST_PSN_SB_WRITE_BIT];
  assign fword = out_sb[AST_PSN_SB_FWORD_LSB+:FWORD_W];
  assign fend = out_sb[AST_PSN_SB_FEND_BIT];
  assign capt = out_sb[AST_PSN_SB_CAPT_BIT];
  assign lshift = out_sb[AST_PSN_SB_LSHIFT_BIT];

  logic reg_fields_zero;
  logic scan_fields_zero;

  assign reg_fields_zero  = (id == '0) && (reg_num == '0) && (pos == '0) && !write;
  assign scan_fields_zero = (fword == '0) && !fend && !capt && !lshift;

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  a_pin_word_taken :
  assert property (rst_n && !load_active && in_valid |=> valid_is && !fuse_is && data_is == $past(in_data));

  a_pin_word_dropped :
  assert property (rst_n && load_active && in_valid && !inj_valid |=> !valid_is);

  a_drop_flagged :
  assert property (rst_n && load_active && in_valid |=> err_drop);

  a_injected_word_taken :
  assert property (rst_n && load_active && inj_valid |=> valid_is && fuse_is && data_is == $past(inj_data));

  a_no_word :
  assert property (!(load_active ? inj_valid : in_valid) |=> !valid_is);

  a_first_load_cycle_empty :
  assert property (load_active && !$past(load_active) |-> !inj_valid);

  // The input register one edge later, for the chain head checks. A word
  // reaches the chain head unchanged unless it carries node 0 read data.
  logic was_valid;
  logic was_fuse;
  logic [W-1:0] was_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_valid <= 1'b0;
      was_fuse  <= 1'b0;
      was_data  <= '0;
    end else begin
      was_valid <= valid_is;
      was_fuse  <= valid_is && fuse_is;
      was_data  <= data_is;
    end
  end

  a_head_follows :
  assert property (out_valid == was_valid && out_sb[AST_PSN_SB_FUSE_BIT] == was_fuse);

  a_head_word :
  assert property (out_valid |-> out_data == was_data ||
      (kind == AST_PSN_KIND_REG && id == '0 && !write));

  // ==========================================================================
  // Fields by kind
  // ==========================================================================
  a_idle_sideband_zero :
  assert property (!out_valid |-> out_sb == '0);

  a_header_fields_zero :
  assert property (out_valid && (kind == AST_PSN_KIND_HDR || kind == AST_PSN_KIND_DISC) |->
      reg_fields_zero && scan_fields_zero);

  a_reg_fields :
  assert property (out_valid && kind == AST_PSN_KIND_REG |-> scan_fields_zero && pos <= LAST_POS);

  // a packet for an absent node is discarded, so no node can take it
  a_reg_target_present :
  assert property (out_valid && kind == AST_PSN_KIND_REG |->
      id <= NUM_NODES || id == AST_PSN_BCAST_ID);

  a_scan_fields :
  assert property (out_valid && kind == AST_PSN_KIND_SCAN |-> reg_fields_zero);

  a_lshift_on_shift_frame :
  assert property (out_valid && lshift |-> kind == AST_PSN_KIND_SCAN && !capt);

  // ==========================================================================
  // Word order within registers and frames
  // ==========================================================================
  // The previous valid word, kept for the counting checks.
  logic prev_seen;
  logic [AST_PSN_SB_W-1:0] prev_sb;
  logic [FWORD_W-1:0] scan_last_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_seen <= 1'b0;
      prev_sb   <= '0;
    end else if (out_valid) begin
      prev_seen <= 1'b1;
      prev_sb   <= out_sb;
    end
  end

  logic [1:0] prev_kind;
  logic [AST_PSN_POS_W-1:0] prev_pos;
  logic [FWORD_W-1:0] prev_fword;
  logic prev_fend;

  assign prev_kind  = prev_sb[AST_PSN_SB_KIND_LSB+:2];
  assign prev_pos   = prev_sb[AST_PSN_SB_POS_LSB+:AST_PSN_POS_W];
  assign prev_fword = prev_sb[AST_PSN_SB_FWORD_LSB+:FWORD_W];
  assign prev_fend  = prev_sb[AST_PSN_SB_FEND_BIT];

  // P of the current SCAN packet, read at its first frame word. No word
  // comes between a header and its first frame word, so FRAME is still the
  // value the header took.
  logic first_frame_word;

  assign first_frame_word = out_valid && kind == AST_PSN_KIND_SCAN && prev_seen &&
      prev_kind == AST_PSN_KIND_HDR;

  logic [FWORD_W-1:0] was_last_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_last_word <= '0;
    else was_last_word <= frame_last_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_last_word <= '0;
    else if (first_frame_word) scan_last_word <= was_last_word;
  end

  logic [FWORD_W-1:0] fword_limit;

  assign fword_limit = first_frame_word ? was_last_word : scan_last_word;

  // A load edge restarts the search and may cut a register or a frame. The
  // edge is seen at the decode of the next word or in a gap before it.
  logic cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_q <= 1'b0;
    else if (out_valid) cut_q <= restart_is;
    else cut_q <= cut_q | restart_is;
  end

  logic in_register;
  logic after_register;
  logic in_frame;

  assign in_register = prev_seen && prev_kind == AST_PSN_KIND_REG && prev_pos != LAST_POS;
  assign after_register = prev_seen && prev_kind == AST_PSN_KIND_REG && prev_pos == LAST_POS;
  assign in_frame = prev_seen && prev_kind == AST_PSN_KIND_SCAN && !prev_fend;

  a_register_first_pos :
  assert property (out_valid && kind == AST_PSN_KIND_REG && !in_register |-> pos == '0);

  a_register_next_pos :
  assert property (out_valid && in_register && !cut_q |-> kind == AST_PSN_KIND_REG &&
      pos == prev_pos + 1'b1 && id == prev_sb[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W] &&
      reg_num == prev_sb[AST_PSN_SB_REG_LSB+:AST_PSN_IDX_W] &&
      write == prev_sb[AST_PSN_SB_WRITE_BIT]);

  a_register_next_index :
  assert property (out_valid && kind == AST_PSN_KIND_REG && after_register && !cut_q |->
      id == prev_sb[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W] &&
      reg_num == prev_sb[AST_PSN_SB_REG_LSB+:AST_PSN_IDX_W] + 1'b1 &&
      write == prev_sb[AST_PSN_SB_WRITE_BIT]);

  a_frame_first_word :
  assert property (out_valid && kind == AST_PSN_KIND_SCAN && !in_frame |-> fword == '0);

  a_frame_next_word :
  assert property (out_valid && in_frame && !cut_q |->
      kind == AST_PSN_KIND_SCAN && fword == prev_fword + 1'b1 &&
      capt == prev_sb[AST_PSN_SB_CAPT_BIT] && lshift == prev_sb[AST_PSN_SB_LSHIFT_BIT]);

  a_frame_end :
  assert property (out_valid && kind == AST_PSN_KIND_SCAN |->
      fword <= fword_limit && fend == (fword == fword_limit));

  // ==========================================================================
  // Node 0 register access
  // ==========================================================================
  // register interface of the word now at the chain head
  logic was_wr;
  logic was_rd;
  logic [AST_PSN_IDX_W-1:0] was_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_wr  <= 1'b0;
      was_rd  <= 1'b0;
      was_idx <= '0;
    end else begin
      was_wr  <= reg_wr;
      was_rd  <= reg_rd;
      was_idx <= reg_idx;
    end
  end

  logic root_word;

  assign root_word = out_valid && kind == AST_PSN_KIND_REG && id == '0;

  a_write_at_last_word :
  assert property (was_wr |-> root_word && write && pos == LAST_POS && reg_num == was_idx);

  a_read_at_first_word :
  assert property (was_rd |-> root_word && !write && pos == '0 && reg_num == was_idx);

  a_root_access_served :
  assert property (root_word |-> (write && pos == LAST_POS) == was_wr &&
      (!write && pos == '0) == was_rd);

  a_one_access :
  assert property (!(reg_wr && reg_rd));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_frame_end :
  cover property (out_valid && kind == AST_PSN_KIND_SCAN && fend && lshift);

  c_capture_frame :
  cover property (out_valid && kind == AST_PSN_KIND_SCAN && fend && capt);

  c_root_read :
  cover property (reg_rd);

  c_root_write :
  cover property (reg_wr);

  c_drop :
  cover property (err_drop);

endmodule

bind ast_psn_ingress ast_psn_ingress_chk #(
    .W        (W),
    .NUM_NODES(NUM_NODES)
) u_ingress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_data        (in_data),
    .load_active    (load_active),
    .inj_valid      (inj_valid),
    .inj_data       (inj_data),
    .frame_last_word(frame_last_word),
    .valid_is       (valid_is),
    .data_is        (data_is),
    .fuse_is        (fuse_is),
    .restart_is     (restart_is),
    .reg_wr         (reg_wr),
    .reg_rd         (reg_rd),
    .reg_idx        (reg_idx),
    .err_drop       (err_drop),
    .out_valid      (out_valid),
    .out_data       (out_data),
    .out_sb         (out_sb)
);
