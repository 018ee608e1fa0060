// ============================================================================
// ast_fifo_store.v : fail record storage with parallel write ports
// ============================================================================

module ast_fifo_store #(
    parameter integer DEPTH    = 16,
    parameter integer SLOT_W   = 4,
    parameter integer RANK_W   = 3,
    parameter integer REC_W    = 147,
    parameter integer WR_PORTS = 8
) (
    clk,
    wr_en,
    wr_base,
    wr_rank,
    wr_data,
    rd_slot,
    rd_data
);

  input wire clk;
  input wire [WR_PORTS-1:0] wr_en;
  input wire [SLOT_W-1:0] wr_base;
  input wire [WR_PORTS*RANK_W-1:0] wr_rank;
  input wire [WR_PORTS*REC_W-1:0] wr_data;
  input wire [SLOT_W-1:0] rd_slot;
  output wire [REC_W-1:0] rd_data;

  // ==========================================================================
  // Slot write select
  // ==========================================================================
  // Port p writes slot wr_base + its rank. The offset of each slot from
  // wr_base comes from flops, so the late ranks meet only an equality test
  // and no adder. The writer never aims two enabled ports at one slot, so
  // the data select is a plain AND-OR over the ports.
  reg [DEPTH-1:0] slot_we;
  reg [DEPTH*REC_W-1:0] slot_wdata;
  reg [SLOT_W-1:0] offset;
  integer slot;
  integer port;

  always @(*) begin
    slot_we    = {DEPTH{1'b0}};
    slot_wdata = {(DEPTH * REC_W) {1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      offset = slot[SLOT_W-1:0] - wr_base;
      for (port = 0; port < WR_PORTS; port = port + 1) begin
        if (wr_en[port] && {{(SLOT_W - RANK_W) {1'b0}}, wr_rank[port*RANK_W+:RANK_W]} == offset) begin
          slot_we[slot] = 1'b1;
          slot_wdata[slot*REC_W+:REC_W] = slot_wdata[slot*REC_W+:REC_W] |
              wr_data[port*REC_W+:REC_W];
        end
      end
    end
  end

  // ==========================================================================
  // Record flops
  // ==========================================================================
  // Record data only, so the slots carry no reset. Occupancy is kept by the
  // FIFO control.
  reg [DEPTH*REC_W-1:0] slot_q;

  integer load_slot;

  always @(posedge clk) begin
    for (load_slot = 0; load_slot < DEPTH; load_slot = load_slot + 1) begin
      if (slot_we[load_slot]) begin
        slot_q[load_slot*REC_W+:REC_W] <= slot_wdata[load_slot*REC_W+:REC_W];
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  assign rd_data = slot_q[rd_slot*REC_W+:REC_W];

endmodule
