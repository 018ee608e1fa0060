// ============================================================================
// ast_psn_fuse_chk.sv : fuse controller port and record assertions
// ============================================================================

module ast_psn_fuse_chk #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    reg_wr,
    reg_idx,
    reg_wdata,
    busy,
    load_active,
    inj_valid,
    repair_done,
    fuse_rd_en,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_pgm_en,
    fuse_pgm_addr,
    up_start,
    up_stop,
    up_ready,
    slot_valid_ss,
    slot_bits_ss,
    slot_num_ss,
    slot_bit_ss,
    slot_blank_ss,
    slot_good_ss,
    slot_interrupted_ss,
    slot_parity_err_ss,
    slot_node_err_ss,
    rec_take,
    records
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  localparam integer SLOT_W = AST_PSN_SLOT_BITS;
  localparam integer SLOTS = AST_PSN_SLOTS;
  localparam integer FUSE_BITS = AST_PSN_FUSE_BITS;
  localparam integer FUSE_WORDS = AST_PSN_FUSE_WORDS;
  localparam integer FUSE_WA = AST_PSN_FUSE_WA;
  localparam integer FUSE_BA = AST_PSN_FUSE_BA;
  localparam integer RDLAT = AST_PSN_FUSE_RDLAT;
  localparam integer SLOT_NUM_W = ast_psn_clog2(SLOTS + 1);
  localparam integer PULSE_W = 16;

  input logic clk;
  input logic rst_n;
  input logic reg_wr;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic [AST_PSN_REG_W-1:0] reg_wdata;
  input logic busy;
  input logic load_active;
  input logic inj_valid;
  input logic repair_done;
  input logic fuse_rd_en;
  input logic [FUSE_WA-1:0] fuse_rd_addr;
  input logic [31:0] fuse_rd_data;
  input logic fuse_pgm_en;
  input logic [FUSE_BA-1:0] fuse_pgm_addr;
  input logic up_start;
  input logic up_stop;
  input logic up_ready;
  input logic slot_valid_ss;
  input logic [SLOT_W-1:0] slot_bits_ss;
  input logic [SLOT_NUM_W-1:0] slot_num_ss;
  input logic [FUSE_BA-1:0] slot_bit_ss;
  input logic slot_blank_ss;
  input logic slot_good_ss;
  input logic slot_interrupted_ss;
  input logic slot_parity_err_ss;
  input logic slot_node_err_ss;
  input logic rec_take;
  input logic [AST_PSN_FS_RECORDS_W-1:0] records;

  // ==========================================================================
  // Pulse width model
  // ==========================================================================
  logic [PULSE_W-1:0] pulse_reg;
  logic [PULSE_W-1:0] pulse_width;
  logic [PULSE_W:0] pulse_len;
  logic rd_prev;
  logic active_prev;

  wire program_accepted = reg_wr && (reg_idx == AST_PSN_R_FUSE_CMD) &&
      reg_wdata[AST_PSN_FC_PROGRAM] && !reg_wdata[AST_PSN_FC_RELOAD] && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_reg   <= AST_PSN_PULSE_RESET;
      pulse_width <= AST_PSN_PULSE_RESET;
      pulse_len   <= '0;
      rd_prev     <= 1'b0;
      active_prev <= 1'b0;
    end else begin
      if (reg_wr && (reg_idx == AST_PSN_R_FUSE_PULSE) && (reg_wdata[PULSE_W-1:0] != '0))
        pulse_reg <= reg_wdata[PULSE_W-1:0];
      if (program_accepted) pulse_width <= pulse_reg;
      pulse_len   <= fuse_pgm_en ? pulse_len + 1'b1 : '0;
      rd_prev     <= fuse_rd_en;
      active_prev <= load_active;
    end
  end

  // ==========================================================================
  // Fuse port timing
  // ==========================================================================
  a_pgm_setup_addr :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fuse_pgm_en
  ) |-> $stable(
      fuse_pgm_addr
  ));

  a_pgm_pulse_addr :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_en && $past(
      fuse_pgm_en
  ) |-> $stable(
      fuse_pgm_addr
  ));

  a_pgm_hold_addr :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_pgm_en
  ) |-> $stable(
      fuse_pgm_addr
  ));

  a_pgm_width :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_pgm_en
  ) |-> pulse_len == {1'b0, pulse_width});

  a_pgm_not_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_pgm_en |-> pulse_len < {1'b0, pulse_width});

  a_pgm_no_read_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fuse_pgm_en) |-> !rd_prev);

  a_pgm_no_read_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_en |-> !fuse_rd_en);

  a_pgm_no_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(fuse_pgm_en) |-> !fuse_rd_en);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_rd_en |-> fuse_rd_addr < FUSE_WORDS);

  a_pgm_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_en |-> fuse_pgm_addr < FUSE_BITS);

  // ==========================================================================
  // Load and injection
  // ==========================================================================
  a_inj_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |-> load_active);

  a_inj_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) load_active && !active_prev |-> !inj_valid);

  a_no_pulse_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_pgm_en |-> !load_active);

  a_done_low_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_active |-> !repair_done);

  // No register read reaches the root while a load runs, because the ingress
  // drops every word then, so BUSY in a load is checked here alone.
  a_busy_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_active |-> busy);

  // ==========================================================================
  // Slot stream handshake
  // ==========================================================================
  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss && !up_ready && !up_start && !up_stop |=>
      slot_valid_ss && $stable(
      slot_bits_ss
  ) && $stable(
      slot_num_ss
  ));

  a_take_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> slot_valid_ss && slot_good_ss && load_active);

  // ==========================================================================
  // Slots against the words read
  // ==========================================================================
  // The words read since the last start are kept as the checker's own copy
  // of the array, so every slot handed out is compared with a plain bit
  // select of it, and the checks are recomputed from the slot's fields.
  logic [31:0] seen_word[FUSE_WORDS];
  logic [FUSE_WORDS-1:0] seen;
  logic [RDLAT-1:0] flight;
  logic [FUSE_WA-1:0] flight_addr[RDLAT];
  logic [SLOT_NUM_W-1:0] load_next;
  logic [SLOT_W-1:0] expect_bits;
  logic expect_known;

  function automatic logic [AST_PSN_DESC_SLOTS-1:0] repair_ids();
    logic [AST_PSN_DESC_SLOTS-1:0] ids = '0;
    for (int k = 1; k <= AST_PSN_NUM_NODES; k++) begin
      ids[k] = ast_psn_kind(ast_psn_node_desc(AST_PSN_NODE_DESC, k)) == AST_PSN_NODE_REPAIR;
    end
    return ids;
  endfunction

  localparam logic [AST_PSN_DESC_SLOTS-1:0] REPAIR_IDS = repair_ids();

  always_comb begin
    expect_known = 1'b1;
    for (int b = 0; b < SLOT_W; b++) begin
      int fb;
      fb = int'(slot_bit_ss) + b;
      if (fb < FUSE_BITS) begin
        expect_bits[b] = seen_word[fb/32][fb%32];
        if (!seen[fb/32]) expect_known = 1'b0;
      end else begin
        expect_bits[b] = 1'b0;
        expect_known   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen      <= '0;
      flight    <= '0;
      load_next <= '0;
    end else begin
      flight[0]      <= fuse_rd_en;
      flight_addr[0] <= fuse_rd_addr;
      for (int i = 1; i < RDLAT; i++) begin
        flight[i]      <= flight[i-1];
        flight_addr[i] <= flight_addr[i-1];
      end
      if (up_start) seen <= '0;
      else if (flight[RDLAT-1]) begin
        seen[flight_addr[RDLAT-1]]      <= 1'b1;
        seen_word[flight_addr[RDLAT-1]] <= fuse_rd_data;
      end
      if (up_start && load_active) load_next <= '0;
      else if (load_active && slot_valid_ss && (up_ready || up_stop)) load_next <= load_next + 1'b1;
    end
  end

  wire slot_node_ok = REPAIR_IDS[slot_bits_ss[AST_PSN_SLOT_NODE_LSB+:AST_PSN_ID_W]];
  wire slot_parity_ok = slot_bits_ss[AST_PSN_SLOT_PARITY_BIT] ==
      ^slot_bits_ss[SLOT_W-1:AST_PSN_SLOT_NODE_LSB];
  wire slot_valid_bit = slot_bits_ss[AST_PSN_SLOT_VALID_BIT];

  a_slot_from_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss |-> expect_known && (slot_bits_ss == expect_bits));

  a_slot_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss |-> (int'(slot_bit_ss) == int'(slot_num_ss) * SLOT_W) && (slot_num_ss < SLOTS));

  a_slot_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss |->
      (slot_blank_ss == (slot_bits_ss == '0)) &&
      (slot_interrupted_ss == (!slot_blank_ss && !slot_valid_bit)) &&
      (slot_parity_err_ss == (slot_valid_bit && !slot_parity_ok)) &&
      (slot_node_err_ss == (slot_valid_bit && slot_parity_ok && !slot_node_ok)) &&
      (slot_good_ss == (slot_valid_bit && slot_parity_ok && slot_node_ok)));

  a_load_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_active && slot_valid_ss |-> slot_num_ss == load_next);

  a_load_takes_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_active && slot_valid_ss && slot_good_ss && (up_ready || up_stop) |-> rec_take);

  a_load_ends_at_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_active && slot_valid_ss && up_stop |-> slot_blank_ss || (slot_num_ss == SLOTS - 1));

  // ==========================================================================
  // Record count
  // ==========================================================================
  // The count clears at the first cycle of every load, the one out of reset
  // included, and holds at 255 until then. The wide sum keeps a wrap from
  // passing as a step.
  localparam logic [AST_PSN_FS_RECORDS_W-1:0] RECORDS_MAX = '1;

  wire load_start = load_active && !active_prev;

  a_records_clear :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |=> records == '0);

  a_records_step :
  assert property (@(posedge clk) disable iff (!rst_n) !load_start |=> records == $past(
      records
  ) || {1'b0, records} == {1'b0, $past(
      records
  )} + 1'b1);

  a_records_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      records == RECORDS_MAX && !load_start |=> records == RECORDS_MAX);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_active, inj_valid, repair_done, fuse_rd_en, fuse_pgm_en}
  ));

