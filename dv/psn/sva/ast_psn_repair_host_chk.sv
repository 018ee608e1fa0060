// ============================================================================
// ast_psn_repair_host_chk.sv : repair host register and pin assertions
// ============================================================================

module ast_psn_repair_host_chk #(
    parameter int ROWS  = 1,
    parameter int COLS  = 1,
    parameter int ROW_W = 1,
    parameter int IO_W  = 1,
    parameter int REP_W = 2
) (
    clk,
    rst_n,
    reg_wr,
    reg_bcast,
    reg_idx,
    reg_wdata,
    reg_rdata,
    fail_valid,
    rep_row_en,
    rep_row_addr,
    rep_col_en,
    rep_col_io,
    enable_q,
    rep_q,
    load_q,
    solution_ss,
    unrepairable_ss,
    event_valid_es,
    event_valid_as,
    count_ss,
    clean_ss,
    transfer_err_q,
    write_err_q,
    cmd_err_q
);

  `include "ast_psn_defs.vh"

  localparam int ROW_FIELD_W = 1 + ROW_W;
  localparam int IO_FIELD_W = 1 + IO_W;
  localparam int IO_BASE = ROWS * ROW_FIELD_W;
  localparam int PIN_W = AST_PSN_SPARES * (2 + AST_PSN_ROW_ADDR_W + AST_PSN_IO_IDX_W);
  localparam logic [AST_PSN_EVENT_COUNT_W-1:0] COUNT_MAX = '1;

  input logic clk;
  input logic rst_n;
  input logic reg_wr;
  input logic reg_bcast;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic [AST_PSN_REG_W-1:0] reg_wdata;
  input logic [AST_PSN_REG_W-1:0] reg_rdata;
  input logic fail_valid;
  input logic [AST_PSN_SPARES-1:0] rep_row_en;
  input logic [AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  input logic [AST_PSN_SPARES-1:0] rep_col_en;
  input logic [AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;
  input logic enable_q;
  input logic [REP_W-1:0] rep_q;
  input logic [REP_W-1:0] load_q;
  input logic [REP_W-1:0] solution_ss;
  input logic unrepairable_ss;
  input logic event_valid_es;
  input logic event_valid_as;
  input logic [AST_PSN_EVENT_COUNT_W-1:0] count_ss;
  input logic clean_ss;
  input logic transfer_err_q;
  input logic write_err_q;
  input logic cmd_err_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire to_host = reg_wr && !(reg_bcast && reg_idx < AST_PSN_R_RH_ID);
  wire cmd_write = to_host && reg_idx == AST_PSN_R_RH_CMD;
  wire do_clear = cmd_write && reg_wdata == (32'd1 << AST_PSN_RHCMD_CLEAR);
  wire do_transfer = cmd_write && reg_wdata == (32'd1 << AST_PSN_RHCMD_TRANSFER);
  wire do_load_clear = cmd_write && reg_wdata == (32'd1 << AST_PSN_RHCMD_LOAD_CLEAR);
  wire do_apply = cmd_write && reg_wdata == (32'd1 << AST_PSN_RHCMD_APPLY);
  wire cmd_refused = cmd_write && reg_wdata != '0 && !$onehot(
      reg_wdata[3:0]
  ) || cmd_write && reg_wdata[AST_PSN_REG_W-1:4] != '0;
  wire rep_hi_write = to_host && reg_idx == AST_PSN_R_RH_REP_HI;
  wire load_hi_write = to_host && reg_idx == AST_PSN_R_RH_LOAD_HI;
  wire writable = reg_idx inside {AST_PSN_R_RH_CTRL, AST_PSN_R_RH_CMD, AST_PSN_R_RH_REP_LO,
      AST_PSN_R_RH_REP_HI, AST_PSN_R_RH_LOAD_LO, AST_PSN_R_RH_LOAD_HI};

  // last LO values written, as the HI writes join them
  logic [AST_PSN_REG_W-1:0] rep_lo_seen;
  logic [AST_PSN_REG_W-1:0] load_lo_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_lo_seen  <= '0;
      load_lo_seen <= '0;
    end else begin
      if (to_host && reg_idx == AST_PSN_R_RH_REP_LO) rep_lo_seen <= reg_wdata;
      if (to_host && reg_idx == AST_PSN_R_RH_LOAD_LO) load_lo_seen <= reg_wdata;
    end
  end

  // ==========================================================================
  // Pins from a repair word
  // ==========================================================================
  function automatic logic [PIN_W-1:0] pins_of(logic [REP_W-1:0] word);
    logic [AST_PSN_SPARES-1:0] row_en = '0;
    logic [AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] row_addr = '0;
    logic [AST_PSN_SPARES-1:0] col_en = '0;
    logic [AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] col_io = '0;
    for (int field = 0; field < ROWS; field++) begin
      if (word[field*ROW_FIELD_W]) begin
        row_en[field] = 1'b1;
        row_addr[field*AST_PSN_ROW_ADDR_W+:ROW_W] = word[field*ROW_FIELD_W+1+:ROW_W];
      end
    end
    for (int field = 0; field < COLS; field++) begin
      if (word[IO_BASE+field*IO_FIELD_W]) begin
        col_en[field] = 1'b1;
        col_io[field*AST_PSN_IO_IDX_W+:IO_W] = word[IO_BASE+field*IO_FIELD_W+1+:IO_W];
      end
    end
    return {row_en, row_addr, col_en, col_io};
  endfunction

  wire [PIN_W-1:0] pins = {rep_row_en, rep_row_addr, rep_col_en, rep_col_io};

  // ==========================================================================
  // Repair pins
  // ==========================================================================
  a_pins_follow_register :
  assert property (pins == pins_of(rep_q));

  a_pins_change_by_command :
  assert property (!(rep_hi_write || do_transfer || do_apply) |=> $stable(pins));

  a_rep_change_by_command :
  assert property (!(rep_hi_write || do_transfer || do_apply) |=> $stable(rep_q));

  a_rep_hi_joins_lo :
  assert property (rep_hi_write |=> rep_q == REP_W'({$past(reg_wdata), $past(rep_lo_seen)}));

  a_load_hi_joins_lo :
  assert property (load_hi_write |=> load_q == REP_W'({$past(reg_wdata), $past(load_lo_seen)}));

  // ==========================================================================
  // Commands
  // ==========================================================================
  a_transfer_copies :
  assert property (do_transfer && !unrepairable_ss |=> rep_q == $past(solution_ss));

  a_transfer_refused :
  assert property (do_transfer && unrepairable_ss |=> $stable(rep_q) && transfer_err_q);

  a_apply_copies :
  assert property (do_apply |=> rep_q == $past(load_q));

  a_load_clear_zeroes :
  assert property (do_load_clear |=> load_q == '0);

  a_load_changes_by_command :
  assert property (!(load_hi_write || do_load_clear) |=> $stable(load_q));

  a_refused_command_inert :
  assert property (cmd_refused |=> cmd_err_q && $stable(rep_q) && $stable(load_q));

  a_clear_flags :
  assert property (do_clear |=> !cmd_err_q && !write_err_q && !transfer_err_q && clean_ss &&
                   count_ss == '0);

  // ==========================================================================
  // Register access
  // ==========================================================================
  a_write_err_set :
  assert property (to_host && !writable |=> write_err_q);

  a_broadcast_low_ignored :
  assert property (reg_wr && reg_bcast && reg_idx < AST_PSN_R_RH_ID |=> $stable(
      {enable_q, rep_q, load_q, write_err_q, cmd_err_q, transfer_err_q}
  ));

  a_cmd_reads_zero :
  assert property (reg_idx == AST_PSN_R_RH_CMD |-> reg_rdata == '0);

  a_low_index_reads_zero :
  assert property (reg_idx < AST_PSN_R_RH_ID |-> reg_rdata == '0);

  a_status_complement :
  assert property (reg_idx == AST_PSN_R_RH_STATUS |->
      reg_rdata[AST_PSN_RHS_REPAIRABLE] != reg_rdata[AST_PSN_RHS_UNREPAIRABLE]);

  // ==========================================================================
  // Fail events
  // ==========================================================================
  // One event a cycle enters the analyzer, and only while ENABLE was set in
  // its own cycle.
  a_event_taken :
  assert property (##1 event_valid_es == $past(fail_valid && enable_q));

  // events counted three edges after they are taken, unless a CLEAR comes
  // first, from the register interface alone
  logic taken_seen;
  logic taken_sorted;
  logic taken_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seen    <= 1'b0;
      taken_sorted  <= 1'b0;
      taken_counted <= 1'b0;
    end else begin
      taken_seen    <= fail_valid && enable_q;
      taken_sorted  <= taken_seen && !do_clear;
      taken_counted <= taken_sorted && !do_clear;
    end
  end

  a_event_counted :
  assert property (##1 count_ss == ($past(
      do_clear
  ) ? '0 : $past(
      count_ss
  ) + ($past(
      taken_counted
  ) && $past(
      count_ss
  ) != COUNT_MAX)));

  a_count_pipeline :
  assert property (event_valid_as == taken_counted);

  a_count_saturate :
  assert property (count_ss == COUNT_MAX && !do_clear |=> count_ss == COUNT_MAX);

  a_clean_sticky :
  assert property (!clean_ss && !do_clear |=> !clean_ss);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_transfer_refused :
  cover property (do_transfer && unrepairable_ss);

  c_transfer_done :
  cover property (do_transfer && !unrepairable_ss && solution_ss != rep_q);

  c_apply :
  cover property (do_apply && load_q != rep_q);

  c_clear_with_event :
  cover property (do_clear && event_valid_es);

  c_count_saturated :
  cover property (count_ss == COUNT_MAX);

endmodule

bind ast_psn_repair_host ast_psn_repair_host_chk #(
    .ROWS (ROWS),
    .COLS (COLS),
    .ROW_W(ROW_W),
    .IO_W (IO_W),
    .REP_W(REP_W)
) u_repair_host_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_wr         (reg_wr),
    .reg_bcast      (reg_bcast),
    .reg_idx        (reg_idx),
    .reg_wdata      (reg_wdata),
    .reg_rdata      (reg_rdata),
    .fail_valid     (fail_valid),
    .rep_row_en     (rep_row_en),
    .rep_row_addr   (rep_row_addr),
    .rep_col_en     (rep_col_en),
    .rep_col_io     (rep_col_io),
    .enable_q       (enable_q),
    .rep_q          (rep_q),
    .load_q         (load_q),
    .solution_ss    (solution_ss),
    .unrepairable_ss(unrepairable_ss),
    .event_valid_es (event_valid_es),
    .event_valid_as (event_valid_as),
    .count_ss       (count_ss),
    .clean_ss       (clean_ss),
    .transfer_err_q (transfer_err_q),
    .write_err_q    (write_err_q),
    .cmd_err_q      (cmd_err_q)
);
