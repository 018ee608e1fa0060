// ============================================================================
// ast_psn_crc_fn.vh : header CRC-8 function
// ============================================================================
// Included inside module bodies after ast_psn_defs.vh.

// ----------------------------------------------------------------------------
// Header CRC
// ----------------------------------------------------------------------------
// Bit 23 is shifted in first. The loop unrolls into an XOR tree of the 24
// header bits, so the function also serves in logic.
function [AST_PSN_CRC_W-1:0] ast_psn_crc8;
  input [AST_PSN_HDR_CRC_LSB-1:0] bits;
  integer i;
  reg [AST_PSN_CRC_W-1:0] crc;
  reg feedback;
  begin
    crc = {AST_PSN_CRC_W{1'b0}};
    for (i = AST_PSN_HDR_CRC_LSB - 1; i >= 0; i = i - 1) begin
      feedback = crc[AST_PSN_CRC_W-1] ^ bits[i];
      crc = {crc[AST_PSN_CRC_W-2:0], 1'b0} ^ (feedback ? AST_PSN_CRC_POLY : {AST_PSN_CRC_W{1'b0}});
    end
    ast_psn_crc8 = crc;
  end
endfunction
