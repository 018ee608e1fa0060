// ============================================================================
// ast_order_file.v : sixteen-entry program order file
// ============================================================================

module ast_order_file (
    clk,
    rst_n,
    wr_en,
    wr_entry,
    wr_bytes,
    wr_data,
    entries
);

  `include "ast_defs.vh"

  localparam integer FILE_W = AST_ORDER_DEPTH * AST_ENTRY_BITS;

  // implemented bits per entry kind
  localparam [AST_ENTRY_BITS-1:0] KIND_BITS = 32'hC000_0000;
  localparam [AST_ENTRY_BITS-1:0] ELEMENT_BITS = 32'h0000_777F;
  localparam [AST_ENTRY_BITS-1:0] LOOP_BITS = 32'h0000_00F1;
  localparam [AST_ENTRY_BITS-1:0] PAUSE_BITS = 32'h0000_0001;

  // power-on program, March C-
  localparam [AST_ENTRY_BITS-1:0] END_ENTRY = 32'hC000_0000;
  localparam [FILE_W-1:0] POWER_ON_PROGRAM = {
    {10{END_ENTRY}},
    32'h0000_0002,
    32'h0000_0025,
    32'h0000_0024,
    32'h0000_0005,
    32'h0000_0004,
    32'h0000_0000
  };

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [AST_ORDER_DEPTH-1:0] wr_entry;
  input wire [AST_ORDER_DEPTH*AST_STRB_W-1:0] wr_bytes;
  input wire [AST_ENTRY_BITS-1:0] wr_data;
  output reg [FILE_W-1:0] entries;

  // ==========================================================================
  // Next state
  // ==========================================================================
  function [AST_ENTRY_BITS-1:0] kind_mask;
    input [1:0] kind;
    begin
      case (kind)
        AST_KIND_ELEMENT: kind_mask = KIND_BITS | ELEMENT_BITS;
        AST_KIND_LOOP:    kind_mask = KIND_BITS | LOOP_BITS;
        AST_KIND_PAUSE:   kind_mask = KIND_BITS | PAUSE_BITS;
        default:          kind_mask = KIND_BITS;
      endcase
    end
  endfunction

  reg [FILE_W-1:0] entries_next;
  reg [AST_ENTRY_BITS-1:0] merged;
  integer byte_index;
  integer entry;

  // Every entry merges the written bytes on its own, under byte enables that
  // are decoded a cycle ahead, so no write goes through a read of the file.
  // Reserved bits follow the kind of the merged value, so a write that changes
  // only the kind byte also clears fields the new kind does not have.
  always @(*) begin
    entries_next = entries;
    for (entry = 0; entry < AST_ORDER_DEPTH; entry = entry + 1) begin
      merged = entries[entry*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      for (byte_index = 0; byte_index < AST_STRB_W; byte_index = byte_index + 1) begin
        if (wr_bytes[entry*AST_STRB_W+byte_index])
          merged[byte_index*8+:8] = wr_data[byte_index*8+:8];
      end
      merged = merged & kind_mask(merged[AST_ENT_KIND_LSB+:2]);
      if (wr_en && wr_entry[entry]) entries_next[entry*AST_ENTRY_BITS+:AST_ENTRY_BITS] = merged;
    end
  end

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) entries <= POWER_ON_PROGRAM;
    else entries <= entries_next;
  end

endmodule
