// ============================================================================
// ast_psn_bira.v : redundancy analyzer, sub-analyzers and solution choice
// ============================================================================

module ast_psn_bira #(
    parameter integer ROWS  = 1,
    parameter integer COLS  = 1,
    parameter integer ROW_W = 1,
    parameter integer IO_W  = 1,
    parameter integer WIDTH = 1
) (
    clk,
    rst_n,
    clear,
    repair_word,
    event_valid_es,
    event_row_es,
    event_bits_es,
    solution_ss,
    rows_used_ss,
    ios_used_ss,
    unrepairable_ss
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam integer SLOTS = AST_PSN_SPARES;
  localparam integer TOKENS = ROWS + COLS;
  localparam integer ROW_FIELD_W = 1 + ROW_W;
  localparam integer IO_FIELD_W = 1 + IO_W;
  localparam integer IO_BASE = ROWS * ROW_FIELD_W;
  localparam integer REP_W = ROWS * ROW_FIELD_W + COLS * IO_FIELD_W;
  localparam integer SPARE_CNT_W = 3;

  // lowest failing bits kept for the analysis, and their tally as a
  // thermometer of at least 1 to CANDIDATES + 1 bits
  localparam integer CANDIDATES = 4;
  localparam integer TALLY_W = CANDIDATES + 1;
  localparam integer LIST_W = CANDIDATES * IO_W;
  localparam integer LEVELS = (WIDTH > 1) ? ast_psn_clog2(WIDTH) : 1;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES;

  // token orders, as TOKENS-bit values with COLS ones in ascending order
  function integer ones_in;
    input integer value;
    integer bit_index;
    begin
      ones_in = 0;
      for (bit_index = 0; bit_index < TOKENS; bit_index = bit_index + 1) begin
        ones_in = ones_in + ((value >> bit_index) & 1);
      end
    end
  endfunction

  function integer order_count;
    input integer io_tokens;
    integer value;
    begin
      order_count = 0;
      for (value = 0; value < (1 << TOKENS); value = value + 1) begin
        if (ones_in(value) == io_tokens) order_count = order_count + 1;
      end
    end
  endfunction

  function integer order_of;
    input integer number;
    integer value;
    integer seen;
    begin
      order_of = 0;
      seen = 0;
      for (value = 0; value < (1 << TOKENS); value = value + 1) begin
        if (ones_in(value) == COLS) begin
          if (seen == number) order_of = value;
          seen = seen + 1;
        end
      end
    end
  endfunction

  localparam integer SUBS = order_count(COLS);

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [REP_W-1:0] repair_word;
  input wire event_valid_es;
  input wire [ROW_W-1:0] event_row_es;
  input wire [WIDTH-1:0] event_bits_es;
  output reg [REP_W-1:0] solution_ss;
  output reg [1:0] rows_used_ss;
  output reg [1:0] ios_used_ss;
  output reg unrepairable_ss;

  // ==========================================================================
  // Spares already in the repair register
  // ==========================================================================
  // A disabled spare loads as free with a zero address, so a sub-analyzer
  // word and the solution never carry a stale field.
  wire [SLOTS-1:0] pre_row_valid;
  wire [SLOTS*ROW_W-1:0] pre_row_addr;
  wire [SLOTS-1:0] pre_io_valid;
  wire [SLOTS*IO_W-1:0] pre_io_index;
  wire [REP_W-1:0] pre_word;

  genvar slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pre_row
      if (slot < ROWS) begin : g_used
        wire enable = repair_word[slot*ROW_FIELD_W];
        assign pre_row_valid[slot] = enable;
        assign pre_row_addr[slot*ROW_W+:ROW_W] =
            enable ? repair_word[slot*ROW_FIELD_W+1+:ROW_W] : {ROW_W{1'b0}};
        assign pre_word[slot*ROW_FIELD_W+:ROW_FIELD_W] = {pre_row_addr[slot*ROW_W+:ROW_W], enable};
      end else begin : g_none
        assign pre_row_valid[slot] = 1'b0;
        assign pre_row_addr[slot*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      end
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pre_io
      if (slot < COLS) begin : g_used
        wire enable = repair_word[IO_BASE+slot*IO_FIELD_W];
        wire [IO_W-1:0] index = repair_word[IO_BASE+slot*IO_FIELD_W+1+:IO_W];
        assign pre_io_valid[slot] = enable;
        assign pre_io_index[slot*IO_W+:IO_W] = enable ? index : {IO_W{1'b0}};
        assign pre_word[IO_BASE+slot*IO_FIELD_W+:IO_FIELD_W] = {
          pre_io_index[slot*IO_W+:IO_W], enable
        };
      end else begin : g_none
        assign pre_io_valid[slot] = 1'b0;
        assign pre_io_index[slot*IO_W+:IO_W] = {IO_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Lowest failing bits
  // ==========================================================================
  // A tree over the word merges the lists of its halves. A node keeps the
  // first CANDIDATES indices of the lower half and fills the rest from the
  // upper half by the lower tally, so every level is a small AND-OR and the
  // indices come out without a search over the word.
  reg [NODES*TALLY_W-1:0] tally;
  reg [NODES*LIST_W-1:0] list;
  reg [TALLY_W:0] lower_tally;
  reg [TALLY_W:0] upper_tally;
  reg [TALLY_W-1:0] merged_tally;
  reg [LIST_W-1:0] merged_list;
  integer leaf;
  integer branch;
  integer rank;
  integer split;

  always @(*) begin
    tally = {(NODES * TALLY_W) {1'b0}};
    list  = {(NODES * LIST_W) {1'b0}};

    // leaves
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin
      if (leaf < WIDTH) begin
        if (event_bits_es[leaf]) begin
          tally[(LEAVES+leaf)*TALLY_W] = 1'b1;
          list[(LEAVES+leaf)*LIST_W+:IO_W] = leaf[IO_W-1:0];
        end
      end
    end

    // merge, lower half first
    for (branch = LEAVES - 1; branch >= 1; branch = branch - 1) begin
      lower_tally = {tally[(2*branch)*TALLY_W+:TALLY_W], 1'b1};
      upper_tally = {tally[(2*branch+1)*TALLY_W+:TALLY_W], 1'b1};

      for (rank = 1; rank <= TALLY_W; rank = rank + 1) begin
        merged_tally[rank-1] = 1'b0;
        for (split = 0; split <= rank; split = split + 1) begin
          merged_tally[rank-1] = merged_tally[rank-1] |
              (lower_tally[split] & upper_tally[rank-split]);
        end
      end

      for (rank = 0; rank < CANDIDATES; rank = rank + 1) begin
        merged_list[rank*IO_W+:IO_W] = {IO_W{lower_tally[rank+1]}} &
            list[(2*branch)*LIST_W+rank*IO_W+:IO_W];
        for (split = 0; split <= rank; split = split + 1) begin
          merged_list[rank*IO_W+:IO_W] = merged_list[rank*IO_W+:IO_W] |
              ({IO_W{lower_tally[split] & !lower_tally[split+1]}} &
               list[(2*branch+1)*LIST_W+(rank-split)*IO_W+:IO_W]);
        end
      end

      tally[branch*TALLY_W+:TALLY_W] = merged_tally;
      list[branch*LIST_W+:LIST_W] = merged_list;
    end
  end

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // CLEAR drops the event entering this stage, so every event taken before
  // the CLEAR cycle is gone from the analysis. The candidates load in every
  // cycle, because the sub-analyzers read them only with event_valid_cs, and
  // an enable would add a level to the deepest path of the block.
  reg event_valid_cs;
  reg [ROW_W-1:0] event_row_cs;
  reg [CANDIDATES-1:0] candidate_valid_cs;
  reg [LIST_W-1:0] candidate_index_cs;
  reg candidate_many_cs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_cs     <= 1'b0;
      event_row_cs       <= {ROW_W{1'b0}};
      candidate_valid_cs <= {CANDIDATES{1'b0}};
      candidate_index_cs <= {LIST_W{1'b0}};
      candidate_many_cs  <= 1'b0;
    end else begin
      event_valid_cs     <= event_valid_es && !clear;
      event_row_cs       <= event_row_es;
      candidate_valid_cs <= tally[TALLY_W+:CANDIDATES];
      candidate_index_cs <= list[LIST_W+:LIST_W];
      candidate_many_cs  <= tally[TALLY_W+CANDIDATES];
    end
  end

  // ==========================================================================
  // Sub-analyzers
  // ==========================================================================
  wire [SUBS-1:0] sub_alive;
  wire [SUBS*SPARE_CNT_W-1:0] sub_spares;
  wire [SUBS*REP_W-1:0] sub_word;

  genvar sub;

  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : g_sub
      // slots beyond R and C stay empty
      // verilator lint_off UNUSEDSIGNAL
      wire [SLOTS-1:0] row_valid;
      wire [SLOTS*ROW_W-1:0] row_addr;
      wire [SLOTS-1:0] io_valid;
      wire [SLOTS*IO_W-1:0] io_index;
      // verilator lint_on UNUSEDSIGNAL

      ast_psn_bira_sub #(
          .ROWS (ROWS),
          .COLS (COLS),
          .ROW_W(ROW_W),
          .IO_W (IO_W),
          .ORDER(order_of(sub))
      ) u_sub (
          .clk               (clk),
          .rst_n             (rst_n),
          .clear             (clear),
          .pre_row_valid     (pre_row_valid),
          .pre_row_addr      (pre_row_addr),
          .pre_io_valid      (pre_io_valid),
          .pre_io_index      (pre_io_index),
          .event_valid_cs    (event_valid_cs),
          .event_row_cs      (event_row_cs),
          .candidate_valid_cs(candidate_valid_cs),
          .candidate_index_cs(candidate_index_cs),
          .candidate_many_cs (candidate_many_cs),
          .alive_as          (sub_alive[sub]),
          .spares_as         (sub_spares[sub*SPARE_CNT_W+:SPARE_CNT_W]),
          .row_valid_as      (row_valid),
          .row_addr_as       (row_addr),
          .io_valid_as       (io_valid),
          .io_index_as       (io_index)
      );

      for (slot = 0; slot < ROWS; slot = slot + 1) begin : g_row_field
        assign sub_word[sub*REP_W+slot*ROW_FIELD_W+:ROW_FIELD_W] = {
          row_addr[slot*ROW_W+:ROW_W], row_valid[slot]
        };
      end

      for (slot = 0; slot < COLS; slot = slot + 1) begin : g_io_field
        assign sub_word[sub*REP_W+IO_BASE+slot*IO_FIELD_W+:IO_FIELD_W] = {
          io_index[slot*IO_W+:IO_W], io_valid[slot]
        };
      end
    end
  endgenerate

  // ==========================================================================
  // Solution choice
  // ==========================================================================
  // A sub-analyzer is chosen when no live one below it uses as few spares and
  // no live one above it uses fewer.
  reg [SUBS-1:0] chosen;
  reg [REP_W-1:0] chosen_word;
  integer mine;
  integer other;
  integer pick;

  always @(*) begin
    for (mine = 0; mine < SUBS; mine = mine + 1) begin
      chosen[mine] = sub_alive[mine];
      for (other = 0; other < SUBS; other = other + 1) begin
        if (other < mine && sub_alive[other] &&
            sub_spares[other*SPARE_CNT_W+:SPARE_CNT_W] <= sub_spares[mine*SPARE_CNT_W+:SPARE_CNT_W])
          chosen[mine] = 1'b0;
        if (other > mine && sub_alive[other] &&
            sub_spares[other*SPARE_CNT_W+:SPARE_CNT_W] < sub_spares[mine*SPARE_CNT_W+:SPARE_CNT_W])
          chosen[mine] = 1'b0;
      end
    end
  end

  always @(*) begin
    chosen_word = {REP_W{1'b0}};
    for (pick = 0; pick < SUBS; pick = pick + 1) begin
      if (chosen[pick]) chosen_word = chosen_word | sub_word[pick*REP_W+:REP_W];
    end
  end

  // ==========================================================================
  // Spares in use
  // ==========================================================================
  function [1:0] rows_in;
    input [REP_W-1:0] word;
    integer field;
    begin
      rows_in = 2'd0;
      for (field = 0; field < ROWS; field = field + 1)
      rows_in = rows_in + {1'b0, word[field*ROW_FIELD_W]};
    end
  endfunction

  function [1:0] ios_in;
    input [REP_W-1:0] word;
    integer field;
    begin
      ios_in = 2'd0;
      for (field = 0; field < COLS; field = field + 1)
      ios_in = ios_in + {1'b0, word[IO_BASE+field*IO_FIELD_W]};
    end
  endfunction

  wire [1:0] pre_rows_used = rows_in(pre_word);
  wire [1:0] pre_ios_used = ios_in(pre_word);
  wire [1:0] chosen_rows_used = rows_in(chosen_word);
  wire [1:0] chosen_ios_used = ios_in(chosen_word);

  // ==========================================================================
  // Status stage
  // ==========================================================================
  // CLEAR loads the value that the cleared state gives, so the status is
  // current from the next cycle like every other change.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solution_ss     <= {REP_W{1'b0}};
      rows_used_ss    <= 2'd0;
      ios_used_ss     <= 2'd0;
      unrepairable_ss <= 1'b0;
    end else if (clear) begin
      solution_ss     <= pre_word;
      rows_used_ss    <= pre_rows_used;
      ios_used_ss     <= pre_ios_used;
      unrepairable_ss <= 1'b0;
    end else begin
      solution_ss     <= chosen_word;
      rows_used_ss    <= chosen_rows_used;
      ios_used_ss     <= chosen_ios_used;
      unrepairable_ss <= !(|sub_alive);
    end
  end

endmodule
