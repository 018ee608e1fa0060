// ============================================================================
// ast_psn_bira_sub.v : redundancy sub-analyzer for one token order
// ============================================================================

module ast_psn_bira_sub #(
    parameter integer ROWS  = 1,
    parameter integer COLS  = 1,
    parameter integer ROW_W = 1,
    parameter integer IO_W  = 1,
    parameter integer ORDER = 0
) (
    clk,
    rst_n,
    clear,
    pre_row_valid,
    pre_row_addr,
    pre_io_valid,
    pre_io_index,
    event_valid_cs,
    event_row_cs,
    candidate_valid_cs,
    candidate_index_cs,
    candidate_many_cs,
    alive_as,
    spares_as,
    row_valid_as,
    row_addr_as,
    io_valid_as,
    io_index_as
);

  `include "ast_psn_defs.vh"

  localparam integer SLOTS = AST_PSN_SPARES;
  localparam integer TOKENS = ROWS + COLS;
  localparam integer POS_W = 3;
  localparam integer SPARE_CNT_W = 3;
  localparam integer CANDIDATES = 4;
  localparam [1:0] ROW_SPARES = ROWS[1:0];
  localparam [1:0] IO_SPARES = COLS[1:0];

  // token walk result fields
  localparam integer WALK_POS_LSB = 0;
  localparam integer WALK_IOS_LSB = POS_W;
  localparam integer WALK_ROW_BIT = POS_W + 2;
  localparam integer WALK_FAIL_BIT = POS_W + 3;
  localparam integer WALK_W = POS_W + 4;

  // uncovered bit counts, three standing for three or more
  localparam [1:0] BITS_ONE = 2'd1;
  localparam [1:0] BITS_TWO = 2'd2;
  localparam [1:0] BITS_MANY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [SLOTS-1:0] pre_row_valid;
  input wire [SLOTS*ROW_W-1:0] pre_row_addr;
  input wire [SLOTS-1:0] pre_io_valid;
  input wire [SLOTS*IO_W-1:0] pre_io_index;
  input wire event_valid_cs;
  input wire [ROW_W-1:0] event_row_cs;
  input wire [CANDIDATES-1:0] candidate_valid_cs;
  input wire [CANDIDATES*IO_W-1:0] candidate_index_cs;
  input wire candidate_many_cs;
  output wire alive_as;
  output wire [SPARE_CNT_W-1:0] spares_as;
  output wire [SLOTS-1:0] row_valid_as;
  output wire [SLOTS*ROW_W-1:0] row_addr_as;
  output wire [SLOTS-1:0] io_valid_as;
  output wire [SLOTS*IO_W-1:0] io_index_as;

  // ==========================================================================
  // Token walk
  // ==========================================================================
  // Token t is bit TOKENS-1-t of ORDER, 1 for an IO token. A token whose kind
  // has no free spare is passed over, and a row token ends the word because
  // the row covers its remaining bits.
  function [WALK_W-1:0] token_walk;
    input [POS_W-1:0] pos;
    input [1:0] rows_free;
    input [1:0] ios_free;
    input [1:0] bits;
    integer token;
    reg done;
    reg use_row;
    reg [1:0] ios;
    reg [1:0] rows_left;
    reg [1:0] ios_left;
    reg [1:0] bits_left;
    reg [POS_W-1:0] next;
    begin
      done      = 1'b0;
      use_row   = 1'b0;
      ios       = 2'd0;
      rows_left = rows_free;
      ios_left  = ios_free;
      bits_left = bits;
      next      = pos;
      for (token = 0; token < TOKENS; token = token + 1) begin
        if (!done && token >= pos) begin
          if (ORDER[TOKENS-1-token]) begin
            if (ios_left != 2'd0) begin
              ios       = ios + 2'd1;
              ios_left  = ios_left - 2'd1;
              bits_left = bits_left - 2'd1;
              next      = token[POS_W-1:0] + 1'b1;
              done      = (bits_left == 2'd0);
            end
          end else if (rows_left != 2'd0) begin
            use_row = 1'b1;
            next    = token[POS_W-1:0] + 1'b1;
            done    = 1'b1;
          end
        end
      end
      token_walk = {!done, use_row, ios, next};
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  reg failed_q;
  reg [POS_W-1:0] pos_q;
  reg [SLOTS-1:0] row_valid_q;
  reg [SLOTS*ROW_W-1:0] row_addr_q;
  reg [SLOTS-1:0] io_valid_q;
  reg [SLOTS*IO_W-1:0] io_index_q;

  wire [1:0] rows_used = {1'b0, row_valid_q[0]} + {1'b0, row_valid_q[1]};
  wire [1:0] ios_used = {1'b0, io_valid_q[0]} + {1'b0, io_valid_q[1]};
  wire [1:0] free_rows = ROW_SPARES - rows_used;
  wire [1:0] free_ios = IO_SPARES - ios_used;

  // ==========================================================================
  // Row and IO cover
  // ==========================================================================
  wire row_hit = (row_valid_q[0] && row_addr_q[0+:ROW_W] == event_row_cs) ||
      (row_valid_q[1] && row_addr_q[ROW_W+:ROW_W] == event_row_cs);

  // Two allocated IOs cover at most two candidates, so the lowest uncovered
  // bit is among the first three and the second among the first four.
  reg [CANDIDATES-1:0] open;
  integer rank;

  always @(*) begin
    for (rank = 0; rank < CANDIDATES; rank = rank + 1) begin
      open[rank] = candidate_valid_cs[rank] &&
          !(io_valid_q[0] && io_index_q[0+:IO_W] == candidate_index_cs[rank*IO_W+:IO_W]) &&
          !(io_valid_q[1] && io_index_q[IO_W+:IO_W] == candidate_index_cs[rank*IO_W+:IO_W]);
    end
  end

  wire [IO_W-1:0] index0 = candidate_index_cs[0*IO_W+:IO_W];
  wire [IO_W-1:0] index1 = candidate_index_cs[1*IO_W+:IO_W];
  wire [IO_W-1:0] index2 = candidate_index_cs[2*IO_W+:IO_W];
  wire [IO_W-1:0] index3 = candidate_index_cs[3*IO_W+:IO_W];

  wire any_bit = |open;
  wire two_bits = (open[0] && (open[1] || open[2] || open[3])) ||
      (open[1] && (open[2] || open[3])) || (open[2] && open[3]);
  wire many_bits = candidate_many_cs || (open[0] && open[1] && (open[2] || open[3])) ||
      ((open[0] || open[1]) && open[2] && open[3]);

  // ==========================================================================
  // Lowest and second-lowest uncovered bit
  // ==========================================================================
  wire [IO_W-1:0] lowest_index = open[0] ? index0 : open[1] ? index1 : index2;
  wire [IO_W-1:0] second_index = open[0] ? (open[1] ? index1 : open[2] ? index2 : index3) :
      open[1] ? (open[2] ? index2 : index3) : index3;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // The walk depends on the state alone for each bit count, so the three
  // outcomes are formed early and the late count only selects one.
  wire [WALK_W-1:0] walk_one = token_walk(pos_q, free_rows, free_ios, BITS_ONE);
  wire [WALK_W-1:0] walk_two = token_walk(pos_q, free_rows, free_ios, BITS_TWO);
  wire [WALK_W-1:0] walk_many = token_walk(pos_q, free_rows, free_ios, BITS_MANY);

  wire [WALK_W-1:0] walk = many_bits ? walk_many : two_bits ? walk_two : walk_one;

  wire act = event_valid_cs && !failed_q && !row_hit && any_bit;
  wire walk_fail = walk[WALK_FAIL_BIT];
  wire walk_row = walk[WALK_ROW_BIT];
  wire [1:0] walk_ios = walk[WALK_IOS_LSB+:2];
  wire [POS_W-1:0] walk_pos = walk[WALK_POS_LSB+:POS_W];

  // ==========================================================================
  // Slot allocation
  // ==========================================================================
  // Two IOs in one word are taken only when both slots are free, so they go
  // to slots 0 and 1 in bit order.
  wire row_to_slot0 = walk_row && !row_valid_q[0];
  wire row_to_slot1 = walk_row && row_valid_q[0];
  wire io0_lowest = (walk_ios != 2'd0) && !io_valid_q[0];
  wire io1_lowest = (walk_ios == 2'd1) && io_valid_q[0];
  wire io1_second = (walk_ios == 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q    <= 1'b0;
      pos_q       <= {POS_W{1'b0}};
      row_valid_q <= {SLOTS{1'b0}};
      row_addr_q  <= {(SLOTS * ROW_W) {1'b0}};
      io_valid_q  <= {SLOTS{1'b0}};
      io_index_q  <= {(SLOTS * IO_W) {1'b0}};
    end else if (clear) begin
      failed_q    <= 1'b0;
      pos_q       <= {POS_W{1'b0}};
      row_valid_q <= pre_row_valid;
      row_addr_q  <= pre_row_addr;
      io_valid_q  <= pre_io_valid;
      io_index_q  <= pre_io_index;
    end else if (act && walk_fail) begin
      failed_q <= 1'b1;
    end else if (act) begin
      pos_q <= walk_pos;

      if (row_to_slot0) begin
        row_valid_q[0] <= 1'b1;
        row_addr_q[0+:ROW_W] <= event_row_cs;
      end
      if (row_to_slot1) begin
        row_valid_q[1] <= 1'b1;
        row_addr_q[ROW_W+:ROW_W] <= event_row_cs;
      end

      if (io0_lowest) begin
        io_valid_q[0] <= 1'b1;
        io_index_q[0+:IO_W] <= lowest_index;
      end
      if (io1_lowest) begin
        io_valid_q[1] <= 1'b1;
        io_index_q[IO_W+:IO_W] <= lowest_index;
      end
      if (io1_second) begin
        io_valid_q[1] <= 1'b1;
        io_index_q[IO_W+:IO_W] <= second_index;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign alive_as = !failed_q;
  assign spares_as = {1'b0, rows_used} + {1'b0, ios_used};
  assign row_valid_as = row_valid_q;
  assign row_addr_as = row_addr_q;
  assign io_valid_as = io_valid_q;
  assign io_index_as = io_index_q;

endmodule
