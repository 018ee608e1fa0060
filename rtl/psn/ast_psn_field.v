// ============================================================================
// ast_psn_field.v : scan field extraction and response insertion
// ============================================================================

module ast_psn_field (
    clk,
    rst_n,
    word_valid,
    word_data,
    word_index,
    offset_next,
    compare_next,
    resp,
    field_bits,
    field_fits,
    ins_data
);

  `include "ast_psn_defs.vh"

  parameter integer W = 16;
  parameter integer CH = 1;

  localparam integer SHIFT_W = (W == 8) ? 3 : (W == 16) ? 4 : 5;
  localparam integer FIELD_W = 3 * CH;
  localparam integer SLOTS = (FIELD_W + W - 1) / W;
  localparam integer INS_SLOTS = (CH + W - 1) / W;
  localparam integer FIRST_W = AST_PSN_OFFSET_W - SHIFT_W;
  localparam integer BIT_W = AST_PSN_OFFSET_W + 1;
  localparam integer LAST_W = BIT_W - SHIFT_W;
  localparam integer WORD_NUM_W = FIRST_W + 1;
  localparam integer UNLOAD_LAST = CH - 1;
  localparam integer COMPARE_LAST = FIELD_W - 1;
  localparam [BIT_W-1:0] SPAN_UNLOAD = UNLOAD_LAST[BIT_W-1:0];
  localparam [BIT_W-1:0] SPAN_COMPARE = COMPARE_LAST[BIT_W-1:0];

  input wire clk;
  input wire rst_n;

  // frame word, qualified by the node
  input wire word_valid;
  input wire [W-1:0] word_data;
  input wire [AST_PSN_SB_FWORD_W-1:0] word_index;

  // host settings as they will be after this cycle, and the response
  input wire [AST_PSN_OFFSET_W-1:0] offset_next;
  input wire compare_next;
  input wire [CH-1:0] resp;

  output wire [FIELD_W-1:0] field_bits;
  output wire field_fits;
  output wire [W-1:0] ins_data;

  // ==========================================================================
  // Offset constants
  // ==========================================================================
  // The constants are loaded from the settings' next state, so they change
  // at the edge of the settings write and the per-word path starts at
  // registers: word compares, a rotate and a mask.
  wire [SHIFT_W-1:0] shift_next;
  wire [FIRST_W-1:0] first_next;
  // the low bits of last_next select no word
  // verilator lint_off UNUSEDSIGNAL
  wire [BIT_W-1:0] last_next;
  // verilator lint_on UNUSEDSIGNAL
  wire [W-1:0] low_next;
  reg [SHIFT_W-1:0] bit_shift_q;
  reg [W-1:0] low_part_q;
  reg [LAST_W-1:0] last_word_q;
  reg [(SLOTS+1)*WORD_NUM_W-1:0] slot_word_q;

  assign shift_next = offset_next[SHIFT_W-1:0];
  assign first_next = offset_next[AST_PSN_OFFSET_W-1:SHIFT_W];
  assign last_next  = {1'b0, offset_next} + (compare_next ? SPAN_COMPARE : SPAN_UNLOAD);

  genvar slot;
  genvar pos;
  genvar bit_num;
  generate
    for (pos = 0; pos < W; pos = pos + 1) begin : g_low_next
      localparam integer LIMIT = W - 1 - pos;
      assign low_next[pos] = ({1'b0, shift_next} <= LIMIT[SHIFT_W:0]);
    end
  endgenerate

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_shift_q <= {SHIFT_W{1'b0}};
      low_part_q  <= {W{1'b1}};
      last_word_q <= SPAN_UNLOAD[BIT_W-1:SHIFT_W];
      for (k = 0; k <= SLOTS; k = k + 1) begin
        slot_word_q[k*WORD_NUM_W+:WORD_NUM_W] <= k[WORD_NUM_W-1:0];
      end
    end else begin
      bit_shift_q <= shift_next;
      low_part_q  <= low_next;
      last_word_q <= last_next[BIT_W-1:SHIFT_W];
      for (k = 0; k <= SLOTS; k = k + 1) begin
        slot_word_q[k*WORD_NUM_W+:WORD_NUM_W] <= {1'b0, first_next} + k[WORD_NUM_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Word decode
  // ==========================================================================
  // Slot s of the field takes frame word first + s below the rotate's wrap
  // and word first + s + 1 above it.
  wire [WORD_NUM_W-1:0] index_wide;
  wire [SLOTS:0] slot_hit;

  assign index_wide = {{(WORD_NUM_W - AST_PSN_SB_FWORD_W) {1'b0}}, word_index};
  assign field_fits = {{(LAST_W - AST_PSN_SB_FWORD_W) {1'b0}}, word_index} >= last_word_q;

  generate
    for (slot = 0; slot <= SLOTS; slot = slot + 1) begin : g_slot_hit
      assign slot_hit[slot] = word_valid && (index_wide == slot_word_q[slot*WORD_NUM_W+:WORD_NUM_W]);
    end
  endgenerate

  // ==========================================================================
  // Extraction
  // ==========================================================================
  wire [2*W-1:0] word_twice;
  wire [W-1:0] word_rot;
  wire [FIELD_W-1:0] field_next;
  reg [FIELD_W-1:0] field_q;

  assign word_twice = {word_data, word_data};
  assign word_rot   = word_twice[{1'b0, bit_shift_q}+:W];

  generate
    for (bit_num = 0; bit_num < FIELD_W; bit_num = bit_num + 1) begin : g_extract
      localparam integer S = bit_num / W;
      localparam integer P = bit_num % W;
      wire take;
      assign take = (slot_hit[S] && low_part_q[P]) || (slot_hit[S+1] && !low_part_q[P]);
      assign field_next[bit_num] = take ? word_rot[P] : field_q[bit_num];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q <= {FIELD_W{1'b0}};
    end else if (word_valid) begin
      field_q <= field_next;
    end
  end

  // The frame's last word is merged here, so the host registers the whole
  // field at the edge that ends that word's cycle.
  assign field_bits = field_next;

  // ==========================================================================
  // Insertion
  // ==========================================================================
  wire [W-1:0] ins_rot;
  wire [W-1:0] mask_rot;
  wire [2*W-1:0] ins_twice;
  wire [2*W-1:0] mask_twice;
  wire [SHIFT_W-1:0] back_shift;
  wire [W-1:0] ins_word;
  wire [W-1:0] ins_mask;

  // only the first CH field bits take the response
  genvar ins_slot;
  generate
    for (pos = 0; pos < W; pos = pos + 1) begin : g_insert
      wire [INS_SLOTS-1:0] take;
      wire [INS_SLOTS-1:0] value;
      for (ins_slot = 0; ins_slot < INS_SLOTS; ins_slot = ins_slot + 1) begin : g_term
        if (ins_slot * W + pos < CH) begin : g_used
          assign take[ins_slot] = (slot_hit[ins_slot] && low_part_q[pos]) ||
              (slot_hit[ins_slot+1] && !low_part_q[pos]);
          assign value[ins_slot] = take[ins_slot] && resp[ins_slot*W+pos];
        end else begin : g_unused
          assign take[ins_slot]  = 1'b0;
          assign value[ins_slot] = 1'b0;
        end
      end
      assign mask_rot[pos] = |take;
      assign ins_rot[pos]  = |value;
    end
  endgenerate

  // Rotate back into frame bit order. W is a power of two, so a rotation by
  // W - shift is one by -shift modulo W, and the part select stays in range.
  assign back_shift = {SHIFT_W{1'b0}} - bit_shift_q;
  assign ins_twice  = {ins_rot, ins_rot};
  assign mask_twice = {mask_rot, mask_rot};
  assign ins_word   = ins_twice[{1'b0, back_shift}+:W];
  assign ins_mask   = mask_twice[{1'b0, back_shift}+:W];

  assign ins_data   = (ins_mask & ins_word) | (~ins_mask & word_data);

endmodule
