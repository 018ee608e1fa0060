// ============================================================================
// ast_psn_fuse_pgm.v : fuse record program and read-back sequencer
// ============================================================================

module ast_psn_fuse_pgm #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    go,
    rec_node,
    rec_word,
    pulse_width,
    end_slot,
    end_bit,
    busy,
    up_start,
    up_slot,
    up_bit,
    up_stop,
    up_ready,
    slot_valid_ss,
    slot_bits_ss,
    slot_num_ss,
    slot_bit_ss,
    slot_last_ss,
    slot_blank_ss,
    end_set,
    end_slot_next,
    end_bit_next,
    set_done,
    set_verify_fail,
    set_full,
    used_slot,
    fuse_pgm_en,
    fuse_pgm_addr
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOT_W = AST_PSN_SLOT_BITS;
  localparam integer SLOTS = AST_PSN_SLOTS;
  localparam integer RWMAX = AST_PSN_RWMAX;
  localparam integer FUSE_BA = AST_PSN_FUSE_BA;
  localparam integer SLOT_NUM_W = ast_psn_clog2(SLOTS + 1);
  localparam integer PULSE_W = 16;
  localparam integer LEFT_W = ast_psn_clog2(SLOT_W);

  localparam [SLOT_NUM_W-1:0] NUM_ALL = SLOTS[SLOT_NUM_W-1:0];
  localparam [SLOT_NUM_W-1:0] NUM_ONE = 1;
  localparam [FUSE_BA-1:0] BIT_SLOT = SLOT_W[FUSE_BA-1:0];
  localparam [FUSE_BA-1:0] ADDR_ONE = 1;
  localparam integer SLOT_REST = SLOT_W - 1;
  localparam [LEFT_W-1:0] LEFT_ALL = SLOT_REST[LEFT_W-1:0];
  localparam [LEFT_W-1:0] LEFT_ONE = 1;
  localparam [PULSE_W-1:0] PULSE_ONE = 1;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SCAN = 3'd1;
  localparam [STATE_W-1:0] ST_NEXT = 3'd2;
  localparam [STATE_W-1:0] ST_SETUP = 3'd3;
  localparam [STATE_W-1:0] ST_PULSE = 3'd4;
  localparam [STATE_W-1:0] ST_HOLD = 3'd5;
  localparam [STATE_W-1:0] ST_VERIFY = 3'd6;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // command
  input wire go;
  input wire [AST_PSN_ID_W-1:0] rec_node;
  input wire [RWMAX-1:0] rec_word;
  input wire [PULSE_W-1:0] pulse_width;
  input wire [SLOT_NUM_W-1:0] end_slot;
  input wire [FUSE_BA-1:0] end_bit;
  output wire busy;

  // unpacker
  output wire up_start;
  output wire [SLOT_NUM_W-1:0] up_slot;
  output wire [FUSE_BA-1:0] up_bit;
  output wire up_stop;
  output wire up_ready;
  input wire slot_valid_ss;
  input wire [SLOT_W-1:0] slot_bits_ss;
  input wire [SLOT_NUM_W-1:0] slot_num_ss;
  input wire [FUSE_BA-1:0] slot_bit_ss;
  input wire slot_last_ss;
  input wire slot_blank_ss;

  // results
  output wire end_set;
  output wire [SLOT_NUM_W-1:0] end_slot_next;
  output wire [FUSE_BA-1:0] end_bit_next;
  output wire set_done;
  output wire set_verify_fail;
  output wire set_full;
  output wire [SLOT_NUM_W-1:0] used_slot;

  // fuse program port
  output reg fuse_pgm_en;
  output reg [FUSE_BA-1:0] fuse_pgm_addr;

  // ==========================================================================
  // Record image
  // ==========================================================================
  reg [STATE_W-1:0] state;
  reg [AST_PSN_ID_W-1:0] node_q;
  reg [RWMAX-1:0] word_q;
  reg [PULSE_W-1:0] width_q;
  reg [SLOT_NUM_W-1:0] target_slot;
  reg [FUSE_BA-1:0] target_bit;
  reg [SLOT_W-2:0] pending;
  reg [LEFT_W-1:0] left;
  reg [FUSE_BA-1:0] bit_addr;
  reg [PULSE_W-1:0] pulse_count;

  wire parity = ^{word_q, node_q};
  wire [SLOT_W-1:0] image = {word_q, node_q, parity, 1'b1};

  // ==========================================================================
  // Slot scan and read-back
  // ==========================================================================
  wire full_now = go && (end_slot == NUM_ALL);
  wire scan_slot = (state == ST_SCAN) && slot_valid_ss;
  wire found = scan_slot && slot_blank_ss;
  wire stepped = scan_slot && !slot_blank_ss;
  wire checked = (state == ST_VERIFY) && slot_valid_ss;
  wire last_bit = (left == {LEFT_W{1'b0}});
  wire bit_set = last_bit || pending[0];
  wire pulse_end = (state == ST_PULSE) && (pulse_count == PULSE_ONE);

  assign busy = (state != ST_IDLE);
  assign up_start = (go && !full_now) || ((state == ST_HOLD) && last_bit);
  assign up_slot = go ? end_slot : target_slot;
  assign up_bit = go ? end_bit : target_bit;
  assign up_stop = found || checked || (stepped && slot_last_ss);
  assign up_ready = stepped;

  // A read-back that finds the slot still blank keeps the end at that slot,
  // because a load stops at the first blank slot and would never reach a
  // record programmed behind it.
  assign end_set = stepped || (checked && !slot_blank_ss);
  assign end_slot_next = slot_num_ss + NUM_ONE;
  assign end_bit_next = slot_bit_ss + BIT_SLOT;
  assign set_done = checked;
  assign set_verify_fail = checked && (slot_bits_ss != image);
  assign set_full = full_now || (stepped && slot_last_ss);
  assign used_slot = target_slot;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      node_q      <= {AST_PSN_ID_W{1'b0}};
      word_q      <= {RWMAX{1'b0}};
      width_q     <= {PULSE_W{1'b0}};
      target_slot <= {SLOT_NUM_W{1'b0}};
      target_bit  <= {FUSE_BA{1'b0}};
      pending     <= {(SLOT_W - 1) {1'b0}};
      left        <= {LEFT_W{1'b0}};
      bit_addr    <= {FUSE_BA{1'b0}};
      pulse_count <= {PULSE_W{1'b0}};
    end else begin
      case (state)
        ST_IDLE: begin
          if (go) begin
            node_q  <= rec_node;
            word_q  <= rec_word;
            width_q <= pulse_width;
            if (!full_now) state <= ST_SCAN;
          end
        end

        ST_SCAN: begin
          if (found) begin
            target_slot <= slot_num_ss;
            target_bit  <= slot_bit_ss;
            pending     <= image[SLOT_W-1:1];
            left        <= LEFT_ALL;
            bit_addr    <= slot_bit_ss + ADDR_ONE;
            state       <= ST_NEXT;
          end else if (stepped && slot_last_ss) begin
            state <= ST_IDLE;
          end
        end

        // one cycle per record bit, a pulse only for a 1
        ST_NEXT: begin
          if (bit_set) state <= ST_SETUP;
          else begin
            pending  <= pending >> 1;
            left     <= left - LEFT_ONE;
            bit_addr <= bit_addr + ADDR_ONE;
          end
        end

        ST_SETUP: begin
          pulse_count <= width_q;
          state       <= ST_PULSE;
        end

        ST_PULSE: begin
          pulse_count <= pulse_count - PULSE_ONE;
          if (pulse_end) state <= ST_HOLD;
        end

        ST_HOLD: begin
          if (last_bit) state <= ST_VERIFY;
          else begin
            pending  <= pending >> 1;
            left     <= left - LEFT_ONE;
            bit_addr <= bit_addr + ADDR_ONE;
            state    <= ST_NEXT;
          end
        end

        ST_VERIFY: begin
          if (checked) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Program port
  // ==========================================================================
  // The valid bit goes last, at the slot's own first bit, so a pulse cut by
  // a reset never leaves a slot that reads as a whole record.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_pgm_en   <= 1'b0;
      fuse_pgm_addr <= {FUSE_BA{1'b0}};
    end else begin
      if ((state == ST_NEXT) && bit_set) fuse_pgm_addr <= last_bit ? target_bit : bit_addr;
      if (state == ST_SETUP) fuse_pgm_en <= 1'b1;
      else if (pulse_end) fuse_pgm_en <= 1'b0;
    end
  end

endmodule
