// ============================================================================
// ast_tr_window.v : transparent write-back address and data window
// ============================================================================

module ast_tr_window #(
    parameter integer DEPTH_LOG2 = 3,
    parameter integer ADDR_W     = 16
) (
    clk,
    rst_n,
    addr_wr_en,
    addr_wr_slot,
    addr_wr_data,
    data_wr_en,
    data_wr_slot,
    data_wr_data,
    rd_slot,
    rd_addr,
    rd_data
);

  `include "ast_defs.vh"

  localparam integer DEPTH = 1 << DEPTH_LOG2;

  input wire clk;
  input wire rst_n;
  input wire addr_wr_en;
  input wire [DEPTH_LOG2-1:0] addr_wr_slot;
  input wire [ADDR_W-1:0] addr_wr_data;
  input wire data_wr_en;
  input wire [DEPTH_LOG2-1:0] data_wr_slot;
  input wire [AST_DATA_W-1:0] data_wr_data;
  input wire [DEPTH_LOG2-1:0] rd_slot;
  output wire [ADDR_W-1:0] rd_addr;
  output wire [AST_DATA_W-1:0] rd_data;

  // ==========================================================================
  // Slots
  // ==========================================================================
  reg [DEPTH*ADDR_W-1:0] addr_slots;
  reg [DEPTH*AST_DATA_W-1:0] data_slots;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_slots <= {(DEPTH * ADDR_W) {1'b0}};
    end else if (addr_wr_en) begin
      addr_slots[addr_wr_slot*ADDR_W+:ADDR_W] <= addr_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slots <= {(DEPTH * AST_DATA_W) {1'b0}};
    end else if (data_wr_en) begin
      data_slots[data_wr_slot*AST_DATA_W+:AST_DATA_W] <= data_wr_data;
    end
  end

  assign rd_addr = addr_slots[rd_slot*ADDR_W+:ADDR_W];
  assign rd_data = data_slots[rd_slot*AST_DATA_W+:AST_DATA_W];

endmodule
