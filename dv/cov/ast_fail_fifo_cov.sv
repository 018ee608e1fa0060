// ============================================================================
// ast_fail_fifo_cov.sv : fail FIFO cover points
// ============================================================================

module ast_fail_fifo_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] fail_ports_ks,
    input logic [7:0] eligible,
    input logic [7:0] stored,
    input logic       drop_any,
    input logic [1:0] run_mode,
    input logic       run_start,
    input logic       pass_start,
    input logic       pop,
    input logic       overflow,
    input logic [4:0] fifo_count,
    input logic       resume_valid
);

  `include "ast_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  int push_hits [AST_MAX_PORTS];
  int named_hits[string];

  function automatic void hit(input string name);
    if (named_hits.exists(name)) named_hits[name]++;
    else named_hits[name] = 1;
  endfunction

  // ==========================================================================
  // Pushes per edge and occupancy
  // ==========================================================================
  for (genvar count = 1; count <= AST_MAX_PORTS; count++) begin : g_push
    cov_push :
    cover property (disable iff (!rst_n) $countones(stored) == count) push_hits[count-1]++;
  end

  cov_fifo_full :
  cover property (disable iff (!rst_n) fifo_count == AST_FIFO_CNT_W'(AST_FIFO_DEPTH))
    hit("cov_fifo_full");

  // the pop at a full edge frees no slot for the records of that edge
  cov_full_pop_push :
  cover property (disable iff (!rst_n)
      fifo_count == AST_FIFO_CNT_W'(AST_FIFO_DEPTH) && pop && eligible != '0)
    hit("cov_full_pop_push");

  cov_pop_push :
  cover property (disable iff (!rst_n) fifo_count != '0 && pop && stored != '0) hit("cov_pop_push");

  // ==========================================================================
  // Overflow, SKIP and RESUME
  // ==========================================================================
  cov_overflow_normal :
  cover property (disable iff (!rst_n)
      drop_any && !overflow && !run_start && run_mode == AST_MODE_NORMAL)
    hit("cov_overflow_normal");

  // SKIP inside one op: lower failing ports are below SKIP, higher ones stored
  cov_skip_shared :
  cover property (disable iff (!rst_n) (fail_ports_ks & ~eligible) != '0 && stored != '0)
    hit("cov_skip_shared");

  // RESUME latched at a dropped record whose op also stored a record
  cov_resume_shared :
  cover property (disable iff (!rst_n)
      !resume_valid && drop_any && stored != '0 && !run_start && !pass_start)
    hit("cov_resume_shared");

  final begin
    foreach (push_hits[index]) $display("cover cov_push[%0d] %0d", index + 1, push_hits[index]);
    foreach (named_hits[name]) $display("cover %s %0d", name, named_hits[name]);
  end

endmodule

bind ast_fail_fifo ast_fail_fifo_cov u_fail_fifo_cov (.*);
