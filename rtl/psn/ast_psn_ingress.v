// ============================================================================
// ast_psn_ingress.v : root ingress, header decode and sideband
// ============================================================================

module ast_psn_ingress #(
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
    frame_shift_last,
    frame_pattern_last,
    reg_wr,
    reg_rd,
    reg_idx,
    reg_wdata,
    reg_rdata,
    err_crc,
    err_opcode,
    err_bcast_read,
    err_length,
    err_absent,
    err_drop,
    out_valid,
    out_data,
    out_sb
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_crc_fn.vh"

  localparam integer WORDS_PER_REG = AST_PSN_REG_W / W;
  localparam integer WINDOW_W = (WORDS_PER_REG > 1) ? AST_PSN_REG_W - W : 1;
  localparam integer HEADER_WORD_W = 2;
  localparam integer UNIT_WORD_W = AST_PSN_SB_FWORD_W;
  localparam integer UNITS_W = AST_PSN_HDR_LEN_W;
  localparam integer FRAME_NUM_W = AST_PSN_L_W + 1;
  localparam integer REG_END_W = AST_PSN_HDR_LEN_W + 1;

  localparam integer WORDS_LAST = WORDS_PER_REG - 1;
  localparam [HEADER_WORD_W-1:0] HEADER_LAST = WORDS_LAST[HEADER_WORD_W-1:0];
  localparam [UNIT_WORD_W-1:0] REG_UNIT_LAST = WORDS_LAST[UNIT_WORD_W-1:0];
  localparam [REG_END_W-1:0] REG_SLOTS = AST_PSN_REG_W[REG_END_W-1:0];
  localparam [AST_PSN_ID_W-1:0] LAST_NODE = NUM_NODES[AST_PSN_ID_W-1:0];
  localparam [AST_PSN_ID_W-1:0] BCAST = AST_PSN_BCAST_ID[AST_PSN_ID_W-1:0];
  localparam [AST_PSN_ID_W-1:0] ROOT = {AST_PSN_ID_W{1'b0}};
  localparam integer RESTART_BIT = AST_PSN_HDR_INDEX_LSB;

  // pattern of the reset FRAME value
  localparam [AST_PSN_L_W-1:0] RESET_L = AST_PSN_FRAME_RESET[AST_PSN_L_LSB+:AST_PSN_L_W];
  localparam [AST_PSN_C_W-1:0] RESET_C = AST_PSN_FRAME_RESET[AST_PSN_C_LSB+:AST_PSN_C_W];
  localparam [AST_PSN_L_W-1:0] RESET_SHIFT_LAST = RESET_L - 1'b1;
  localparam [FRAME_NUM_W-1:0] RESET_PATTERN_LAST = {1'b0, RESET_L} + {
    {(FRAME_NUM_W - AST_PSN_C_W) {1'b0}}, RESET_C
  } - 1'b1;

  // decode states
  localparam [1:0] MODE_SEARCH = 2'd0;
  localparam [1:0] MODE_HEADER = 2'd1;
  localparam [1:0] MODE_PAYLOAD = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // ingress pins
  input wire in_valid;
  input wire [W-1:0] in_data;

  // fuse controller injection
  input wire load_active;
  input wire inj_valid;
  input wire [W-1:0] inj_data;

  // frame format from the root registers
  input wire [UNIT_WORD_W-1:0] frame_last_word;
  input wire [AST_PSN_L_W-1:0] frame_shift_last;
  input wire [FRAME_NUM_W-1:0] frame_pattern_last;

  // node 0 register interface
  output wire reg_wr;
  output wire reg_rd;
  output wire [AST_PSN_IDX_W-1:0] reg_idx;
  output wire [AST_PSN_REG_W-1:0] reg_wdata;
  input wire [AST_PSN_REG_W-1:0] reg_rdata;

  // error pulses
  output wire err_crc;
  output wire err_opcode;
  output wire err_bcast_read;
  output wire err_length;
  output wire err_absent;
  output wire err_drop;

  // chain head
  output reg out_valid;
  output reg [W-1:0] out_data;
  output reg [AST_PSN_SB_W-1:0] out_sb;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg valid_is;
  reg [W-1:0] data_is;
  reg fuse_is;
  reg drop_is;
  reg restart_is;
  reg load_q;

  wire src_valid = load_active ? inj_valid : in_valid;
  wire [W-1:0] src_data = load_active ? inj_data : in_data;

  // The search restarts on both edges of load_active. The edge rides with
  // the word taken in the same cycle, so it acts at that word's decode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_is   <= 1'b0;
      data_is    <= {W{1'b0}};
      fuse_is    <= 1'b0;
      drop_is    <= 1'b0;
      restart_is <= 1'b0;
      load_q     <= 1'b0;
    end else begin
      valid_is   <= src_valid;
      data_is    <= src_data;
      fuse_is    <= load_active & inj_valid;
      drop_is    <= load_active & in_valid;
      restart_is <= load_active ^ load_q;
      load_q     <= load_active;
    end
  end

  // ==========================================================================
  // Word window
  // ==========================================================================
  // The last 32/W accepted words, newest highest. It serves the SYNC search,
  // the header and the value of a register write.
  wire [AST_PSN_REG_W-1:0] window;

  generate
    if (WORDS_PER_REG > 1) begin : g_window
      reg [WINDOW_W-1:0] window_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) window_q <= {WINDOW_W{1'b0}};
        else if (valid_is) window_q <= window[AST_PSN_REG_W-1:W];
      end

      assign window = {data_is, window_q};
    end else begin : g_no_window
      assign window = data_is;
    end
  endgenerate

  // ==========================================================================
  // Header fields
  // ==========================================================================
  wire [AST_PSN_HDR_OP_W-1:0] hdr_op = window[AST_PSN_HDR_OP_LSB+:AST_PSN_HDR_OP_W];
  wire [AST_PSN_ID_W-1:0] hdr_node = window[AST_PSN_HDR_NODE_LSB+:AST_PSN_ID_W];
  wire [AST_PSN_IDX_W-1:0] hdr_index = window[AST_PSN_HDR_INDEX_LSB+:AST_PSN_IDX_W];
  wire [UNITS_W-1:0] hdr_length = window[AST_PSN_HDR_LEN_LSB+:UNITS_W];
  wire [AST_PSN_CRC_W-1:0] hdr_crc = window[AST_PSN_HDR_CRC_LSB+:AST_PSN_CRC_W];

  wire is_sync_word = (window == AST_PSN_SYNC_HEADER);
  wire crc_ok = (ast_psn_crc8(window[AST_PSN_HDR_CRC_LSB-1:0]) == hdr_crc);
  wire op_write = (hdr_op == AST_PSN_OP_REG_WRITE);
  wire op_read = (hdr_op == AST_PSN_OP_REG_READ);
  wire op_scan = (hdr_op == AST_PSN_OP_SCAN);
  wire op_sync = (hdr_op == AST_PSN_OP_SYNC);
  wire op_reg = op_write | op_read;
  wire op_bad = ~(op_reg | op_scan | (op_sync & is_sync_word));
  wire bcast_read = op_read & (hdr_node == BCAST);
  wire [REG_END_W-1:0] reg_end = {{(REG_END_W - AST_PSN_IDX_W) {1'b0}}, hdr_index} + {1'b0, hdr_length};
  wire length_over = (reg_end > REG_SLOTS);
  wire node_absent = (hdr_node > LAST_NODE) & (hdr_node != BCAST);
  wire length_zero = (hdr_length == {UNITS_W{1'b0}});
  wire restart_flag = window[RESTART_BIT];

  // ==========================================================================
  // Decode state
  // ==========================================================================
  reg [1:0] mode_q;
  reg [HEADER_WORD_W-1:0] header_word_q;

  // payload of the current packet
  reg [1:0] payload_kind_q;
  reg [AST_PSN_ID_W-1:0] payload_id_q;
  reg payload_write_q;
  reg [UNIT_WORD_W-1:0] unit_last_q;
  reg [UNIT_WORD_W-1:0] unit_word_q;
  reg unit_word_last_q;
  reg [UNITS_W-1:0] units_left_q;
  reg last_unit_q;
  reg [AST_PSN_IDX_W-1:0] reg_idx_q;

  // pattern position, counted across SCAN packets
  reg [AST_PSN_L_W-1:0] shift_last_q;
  reg [FRAME_NUM_W-1:0] pattern_last_q;
  reg [FRAME_NUM_W-1:0] frame_num_q;
  reg capture_q;
  reg last_shift_q;
  reg pattern_end_q;

  wire [1:0] mode_now = restart_is ? MODE_SEARCH : mode_q;
  wire in_search = (mode_now == MODE_SEARCH);
  wire in_header = (mode_now == MODE_HEADER);
  wire in_payload = (mode_now == MODE_PAYLOAD);

  wire sync_found = valid_is & in_search & is_sync_word;
  wire hdr_word = valid_is & in_header;
  wire hdr_done = hdr_word & (header_word_q == HEADER_LAST);
  wire hdr_good = hdr_done & crc_ok;
  wire payload_word = valid_is & in_payload;
  wire unit_end = payload_word & unit_word_last_q;
  wire payload_end = unit_end & last_unit_q;
  wire frame_end = unit_end & (payload_kind_q == AST_PSN_KIND_SCAN);

  // a packet with payload follows this header
  wire hdr_payload = hdr_good & ~length_zero & ~(op_sync & is_sync_word);
  wire scan_taken = hdr_good & op_scan;
  wire scan_restart = scan_taken & restart_flag & ~length_zero;

  // ==========================================================================
  // Errors
  // ==========================================================================
  assign err_crc = hdr_done & ~crc_ok;
  assign err_opcode = hdr_good & op_bad;
  assign err_bcast_read = hdr_good & bcast_read;
  assign err_length = hdr_good & op_reg & ~bcast_read & length_over;
  assign err_absent = hdr_good & op_reg & ~length_over & node_absent;
  assign err_drop = drop_is;

  // ==========================================================================
  // Next decode state
  // ==========================================================================
  reg [1:0] mode_next;
  reg [HEADER_WORD_W-1:0] header_word_next;

  always @(*) begin
    mode_next = mode_now;
    header_word_next = header_word_q;
    if (sync_found) begin
      mode_next = MODE_HEADER;
      header_word_next = {HEADER_WORD_W{1'b0}};
    end else if (hdr_done) begin
      header_word_next = {HEADER_WORD_W{1'b0}};
      if (!crc_ok) mode_next = MODE_SEARCH;
      else if (hdr_payload) mode_next = MODE_PAYLOAD;
    end else if (hdr_word) begin
      header_word_next = header_word_q + 1'b1;
    end else if (payload_end) begin
      mode_next = MODE_HEADER;
      header_word_next = {HEADER_WORD_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_SEARCH;
      header_word_q <= {HEADER_WORD_W{1'b0}};
    end else begin
      mode_q <= mode_next;
      header_word_q <= header_word_next;
    end
  end

  // ==========================================================================
  // Payload framing
  // ==========================================================================
  // Every payload is counted as LENGTH units of one word, one register or
  // one frame, so no product of LENGTH and a unit size is formed.
  reg [1:0] hdr_kind;
  reg [UNIT_WORD_W-1:0] hdr_unit_last;

  always @(*) begin
    hdr_kind = AST_PSN_KIND_DISC;
    hdr_unit_last = {UNIT_WORD_W{1'b0}};
    if (op_reg) begin
      hdr_kind = (bcast_read | length_over | node_absent) ? AST_PSN_KIND_DISC : AST_PSN_KIND_REG;
      hdr_unit_last = REG_UNIT_LAST;
    end else if (op_scan) begin
      hdr_kind = AST_PSN_KIND_SCAN;
      hdr_unit_last = frame_last_word;
    end
  end

  wire [UNIT_WORD_W-1:0] unit_word_inc = unit_word_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_kind_q   <= AST_PSN_KIND_DISC;
      payload_id_q     <= {AST_PSN_ID_W{1'b0}};
      payload_write_q  <= 1'b0;
      unit_last_q      <= {UNIT_WORD_W{1'b0}};
      unit_word_q      <= {UNIT_WORD_W{1'b0}};
      unit_word_last_q <= 1'b0;
      units_left_q     <= {UNITS_W{1'b0}};
      last_unit_q      <= 1'b0;
      reg_idx_q        <= {AST_PSN_IDX_W{1'b0}};
    end else if (hdr_good) begin
      payload_kind_q   <= hdr_kind;
      payload_id_q     <= hdr_node;
      payload_write_q  <= op_write;
      unit_last_q      <= hdr_unit_last;
      unit_word_q      <= {UNIT_WORD_W{1'b0}};
      unit_word_last_q <= (hdr_unit_last == {UNIT_WORD_W{1'b0}});
      units_left_q     <= hdr_length;
      last_unit_q      <= (hdr_length == {{(UNITS_W - 1) {1'b0}}, 1'b1});
      reg_idx_q        <= hdr_index;
    end else if (unit_end) begin
      unit_word_q    <= {UNIT_WORD_W{1'b0}};
      unit_word_last_q   <= (unit_last_q == {UNIT_WORD_W{1'b0}});
      units_left_q    <= units_left_q - 1'b1;
      last_unit_q   <= (units_left_q == {{(UNITS_W - 2) {1'b0}}, 2'd2});
      reg_idx_q <= reg_idx_q + 1'b1;
    end else if (payload_word) begin
      unit_word_q <= unit_word_inc;
      unit_word_last_q <= (unit_word_inc == unit_last_q);
    end
  end

  // ==========================================================================
  // Pattern position
  // ==========================================================================
  // frame_num_q counts the frames of a pattern from 0. The flags belong to
  // the frame being sent: capture_q is frame_num >= L, last_shift_q is
  // frame_num == L - 1 and pattern_end_q is frame_num >= L + C - 1. They
  // are set one frame ahead, so P = 1 runs at full rate. A SCAN header that
  // lowers L or C below the frame reached ends the pattern at the next
  // frame end.
  wire [FRAME_NUM_W-1:0] frame_num_inc = frame_num_q + 1'b1;
  wire [FRAME_NUM_W-1:0] shift_last_wide = {1'b0, shift_last_q};
  wire [FRAME_NUM_W-1:0] frame_shift_wide = {1'b0, frame_shift_last};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_last_q   <= RESET_SHIFT_LAST;
      pattern_last_q <= RESET_PATTERN_LAST;
      frame_num_q    <= {FRAME_NUM_W{1'b0}};
      capture_q      <= 1'b0;
      last_shift_q   <= (RESET_SHIFT_LAST == {AST_PSN_L_W{1'b0}});
      pattern_end_q  <= 1'b0;
    end else if (scan_taken) begin
      shift_last_q   <= frame_shift_last;
      pattern_last_q <= frame_pattern_last;
      if (scan_restart) begin
        frame_num_q   <= {FRAME_NUM_W{1'b0}};
        capture_q     <= 1'b0;
        last_shift_q  <= (frame_shift_last == {AST_PSN_L_W{1'b0}});
        pattern_end_q <= 1'b0;
      end else begin
        capture_q     <= (frame_num_q > frame_shift_wide);
        last_shift_q  <= (frame_num_q == frame_shift_wide);
        pattern_end_q <= (frame_num_q >= frame_pattern_last);
      end
    end else if (frame_end) begin
      if (pattern_end_q) begin
        frame_num_q   <= {FRAME_NUM_W{1'b0}};
        capture_q     <= 1'b0;
        last_shift_q  <= (shift_last_q == {AST_PSN_L_W{1'b0}});
        pattern_end_q <= 1'b0;
      end else begin
        frame_num_q   <= frame_num_inc;
        capture_q     <= capture_q | last_shift_q;
        last_shift_q  <= (frame_num_inc == shift_last_wide);
        pattern_end_q <= (frame_num_inc >= pattern_last_q);
      end
    end
  end

  // ==========================================================================
  // Root register access
  // ==========================================================================
  wire root_word = payload_word & (payload_kind_q == AST_PSN_KIND_REG) & (payload_id_q == ROOT);
  wire root_read = root_word & ~payload_write_q;

  assign reg_rd = root_read & (unit_word_q == {UNIT_WORD_W{1'b0}});
  assign reg_wr = root_word & payload_write_q & unit_word_last_q;
  assign reg_idx = reg_idx_q;
  assign reg_wdata = window;

  // The first word of a read carries the live value and the later words
  // come from the snapshot taken with it.
  wire [W-1:0] read_word;

  generate
    if (WORDS_PER_REG > 1) begin : g_snapshot
      reg [WINDOW_W-1:0] snapshot_q;
      reg [W-1:0] snapshot_word;
      integer pos;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) snapshot_q <= {WINDOW_W{1'b0}};
        else if (reg_rd) snapshot_q <= reg_rdata[AST_PSN_REG_W-1:W];
      end

      always @(*) begin
        snapshot_word = reg_rdata[W-1:0];
        for (pos = 1; pos < WORDS_PER_REG; pos = pos + 1) begin
          if (unit_word_q == pos[UNIT_WORD_W-1:0]) snapshot_word = snapshot_q[(pos-1)*W+:W];
        end
      end

      assign read_word = snapshot_word;
    end else begin : g_no_snapshot
      assign read_word = reg_rdata;
    end
  endgenerate

  // ==========================================================================
  // Sideband
  // ==========================================================================
  reg [1:0] kind_now;
  reg [AST_PSN_SB_W-1:0] sb_next;

  always @(*) begin
    if (in_search) kind_now = AST_PSN_KIND_DISC;
    else if (in_header) kind_now = AST_PSN_KIND_HDR;
    else kind_now = payload_kind_q;

    sb_next = {AST_PSN_SB_W{1'b0}};
    sb_next[AST_PSN_SB_KIND_LSB+:2] = kind_now;
    if (kind_now == AST_PSN_KIND_REG) begin
      sb_next[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W] = payload_id_q;
      sb_next[AST_PSN_SB_REG_LSB+:AST_PSN_IDX_W] = reg_idx_q;
      sb_next[AST_PSN_SB_POS_LSB+:AST_PSN_POS_W] = unit_word_q[AST_PSN_POS_W-1:0];
      sb_next[AST_PSN_SB_WRITE_BIT] = payload_write_q;
    end
    if (kind_now == AST_PSN_KIND_SCAN) begin
      sb_next[AST_PSN_SB_FWORD_LSB+:AST_PSN_SB_FWORD_W] = unit_word_q;
      sb_next[AST_PSN_SB_FEND_BIT] = unit_word_last_q;
      sb_next[AST_PSN_SB_CAPT_BIT] = capture_q;
      sb_next[AST_PSN_SB_LSHIFT_BIT] = last_shift_q;
    end
    sb_next[AST_PSN_SB_FUSE_BIT] = fuse_is;
    if (!valid_is) sb_next = {AST_PSN_SB_W{1'b0}};
  end

  // ==========================================================================
  // Chain head register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= {W{1'b0}};
      out_sb    <= {AST_PSN_SB_W{1'b0}};
    end else begin
      out_valid <= valid_is;
      out_data  <= root_read ? read_word : data_is;
      out_sb    <= sb_next;
    end
  end

endmodule
