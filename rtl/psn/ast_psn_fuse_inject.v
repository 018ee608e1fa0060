// ============================================================================
// ast_psn_fuse_inject.v : load packet stream into the root
// ============================================================================

module ast_psn_fuse_inject #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    begin_load,
    finish,
    rec_valid,
    rec_node,
    rec_word,
    rec_take,
    inj_valid,
    inj_data,
    apply_last
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"
  `include "ast_psn_crc_fn.vh"

  // ==========================================================================
  // Sizes and values
  // ==========================================================================
  localparam integer W = AST_PSN_W;
  localparam integer RWMAX = AST_PSN_RWMAX;
  localparam integer WORDS_PER_REG = AST_PSN_WORDS_PER_REG;
  localparam integer COUNT_W = 2;
  localparam integer LAST_WORD = WORDS_PER_REG - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = LAST_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  localparam [AST_PSN_HDR_LEN_W-1:0] LEN_ONE = 1;
  localparam [AST_PSN_HDR_LEN_W-1:0] LEN_TWO = 2;
  localparam [AST_PSN_ID_W-1:0] BCAST = AST_PSN_BCAST_ID[AST_PSN_ID_W-1:0];
  localparam [AST_PSN_REG_W-1:0] VAL_LOAD_CLEAR = 1 << AST_PSN_RHCMD_LOAD_CLEAR;
  localparam [AST_PSN_REG_W-1:0] VAL_APPLY = 1 << AST_PSN_RHCMD_APPLY;

  // ==========================================================================
  // Parts of the stream
  // ==========================================================================
  localparam integer PART_W = 4;
  localparam [PART_W-1:0] PART_IDLE = 4'd0;
  localparam [PART_W-1:0] PART_SYNC = 4'd1;
  localparam [PART_W-1:0] PART_CLR_HDR = 4'd2;
  localparam [PART_W-1:0] PART_CLR_VAL = 4'd3;
  localparam [PART_W-1:0] PART_REC_HDR = 4'd4;
  localparam [PART_W-1:0] PART_REC_LO = 4'd5;
  localparam [PART_W-1:0] PART_REC_HI = 4'd6;
  localparam [PART_W-1:0] PART_APL_HDR = 4'd7;
  localparam [PART_W-1:0] PART_APL_VAL = 4'd8;
  localparam [PART_W-1:0] PART_WAIT = 4'd9;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire begin_load;
  input wire finish;
  input wire rec_valid;
  input wire [AST_PSN_ID_W-1:0] rec_node;
  input wire [RWMAX-1:0] rec_word;
  output wire rec_take;
  output reg inj_valid;
  output wire [W-1:0] inj_data;
  output wire apply_last;

  // ==========================================================================
  // Header with CRC
  // ==========================================================================
  function [AST_PSN_HDR_W-1:0] header;
    input [AST_PSN_HDR_OP_W-1:0] opcode;
    input [AST_PSN_ID_W-1:0] node;
    input [AST_PSN_IDX_W-1:0] index;
    input [AST_PSN_HDR_LEN_W-1:0] length;
    reg [AST_PSN_HDR_CRC_LSB-1:0] fields;
    begin
      fields = {length, index, node, opcode};
      header = {ast_psn_crc8(fields), fields};
    end
  endfunction

  localparam [AST_PSN_HDR_W-1:0] HDR_COMMAND = header(
      AST_PSN_OP_REG_WRITE, BCAST, AST_PSN_R_RH_CMD, LEN_ONE
  );

  // ==========================================================================
  // Word shifter
  // ==========================================================================
  reg [PART_W-1:0] part_os;
  reg [COUNT_W-1:0] count_os;
  reg [AST_PSN_REG_W-1:0] value_os;
  reg [RWMAX-1:0] word_os;
  reg [PART_W-1:0] part_next;
  reg [AST_PSN_REG_W-1:0] value_next;

  // verilator lint_off UNUSEDSIGNAL
  wire [AST_PSN_REG_W+W-1:0] value_wide = {{W{1'b0}}, value_os};
  // verilator lint_on UNUSEDSIGNAL
  wire [AST_PSN_REG_W-1:0] value_shifted = value_wide[W+:AST_PSN_REG_W];
  wire [AST_PSN_REPAIR_W-1:0] word_wide = {{(AST_PSN_REPAIR_W - RWMAX) {1'b0}}, word_os};
  wire value_end = inj_valid && (count_os == COUNT_LAST);
  wire choose = (part_os == PART_WAIT) ||
      (value_end && ((part_os == PART_CLR_VAL) || (part_os == PART_REC_HI)));

  assign rec_take   = choose && rec_valid;
  assign apply_last = value_end && (part_os == PART_APL_VAL);
  assign inj_data   = value_os[W-1:0];

  // next value at the end of the current one
  always @(*) begin
    part_next  = part_os;
    value_next = value_os;
    if (choose) begin
      if (rec_valid) begin
        part_next  = PART_REC_HDR;
        value_next = header(AST_PSN_OP_REG_WRITE, rec_node, AST_PSN_R_RH_LOAD_LO, LEN_TWO);
      end else if (finish) begin
        part_next  = PART_APL_HDR;
        value_next = HDR_COMMAND;
      end else begin
        part_next = PART_WAIT;
      end
    end else begin
      case (part_os)
        PART_IDLE: begin
          if (begin_load) begin
            part_next  = PART_SYNC;
            value_next = AST_PSN_SYNC_HEADER;
          end
        end
        PART_SYNC: begin
          part_next  = PART_CLR_HDR;
          value_next = HDR_COMMAND;
        end
        PART_CLR_HDR: begin
          part_next  = PART_CLR_VAL;
          value_next = VAL_LOAD_CLEAR;
        end
        PART_REC_HDR: begin
          part_next  = PART_REC_LO;
          value_next = word_wide[0+:AST_PSN_REG_W];
        end
        PART_REC_LO: begin
          part_next  = PART_REC_HI;
          value_next = word_wide[AST_PSN_REG_W+:AST_PSN_REG_W];
        end
        PART_APL_HDR: begin
          part_next  = PART_APL_VAL;
          value_next = VAL_APPLY;
        end
        default: begin
          part_next = PART_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_os   <= PART_IDLE;
      count_os  <= {COUNT_W{1'b0}};
      value_os  <= {AST_PSN_REG_W{1'b0}};
      word_os   <= {RWMAX{1'b0}};
      inj_valid <= 1'b0;
    end else if (inj_valid && !value_end) begin
      count_os <= count_os + COUNT_ONE;
      value_os <= value_shifted;
    end else if (inj_valid || choose || (part_os == PART_IDLE)) begin
      part_os   <= part_next;
      count_os  <= {COUNT_W{1'b0}};
      value_os  <= value_next;
      inj_valid <= (part_next != PART_IDLE) && (part_next != PART_WAIT);
      if (rec_take) word_os <= rec_word;
    end
  end

endmodule
