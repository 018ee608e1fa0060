// ============================================================================
// ast_psn_fuse.v : fuse controller, load, program and registers
// ============================================================================

module ast_psn_fuse #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    reg_wr,
    reg_rd,
    reg_idx,
    reg_wdata,
    reg_rdata,
    load_active,
    inj_valid,
    inj_data,
    repair_done,
    fuse_rd_en,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_pgm_en,
    fuse_pgm_addr
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer W = AST_PSN_W;
  localparam integer SLOT_W = AST_PSN_SLOT_BITS;
  localparam integer SLOTS = AST_PSN_SLOTS;
  localparam integer RWMAX = AST_PSN_RWMAX;
  localparam integer FUSE_WA = AST_PSN_FUSE_WA;
  localparam integer FUSE_BA = AST_PSN_FUSE_BA;
  localparam integer SLOT_NUM_W = ast_psn_clog2(SLOTS + 1);
  localparam integer PULSE_W = 16;
  localparam integer HALF_W = 16;
  localparam integer FLUSH_W = 6;

  localparam [SLOT_NUM_W-1:0] NUM_ALL = SLOTS[SLOT_NUM_W-1:0];
  localparam [HALF_W-1:0] SLOTS_FIELD = SLOTS[HALF_W-1:0];
  localparam [AST_PSN_FS_RECORDS_W-1:0] RECORDS_MAX = {AST_PSN_FS_RECORDS_W{1'b1}};
  localparam [AST_PSN_FS_RECORDS_W-1:0] RECORDS_ONE = 1;

  // An injected word is on the egress pins N + 3 cycles later.
  localparam integer FLUSH_CYCLES = AST_PSN_NUM_NODES + 2;
  localparam [FLUSH_W-1:0] FLUSH_START = FLUSH_CYCLES[FLUSH_W-1:0];
  localparam [FLUSH_W-1:0] FLUSH_ONE = 1;

  // ==========================================================================
  // Load states
  // ==========================================================================
  localparam integer LOAD_W = 3;
  localparam [LOAD_W-1:0] LD_IDLE = 3'd0;
  localparam [LOAD_W-1:0] LD_START = 3'd1;
  localparam [LOAD_W-1:0] LD_SLOTS = 3'd2;
  localparam [LOAD_W-1:0] LD_APPLY = 3'd3;
  localparam [LOAD_W-1:0] LD_FLUSH = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register interface
  input wire reg_wr;
  // reads have no side effect here, the root takes the snapshot
  // verilator lint_off UNUSEDSIGNAL
  input wire reg_rd;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AST_PSN_IDX_W-1:0] reg_idx;
  input wire [AST_PSN_REG_W-1:0] reg_wdata;
  output reg [AST_PSN_REG_W-1:0] reg_rdata;

  // injection into the root
  output wire load_active;
  output wire inj_valid;
  output wire [W-1:0] inj_data;
  output wire repair_done;

  // fuse array
  output wire fuse_rd_en;
  output wire [FUSE_WA-1:0] fuse_rd_addr;
  input wire [31:0] fuse_rd_data;
  output wire fuse_pgm_en;
  output wire [FUSE_BA-1:0] fuse_pgm_addr;

  // ==========================================================================
  // Register decode
  // ==========================================================================
  wire fuse_wr = reg_wr && reg_idx[AST_PSN_IDX_W-1];
  wire wr_cmd = fuse_wr && (reg_idx == AST_PSN_R_FUSE_CMD);
  wire wr_status = fuse_wr && (reg_idx == AST_PSN_R_FUSE_STATUS);
  wire wr_pulse = fuse_wr && (reg_idx == AST_PSN_R_FUSE_PULSE);
  wire wr_node = fuse_wr && (reg_idx == AST_PSN_R_FUSE_NODE);
  wire wr_rec_lo = fuse_wr && (reg_idx == AST_PSN_R_FUSE_REC_LO);
  wire wr_rec_hi = fuse_wr && (reg_idx == AST_PSN_R_FUSE_REC_HI);
  wire wr_other = fuse_wr && (reg_idx > AST_PSN_R_FUSE_REC_HI);
  wire pulse_zero = (reg_wdata[PULSE_W-1:0] == {PULSE_W{1'b0}});

  // ==========================================================================
  // Commands
  // ==========================================================================
  reg [LOAD_W-1:0] load_state;
  wire pgm_busy;
  reg program_q;
  wire busy = (load_state != LD_IDLE) || pgm_busy || program_q;
  wire cmd_reload = wr_cmd && reg_wdata[AST_PSN_FC_RELOAD];
  wire cmd_program = wr_cmd && reg_wdata[AST_PSN_FC_PROGRAM];
  wire cmd_refused = (cmd_reload || cmd_program) && (busy || (cmd_reload && cmd_program));
  wire reload_go = cmd_reload && !cmd_refused;
  wire program_go = cmd_program && !cmd_refused;

  // PROGRAM starts one cycle after its write, which keeps the register
  // decode off the unpacker's start. The record and pulse registers cannot
  // be written in that cycle, because they lie above FUSE_STATUS and a
  // write from another packet needs its header word first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) program_q <= 1'b0;
    else program_q <= program_go;
  end

  // ==========================================================================
  // Unpacker
  // ==========================================================================
  wire up_start;
  wire [SLOT_NUM_W-1:0] up_slot;
  wire [FUSE_BA-1:0] up_bit;
  wire up_stop;
  wire up_ready;
  wire slot_valid_ss;
  wire [SLOT_W-1:0] slot_bits_ss;
  wire [SLOT_NUM_W-1:0] slot_num_ss;
  wire [FUSE_BA-1:0] slot_bit_ss;
  wire slot_last_ss;
  wire slot_blank_ss;
  wire slot_good_ss;
  wire slot_interrupted_ss;
  wire slot_parity_err_ss;
  wire slot_node_err_ss;

  ast_psn_fuse_unpack #(
      .CONFIG(CONFIG)
  ) u_unpack (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (up_start),
      .start_slot         (up_slot),
      .start_bit          (up_bit),
      .stop               (up_stop),
      .fuse_rd_en         (fuse_rd_en),
      .fuse_rd_addr       (fuse_rd_addr),
      .fuse_rd_data       (fuse_rd_data),
      .slot_valid_ss      (slot_valid_ss),
      .slot_ready         (up_ready),
      .slot_bits_ss       (slot_bits_ss),
      .slot_num_ss        (slot_num_ss),
      .slot_bit_ss        (slot_bit_ss),
      .slot_last_ss       (slot_last_ss),
      .slot_blank_ss      (slot_blank_ss),
      .slot_good_ss       (slot_good_ss),
      .slot_interrupted_ss(slot_interrupted_ss),
      .slot_parity_err_ss (slot_parity_err_ss),
      .slot_node_err_ss   (slot_node_err_ss)
  );

  // ==========================================================================
  // Load
  // ==========================================================================
  reg loaded;
  reg [FLUSH_W-1:0] flush_count;
  wire rec_take;
  wire apply_last;

  wire load_slot = (load_state == LD_SLOTS) && slot_valid_ss;
  wire load_end_blank = load_slot && slot_blank_ss;
  wire load_skip = load_slot && !slot_blank_ss && !slot_good_ss;
  wire load_used = load_skip || rec_take;
  wire load_end_last = load_used && slot_last_ss;
  wire load_end = load_end_blank || load_end_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state  <= LD_START;
      loaded      <= 1'b0;
      flush_count <= {FLUSH_W{1'b0}};
    end else begin
      case (load_state)
        LD_IDLE: begin
          if (reload_go) begin
            load_state <= LD_START;
            loaded     <= 1'b0;
          end
        end

        LD_START: load_state <= LD_SLOTS;

        LD_SLOTS: begin
          if (load_end) load_state <= LD_APPLY;
        end

        LD_APPLY: begin
          if (apply_last) begin
            flush_count <= FLUSH_START;
            load_state  <= LD_FLUSH;
          end
        end

        LD_FLUSH: begin
          flush_count <= flush_count - FLUSH_ONE;
          if (flush_count == FLUSH_ONE) begin
            loaded     <= 1'b1;
            load_state <= LD_IDLE;
          end
        end

        default: load_state <= LD_IDLE;
      endcase
    end
  end

  assign repair_done = loaded;
  assign load_active = !loaded;

  ast_psn_fuse_inject #(
      .CONFIG(CONFIG)
  ) u_inject (
      .clk       (clk),
      .rst_n     (rst_n),
      .begin_load(load_state == LD_START),
      .finish    (load_state == LD_APPLY),
      .rec_valid (load_slot && slot_good_ss),
      .rec_node  (slot_bits_ss[AST_PSN_SLOT_NODE_LSB+:AST_PSN_ID_W]),
      .rec_word  (slot_bits_ss[AST_PSN_SLOT_WORD_LSB+:RWMAX]),
      .rec_take  (rec_take),
      .inj_valid (inj_valid),
      .inj_data  (inj_data),
      .apply_last(apply_last)
  );

  // ==========================================================================
  // Program
  // ==========================================================================
  reg [PULSE_W-1:0] pulse_q;
  reg [AST_PSN_ID_W-1:0] node_q;
  reg [RWMAX-1:0] rec_q;
  reg [SLOT_NUM_W-1:0] end_slot_q;
  reg [FUSE_BA-1:0] end_bit_q;
  wire pgm_up_start;
  wire [SLOT_NUM_W-1:0] pgm_up_slot;
  wire [FUSE_BA-1:0] pgm_up_bit;
  wire pgm_up_stop;
  wire pgm_up_ready;
  wire pgm_end_set;
  wire [SLOT_NUM_W-1:0] pgm_end_slot;
  wire [FUSE_BA-1:0] pgm_end_bit;
  wire set_done;
  wire set_verify_fail;
  wire set_full;
  wire [SLOT_NUM_W-1:0] used_slot;

  ast_psn_fuse_pgm #(
      .CONFIG(CONFIG)
  ) u_pgm (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (program_q),
      .rec_node       (node_q),
      .rec_word       (rec_q),
      .pulse_width    (pulse_q),
      .end_slot       (end_slot_q),
      .end_bit        (end_bit_q),
      .busy           (pgm_busy),
      .up_start       (pgm_up_start),
      .up_slot        (pgm_up_slot),
      .up_bit         (pgm_up_bit),
      .up_stop        (pgm_up_stop),
      .up_ready       (pgm_up_ready),
      .slot_valid_ss  (slot_valid_ss),
      .slot_bits_ss   (slot_bits_ss),
      .slot_num_ss    (slot_num_ss),
      .slot_bit_ss    (slot_bit_ss),
      .slot_last_ss   (slot_last_ss),
      .slot_blank_ss  (slot_blank_ss),
      .end_set        (pgm_end_set),
      .end_slot_next  (pgm_end_slot),
      .end_bit_next   (pgm_end_bit),
      .set_done       (set_done),
      .set_verify_fail(set_verify_fail),
      .set_full       (set_full),
      .used_slot      (used_slot),
      .fuse_pgm_en    (fuse_pgm_en),
      .fuse_pgm_addr  (fuse_pgm_addr)
  );

  // load and program never overlap, so their unpacker controls are merged
  assign up_start = (load_state == LD_START) || pgm_up_start;
  assign up_slot  = pgm_busy || program_q ? pgm_up_slot : {SLOT_NUM_W{1'b0}};
  assign up_bit   = pgm_busy || program_q ? pgm_up_bit : {FUSE_BA{1'b0}};
  assign up_stop  = load_end || pgm_up_stop;
  assign up_ready = load_used || pgm_up_ready;

  // ==========================================================================
  // Record and pulse registers
  // ==========================================================================
  // Record bits at and above RWMAX are not stored and read as 0.
  wire [AST_PSN_REPAIR_W-1:0] rec_wide = {{(AST_PSN_REPAIR_W - RWMAX) {1'b0}}, rec_q};
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_PSN_REPAIR_W-1:0] rec_written = {
    wr_rec_hi ? reg_wdata : rec_wide[AST_PSN_REG_W+:AST_PSN_REG_W],
    wr_rec_lo ? reg_wdata : rec_wide[0+:AST_PSN_REG_W]
  };
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= AST_PSN_PULSE_RESET;
      node_q  <= {AST_PSN_ID_W{1'b0}};
      rec_q   <= {RWMAX{1'b0}};
    end else begin
      if (wr_pulse && !pulse_zero) pulse_q <= reg_wdata[PULSE_W-1:0];
      if (wr_node) node_q <= reg_wdata[AST_PSN_ID_W-1:0];
      if (wr_rec_lo || wr_rec_hi) rec_q <= rec_written[RWMAX-1:0];
    end
  end

  // ==========================================================================
  // End of list and last slot
  // ==========================================================================
  // end_bit_q is the first bit of slot end_slot_q and is not used once the
  // end has reached the slot count.
  reg [SLOT_NUM_W-1:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_slot_q <= {SLOT_NUM_W{1'b0}};
      end_bit_q  <= {FUSE_BA{1'b0}};
      slot_q     <= {SLOT_NUM_W{1'b0}};
    end else begin
      if (load_end_blank) begin
        end_slot_q <= slot_num_ss;
        end_bit_q  <= slot_bit_ss;
      end else if (load_end_last) begin
        end_slot_q <= NUM_ALL;
      end else if (pgm_end_set) begin
        end_slot_q <= pgm_end_slot;
        end_bit_q  <= pgm_end_bit;
      end
      if (set_done) slot_q <= used_slot;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  localparam integer STICKY_LSB = AST_PSN_FS_DONE;
  localparam integer STICKY_W = AST_PSN_FS_WRITE - AST_PSN_FS_DONE + 1;

  reg [STICKY_W-1:0] sticky;
  reg [AST_PSN_FS_RECORDS_W-1:0] records;
  reg [STICKY_W-1:0] sticky_set;
  wire [STICKY_W-1:0] sticky_clear = wr_status ? reg_wdata[STICKY_LSB+:STICKY_W] : {STICKY_W{1'b0}};

  always @(*) begin
    sticky_set = {STICKY_W{1'b0}};
    sticky_set[AST_PSN_FS_DONE-STICKY_LSB] = set_done;
    sticky_set[AST_PSN_FS_VERIFY-STICKY_LSB] = set_verify_fail;
    sticky_set[AST_PSN_FS_FULL-STICKY_LSB] = set_full;
    sticky_set[AST_PSN_FS_REFUSED-STICKY_LSB] = cmd_refused;
    sticky_set[AST_PSN_FS_INTERRUPTED-STICKY_LSB] = load_skip && slot_interrupted_ss;
    sticky_set[AST_PSN_FS_PARITY-STICKY_LSB] = load_skip && slot_parity_err_ss;
    sticky_set[AST_PSN_FS_NODE-STICKY_LSB] = load_skip && slot_node_err_ss;
    sticky_set[AST_PSN_FS_WRITE-STICKY_LSB] = wr_other || (wr_pulse && pulse_zero);
  end

  // a bit set in the cycle of its clearing write stays set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky  <= {STICKY_W{1'b0}};
      records <= {AST_PSN_FS_RECORDS_W{1'b0}};
    end else begin
      sticky <= (sticky & ~sticky_clear) | sticky_set;
      if (load_state == LD_START) records <= {AST_PSN_FS_RECORDS_W{1'b0}};
      else if (rec_take && (records != RECORDS_MAX)) records <= records + RECORDS_ONE;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [HALF_W-1:0] end_field = {{(HALF_W - SLOT_NUM_W) {1'b0}}, end_slot_q};
  wire [HALF_W-1:0] slot_field = {{(HALF_W - SLOT_NUM_W) {1'b0}}, slot_q};

  always @(*) begin
    reg_rdata = {AST_PSN_REG_W{1'b0}};
    case (reg_idx)
      AST_PSN_R_FUSE_STATUS: begin
        reg_rdata[AST_PSN_FS_BUSY] = busy;
        reg_rdata[AST_PSN_FS_LOADED] = loaded;
        reg_rdata[STICKY_LSB+:STICKY_W] = sticky;
        reg_rdata[AST_PSN_FS_RECORDS_LSB+:AST_PSN_FS_RECORDS_W] = records;
      end
      AST_PSN_R_FUSE_PULSE: reg_rdata[PULSE_W-1:0] = pulse_q;
      AST_PSN_R_FUSE_NODE: reg_rdata[AST_PSN_ID_W-1:0] = node_q;
      AST_PSN_R_FUSE_REC_LO: reg_rdata = rec_wide[0+:AST_PSN_REG_W];
      AST_PSN_R_FUSE_REC_HI: reg_rdata = rec_wide[AST_PSN_REG_W+:AST_PSN_REG_W];
      AST_PSN_R_FUSE_END: reg_rdata = {SLOTS_FIELD, end_field};
      AST_PSN_R_FUSE_SLOT: reg_rdata[HALF_W-1:0] = slot_field;
      default: reg_rdata = {AST_PSN_REG_W{1'b0}};
    endcase
  end

endmodule
