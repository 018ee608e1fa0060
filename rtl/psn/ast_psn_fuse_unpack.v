// ============================================================================
// ast_psn_fuse_unpack.v : fuse word reader and slot unpacker
// ============================================================================

module ast_psn_fuse_unpack #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    start,
    start_slot,
    start_bit,
    stop,
    fuse_rd_en,
    fuse_rd_addr,
    fuse_rd_data,
    slot_valid_ss,
    slot_ready,
    slot_bits_ss,
    slot_num_ss,
    slot_bit_ss,
    slot_last_ss,
    slot_blank_ss,
    slot_good_ss,
    slot_interrupted_ss,
    slot_parity_err_ss,
    slot_node_err_ss
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOT_W = AST_PSN_SLOT_BITS;
  localparam integer SLOTS = AST_PSN_SLOTS;
  localparam integer WORD_W = 32;
  localparam integer WORD_LSB = 5;
  localparam integer FUSE_WA = AST_PSN_FUSE_WA;
  localparam integer FUSE_BA = AST_PSN_FUSE_BA;
  localparam integer RDLAT = AST_PSN_FUSE_RDLAT;
  localparam integer SLOT_NUM_W = ast_psn_clog2(SLOTS + 1);
  localparam integer LAST_WORD = (SLOTS * SLOT_W - 1) / WORD_W;

  // The buffer has room for a partial slot and the words in flight. Reads
  // then run at two words in three cycles or better when every slot is
  // skipped, well inside the load bound.
  localparam integer BUF_W = SLOT_W - 1 + WORD_W * (RDLAT + 2);
  localparam integer POS_W = ast_psn_clog2(BUF_W + 2 * WORD_W + 1);

  localparam [POS_W-1:0] POS_WORD = WORD_W[POS_W-1:0];
  localparam [POS_W-1:0] POS_SLOT = SLOT_W[POS_W-1:0];
  localparam [POS_W-1:0] POS_FULL = BUF_W[POS_W-1:0];
  localparam integer FULL_TAKE = BUF_W + SLOT_W;
  localparam [POS_W-1:0] POS_FULL_TAKE = FULL_TAKE[POS_W-1:0];
  localparam integer HAS_SLOT = SLOT_W + WORD_W;
  localparam [POS_W-1:0] POS_HAS_SLOT = HAS_SLOT[POS_W-1:0];
  localparam integer LAST_SLOT = SLOTS - 1;
  localparam [SLOT_NUM_W-1:0] NUM_LAST = LAST_SLOT[SLOT_NUM_W-1:0];
  localparam [SLOT_NUM_W-1:0] NUM_ONE = 1;
  localparam [FUSE_BA-1:0] BIT_SLOT = SLOT_W[FUSE_BA-1:0];
  localparam [FUSE_WA-1:0] ADDR_LAST = LAST_WORD[FUSE_WA-1:0];
  localparam [FUSE_WA-1:0] ADDR_ONE = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // control
  input wire start;
  input wire [SLOT_NUM_W-1:0] start_slot;
  input wire [FUSE_BA-1:0] start_bit;
  input wire stop;

  // fuse read port
  output reg fuse_rd_en;
  output reg [FUSE_WA-1:0] fuse_rd_addr;
  input wire [WORD_W-1:0] fuse_rd_data;

  // slot stream
  output reg slot_valid_ss;
  input wire slot_ready;
  output reg [SLOT_W-1:0] slot_bits_ss;
  output reg [SLOT_NUM_W-1:0] slot_num_ss;
  output reg [FUSE_BA-1:0] slot_bit_ss;
  output reg slot_last_ss;
  output reg slot_blank_ss;
  output reg slot_good_ss;
  output reg slot_interrupted_ss;
  output reg slot_parity_err_ss;
  output reg slot_node_err_ss;

  // ==========================================================================
  // Repair host identifiers
  // ==========================================================================
  function [AST_PSN_DESC_SLOTS-1:0] repair_ids;
    input [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] nodes;
    input integer num_nodes;
    integer k;
    begin
      repair_ids = {AST_PSN_DESC_SLOTS{1'b0}};
      for (k = 1; k <= num_nodes; k = k + 1) begin
        if (ast_psn_kind(ast_psn_node_desc(nodes, k)) == AST_PSN_NODE_REPAIR) repair_ids[k] = 1'b1;
      end
    end
  endfunction

  localparam [AST_PSN_DESC_SLOTS-1:0] REPAIR_IDS = repair_ids(AST_PSN_NODE_DESC, AST_PSN_NUM_NODES);

  wire kill = start || stop;

  // ==========================================================================
  // Read requests
  // ==========================================================================
  reg run_rs;
  reg [FUSE_WA-1:0] addr_rs;
  reg [POS_W-1:0] used_rs;
  reg [RDLAT-1:0] flight_rs;
  wire issue;
  wire take;
  wire [RDLAT:0] flight_all = {flight_rs, fuse_rd_en};
  wire arrive = flight_all[RDLAT];

  // A slot taken in this cycle frees its bits for the word issued with it.
  assign issue = run_rs && !kill && ((used_rs <= POS_FULL) || (take && (used_rs <= POS_FULL_TAKE)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_rs       <= 1'b0;
      addr_rs      <= {FUSE_WA{1'b0}};
      fuse_rd_en   <= 1'b0;
      fuse_rd_addr <= {FUSE_WA{1'b0}};
      flight_rs    <= {RDLAT{1'b0}};
    end else begin
      fuse_rd_en <= issue;
      flight_rs  <= kill ? {RDLAT{1'b0}} : flight_all[RDLAT-1:0];
      if (start) begin
        run_rs  <= 1'b1;
        addr_rs <= start_bit[FUSE_BA-1:WORD_LSB];
      end else if (stop) begin
        run_rs <= 1'b0;
      end else if (issue) begin
        fuse_rd_addr <= addr_rs;
        addr_rs      <= addr_rs + ADDR_ONE;
        run_rs       <= (addr_rs != ADDR_LAST);
      end
    end
  end

  // ==========================================================================
  // Word capture
  // ==========================================================================
  reg data_valid_ds;
  reg [WORD_W-1:0] data_ds;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_ds <= 1'b0;
      data_ds       <= {WORD_W{1'b0}};
    end else begin
      data_valid_ds <= arrive && !kill;
      if (arrive) data_ds <= fuse_rd_data;
    end
  end

  // ==========================================================================
  // Bit buffer
  // ==========================================================================
  // top_bs is the buffer position of the next word plus one word, so the
  // first word of a slot that starts inside a word lands below bit 0 and
  // its leading bits drop out. Words are placed before the slot is taken,
  // which keeps the slot handshake off the shifter's amount.
  reg [BUF_W-1:0] buf_bs;
  reg [POS_W-1:0] top_bs;
  reg more_bs;
  reg [SLOT_NUM_W-1:0] next_num_bs;
  reg [FUSE_BA-1:0] next_bit_bs;

  wire has_slot = (top_bs >= POS_HAS_SLOT);
  // verilator lint_off UNUSEDSIGNAL
  wire [BUF_W+WORD_W-1:0] placed_wide = {{BUF_W{1'b0}}, data_ds} << top_bs;
  // verilator lint_on UNUSEDSIGNAL
  wire [BUF_W-1:0] placed = data_valid_ds ? placed_wide[WORD_W+:BUF_W] : {BUF_W{1'b0}};
  wire [BUF_W-1:0] merged = buf_bs | placed;
  wire [POS_W-1:0] top_step = data_valid_ds ? top_bs + POS_WORD : top_bs;
  wire [POS_W-1:0] used_step = issue ? used_rs + POS_WORD : used_rs;
  wire [POS_W-1:0] skip_top = POS_WORD - {{(POS_W - WORD_LSB) {1'b0}}, start_bit[WORD_LSB-1:0]};

  assign take = has_slot && more_bs && !kill && (!slot_valid_ss || slot_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_bs      <= {BUF_W{1'b0}};
      top_bs      <= POS_WORD;
      used_rs     <= POS_WORD;
      more_bs     <= 1'b0;
      next_num_bs <= {SLOT_NUM_W{1'b0}};
      next_bit_bs <= {FUSE_BA{1'b0}};
    end else if (start) begin
      buf_bs      <= {BUF_W{1'b0}};
      top_bs      <= skip_top;
      used_rs     <= skip_top;
      more_bs     <= (start_slot <= NUM_LAST);
      next_num_bs <= start_slot;
      next_bit_bs <= start_bit;
    end else if (stop) begin
      buf_bs  <= {BUF_W{1'b0}};
      more_bs <= 1'b0;
    end else begin
      buf_bs  <= take ? merged >> SLOT_W : merged;
      top_bs  <= take ? top_step - POS_SLOT : top_step;
      used_rs <= take ? used_step - POS_SLOT : used_step;
      if (take) begin
        more_bs     <= (next_num_bs != NUM_LAST);
        next_num_bs <= next_num_bs + NUM_ONE;
        next_bit_bs <= next_bit_bs + BIT_SLOT;
      end
    end
  end

  // ==========================================================================
  // Slot checks
  // ==========================================================================
  wire [SLOT_W-1:0] slot = buf_bs[SLOT_W-1:0];
  wire [AST_PSN_ID_W-1:0] slot_node = slot[AST_PSN_SLOT_NODE_LSB+:AST_PSN_ID_W];
  wire slot_blank = ~|slot;
  wire slot_valid_bit = slot[AST_PSN_SLOT_VALID_BIT];
  wire parity_ok = slot[AST_PSN_SLOT_PARITY_BIT] == ^slot[SLOT_W-1:AST_PSN_SLOT_NODE_LSB];
  wire node_ok = REPAIR_IDS[slot_node];

  // ==========================================================================
  // Slot register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_ss       <= 1'b0;
      slot_bits_ss        <= {SLOT_W{1'b0}};
      slot_num_ss         <= {SLOT_NUM_W{1'b0}};
      slot_bit_ss         <= {FUSE_BA{1'b0}};
      slot_last_ss        <= 1'b0;
      slot_blank_ss       <= 1'b0;
      slot_good_ss        <= 1'b0;
      slot_interrupted_ss <= 1'b0;
      slot_parity_err_ss  <= 1'b0;
      slot_node_err_ss    <= 1'b0;
    end else if (kill) begin
      slot_valid_ss <= 1'b0;
    end else if (take) begin
      slot_valid_ss       <= 1'b1;
      slot_bits_ss        <= slot;
      slot_num_ss         <= next_num_bs;
      slot_bit_ss         <= next_bit_bs;
      slot_last_ss        <= (next_num_bs == NUM_LAST);
      slot_blank_ss       <= slot_blank;
      slot_good_ss        <= slot_valid_bit && parity_ok && node_ok;
      slot_interrupted_ss <= !slot_blank && !slot_valid_bit;
      slot_parity_err_ss  <= slot_valid_bit && !parity_ok;
      slot_node_err_ss    <= slot_valid_bit && parity_ok && !node_ok;
    end else if (slot_ready) begin
      slot_valid_ss <= 1'b0;
    end
  end

endmodule
