// ============================================================================
// ast_psn_ingress_cov.sv : packet, gap and frame format cover points
// ============================================================================

module ast_psn_ingress_cov (
    clk,
    rst_n,
    valid_is,
    in_header,
    in_payload,
    header_word_q,
    payload_kind_q,
    unit_word_q,
    unit_last_q,
    sync_found,
    hdr_good,
    op_write,
    op_read,
    op_scan,
    op_sync,
    is_sync_word,
    frame_end,
    pattern_end_q,
    capture_q,
    shift_last_q,
    pattern_last_q,
    err_crc,
    err_opcode,
    err_bcast_read,
    err_length,
    err_absent,
    err_drop
);

  `include "ast_psn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic valid_is;
  input logic in_header;
  input logic in_payload;
  input logic [1:0] header_word_q;
  input logic [1:0] payload_kind_q;
  input logic [AST_PSN_SB_FWORD_W-1:0] unit_word_q;
  input logic [AST_PSN_SB_FWORD_W-1:0] unit_last_q;
  input logic sync_found;
  input logic hdr_good;
  input logic op_write;
  input logic op_read;
  input logic op_scan;
  input logic op_sync;
  input logic is_sync_word;
  input logic frame_end;
  input logic pattern_end_q;
  input logic capture_q;
  input logic [AST_PSN_L_W-1:0] shift_last_q;
  input logic [AST_PSN_L_W:0] pattern_last_q;
  input logic err_crc;
  input logic err_opcode;
  input logic err_bcast_read;
  input logic err_length;
  input logic err_absent;
  input logic err_drop;

  default clocking cb @(posedge clk);
  endclocking

  // C of the pattern whose last capture frame ends
  logic [AST_PSN_L_W:0] captures;
  assign captures = pattern_last_q - {1'b0, shift_last_q};

  // ==========================================================================
  // Packet kinds
  // ==========================================================================
  cov_packet_write :
  cover property (disable iff (!rst_n) hdr_good && op_write);

  cov_packet_read :
  cover property (disable iff (!rst_n) hdr_good && op_read);

  cov_packet_scan :
  cover property (disable iff (!rst_n) hdr_good && op_scan);

  // a SYNC that ends the search, and one decoded as a packet
  cov_packet_sync_search :
  cover property (disable iff (!rst_n) sync_found);

  cov_packet_sync :
  cover property (disable iff (!rst_n) hdr_good && op_sync && is_sync_word);

  // ==========================================================================
  // Errors found at the root
  // ==========================================================================
  cov_err_crc :
  cover property (disable iff (!rst_n) err_crc);

  cov_err_opcode :
  cover property (disable iff (!rst_n) err_opcode);

  cov_err_bcast_read :
  cover property (disable iff (!rst_n) err_bcast_read);

  cov_err_length :
  cover property (disable iff (!rst_n) err_length);

  cov_err_absent :
  cover property (disable iff (!rst_n) err_absent);

  cov_err_drop :
  cover property (disable iff (!rst_n) err_drop);

  // ==========================================================================
  // Gaps
  // ==========================================================================
  // A header and a register value are one word at W = 32, so these two have
  // no gap to cover in that row.
  cov_gap_header :
  cover property (disable iff (!rst_n) !valid_is && in_header && header_word_q != '0);

  cov_gap_register :
  cover property (disable iff (!rst_n)
      !valid_is && in_payload && payload_kind_q == AST_PSN_KIND_REG && unit_word_q != '0);

  cov_gap_frame :
  cover property (disable iff (!rst_n)
      !valid_is && in_payload && payload_kind_q == AST_PSN_KIND_SCAN && unit_word_q != '0);

  // ==========================================================================
  // Frame format
  // ==========================================================================
  cov_frame_p1 :
  cover property (disable iff (!rst_n) frame_end && unit_last_q == '0);

  cov_frame_p64 :
  cover property (disable iff (!rst_n) frame_end && unit_last_q == AST_PSN_SB_FWORD_W'(AST_PSN_P_MAX - 1));

  cov_pattern_c2 :
  cover property (disable iff (!rst_n) frame_end && pattern_end_q && capture_q && captures == 2);

  cov_pattern_c16 :
  cover property (disable iff (!rst_n) frame_end && pattern_end_q && capture_q && captures == 16);

endmodule

bind ast_psn_ingress ast_psn_ingress_cov u_ingress_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_is      (valid_is),
    .in_header     (in_header),
    .in_payload    (in_payload),
    .header_word_q (header_word_q),
    .payload_kind_q(payload_kind_q),
    .unit_word_q   (unit_word_q),
    .unit_last_q   (unit_last_q),
    .sync_found    (sync_found),
    .hdr_good      (hdr_good),
    .op_write      (op_write),
    .op_read       (op_read),
    .op_scan       (op_scan),
    .op_sync       (op_sync),
    .is_sync_word  (is_sync_word),
    .frame_end     (frame_end),
    .pattern_end_q (pattern_end_q),
    .capture_q     (capture_q),
    .shift_last_q  (shift_last_q),
    .pattern_last_q(pattern_last_q),
    .err_crc       (err_crc),
    .err_opcode    (err_opcode),
    .err_bcast_read(err_bcast_read),
    .err_length    (err_length),
    .err_absent    (err_absent),
    .err_drop      (err_drop)
);