endmodule

bind ast_psn_fuse ast_psn_fuse_chk #(
    .CONFIG(CONFIG)
) u_ast_psn_fuse_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_wr             (reg_wr),
    .reg_idx            (reg_idx),
    .reg_wdata          (reg_wdata),
    .busy               (busy),
    .load_active        (load_active),
    .inj_valid          (inj_valid),
    .repair_done        (repair_done),
    .fuse_rd_en         (fuse_rd_en),
    .fuse_rd_addr       (fuse_rd_addr),
    .fuse_rd_data       (fuse_rd_data),
    .fuse_pgm_en        (fuse_pgm_en),
    .fuse_pgm_addr      (fuse_pgm_addr),
    .up_start           (up_start),
    .up_stop            (up_stop),
    .up_ready           (up_ready),
    .slot_valid_ss      (slot_valid_ss),
    .slot_bits_ss       (slot_bits_ss),
    .slot_num_ss        (slot_num_ss),
    .slot_bit_ss        (slot_bit_ss),
    .slot_blank_ss      (slot_blank_ss),
    .slot_good_ss       (slot_good_ss),
    .slot_interrupted_ss(slot_interrupted_ss),
    .slot_parity_err_ss (slot_parity_err_ss),
    .slot_node_err_ss   (slot_node_err_ss),
    .rec_take           (rec_take),
    .records            (records)
);
