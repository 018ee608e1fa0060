// ============================================================================
// ast_fail_fifo_chk.sv : fail FIFO assertions
// ============================================================================

module ast_fail_fifo_chk (
    clk,
    rst_n,
    fail_ports_ks,
    tag_num_ks,
    run_mode,
    run_start,
    pass_start,
    resume_set,
    pop,
    stop_hit,
    stop_run,
    stop_fs,
    overflow,
    fifo_count,
    head_valid,
    head_q,
    skip_pos,
    resume_pos,
    resume_valid,
    stored_ports_fs,
    eligible,
    stored,
    block_q,
    drop_any
);

  `include "ast_defs.vh"

  localparam integer REC_W = AST_PORT_W + AST_ADDR_W + AST_DATA_W + AST_ENTRY_W +
      AST_OPIDX_W + AST_LOOP0_W + AST_LOOP1_W + AST_OPNUM_W;

  input logic clk;
  input logic rst_n;
  input logic [AST_MAX_PORTS-1:0] fail_ports_ks;
  input logic [AST_OPNUM_W-1:0] tag_num_ks;
  input logic [1:0] run_mode;
  input logic run_start;
  input logic pass_start;
  input logic resume_set;
  input logic pop;
  input logic stop_hit;
  input logic stop_run;
  input logic stop_fs;
  input logic overflow;
  input logic [AST_FIFO_CNT_W-1:0] fifo_count;
  input logic head_valid;
  input logic [REC_W-1:0] head_q;
  input logic [AST_POS_W-1:0] skip_pos;
  input logic [AST_POS_W-1:0] resume_pos;
  input logic resume_valid;
  input logic [AST_MAX_PORTS-1:0] stored_ports_fs;
  input logic [AST_MAX_PORTS-1:0] eligible;
  input logic [AST_MAX_PORTS-1:0] stored;
  input logic block_q;
  input logic drop_any;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_bound :
  assert property (fifo_count <= AST_FIFO_DEPTH);

  a_count_update :
  assert property (##1 fifo_count == $past(
      fifo_count
  ) - ($past(
      pop
  ) && $past(
      fifo_count
  ) != 0) + $countones(
      stored_ports_fs
  ));

  // the pop at the same edge frees no slot
  a_push_fits_free :
  assert property (##1 $countones(stored_ports_fs) <= AST_FIFO_DEPTH - $past(fifo_count));

  a_head_valid :
  assert property (head_valid == (fifo_count != 0));

  a_empty_head_zero :
  assert property (!head_valid |-> head_q == '0);

  // ==========================================================================
  // Push order
  // ==========================================================================
  a_stored_were_failing :
  assert property (##1 (stored_ports_fs & ~$past(fail_ports_ks)) == '0);

  a_stored_eligible :
  assert property ((stored & ~eligible) == '0);

  // The FIFO compares with SKIP a cycle early. Here the stage K position is
  // compared with SKIP directly, so a wrong stage C tag or SKIP edge shows.
  logic [AST_MAX_PORTS-1:0] at_skip;

  always_comb begin
    for (int port = 0; port < AST_MAX_PORTS; port++) begin
      at_skip[port] = {tag_num_ks, port[AST_PORT_W-1:0]} >= skip_pos;
    end
  end

  a_eligible_at_skip :
  assert property (eligible == (fail_ports_ks & at_skip));

  // stored ports are the lowest eligible ones
  wire [AST_MAX_PORTS-1:0] unstored = eligible & ~stored;
  wire [AST_MAX_PORTS-1:0] below_unstored = (unstored & (~unstored + 1'b1)) - 1'b1;

  a_stored_prefix :
  assert property (unstored != '0 |-> (stored & ~below_unstored) == '0);

  a_blocked_stores_nothing :
  assert property (block_q |-> stored == '0);

  // ==========================================================================
  // SKIP, RESUME, overflow
  // ==========================================================================
  a_skip_only_on_pass :
  assert property (!run_start && !pass_start |=> $stable(skip_pos));

  a_resume_held :
  assert property (resume_valid && !run_start && !pass_start |=> resume_valid && $stable(
      resume_pos
  ));

  a_resume_cleared :
  assert property (run_start || pass_start |=> !resume_valid);

  a_overflow_sticky :
  assert property (overflow && !run_start |=> overflow);

  a_overflow_cleared :
  assert property (run_start |=> !overflow);

  a_drop_sets_overflow :
  assert property ((eligible & ~stored) != '0 && !run_start |=> overflow);

  // ==========================================================================
  // Stop pulse
  // ==========================================================================
  logic stop_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_seen <= 1'b0;
    end else if (run_start || pass_start) begin
      stop_seen <= 1'b0;
    end else if (stop_fs) begin
      stop_seen <= 1'b1;
    end
  end

  a_stop_once_per_pass :
  assert property (stop_fs |-> !stop_seen);

  a_stop_single_cycle :
  assert property (stop_fs && !run_start && !pass_start |=> !stop_fs);

  a_normal_never_stops :
  assert property (##1 $past(run_mode) == AST_MODE_NORMAL |-> !stop_fs);

  // stop decision for the records at the coming edge
  wire stop_rule = (run_mode == AST_MODE_STOP) ? (eligible != '0) :
      (run_mode == AST_MODE_RERUN) ? ((eligible & ~stored) != '0) : 1'b0;
  logic rule_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_seen <= 1'b0;
    end else if (run_start || pass_start) begin
      rule_seen <= 1'b0;
    end else if (stop_rule) begin
      rule_seen <= 1'b1;
    end
  end

  a_stop_hit_rule :
  assert property (stop_hit == (stop_rule && !rule_seen && !pass_start && !run_start));

  // the unary count behind drop_any must agree with the slot ranks
  a_drop_any_ranks :
  assert property (drop_any == ((eligible & ~stored) != '0));

  // the sequencer's copy differs only where a start acts
  a_stop_run_rule :
  assert property (stop_run == (stop_rule && !rule_seen));

  a_stop_fs_after_hit :
  assert property (##1 stop_fs == $past(stop_hit));

  a_stop_hit_not_normal :
  assert property (run_mode == AST_MODE_NORMAL |-> !stop_hit);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_eight_pushes :
  cover property ($countones(stored) == 8);

  c_full_with_pop :
  cover property (fifo_count == AST_FIFO_DEPTH && pop && eligible != '0);

  c_stop_hit_drop :
  cover property (stop_hit && run_mode == AST_MODE_RERUN);

  c_resume_set_ignored :
  cover property (resume_valid && resume_set && !pass_start && !run_start);

endmodule

bind ast_fail_fifo ast_fail_fifo_chk u_fail_fifo_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fail_ports_ks  (fail_ports_ks),
    .tag_num_ks     (tag_num_ks),
    .run_mode       (run_mode),
    .run_start      (run_start),
    .pass_start     (pass_start),
    .resume_set     (resume_set),
    .pop            (pop),
    .stop_hit       (stop_hit),
    .stop_run       (stop_run),
    .stop_fs        (stop_fs),
    .overflow       (overflow),
    .fifo_count     (fifo_count),
    .head_valid     (head_valid),
    .head_q         (head_q),
    .skip_pos       (skip_pos),
    .resume_pos     (resume_pos),
    .resume_valid   (resume_valid),
    .stored_ports_fs(stored_ports_fs),
    .eligible       (eligible),
    .stored         (stored),
    .block_q        (block_q),
    .drop_any       (drop_any)
);
