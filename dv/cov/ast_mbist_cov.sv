// ============================================================================
// ast_mbist_cov.sv : block-level cover points
// ============================================================================

module ast_mbist_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_sync_n,
    input logic        trst_n,
    input logic        st_busy,
    input logic        ag_load,
    input logic        op_valid_is,
    input logic        op_read_is,
    input logic [15:0] addr_is,
    input logic [ 7:0] blocked,
    input logic        run_transparent,
    input logic        tr_valid_is
);

  default clocking cb @(posedge clk);
  endclocking

  int named_hits[string];

  function automatic void hit(input string name);
    if (named_hits.exists(name)) named_hits[name]++;
    else named_hits[name] = 1;
  endfunction

  // ==========================================================================
  // Resets alone in mid-run
  // ==========================================================================
  // The run state is reset asynchronously with rst_n, so busy is taken from
  // the last clock edge before rst_n fell.
  logic busy_q;
  logic busy_at_reset;
  logic trst_in_reset;

  always_ff @(posedge clk) busy_q <= rst_n && st_busy;

  always @(negedge rst_n) busy_at_reset <= busy_q && trst_n;

  always @(negedge rst_n or negedge trst_n) trst_in_reset <= !rst_n && !trst_n;

  cov_rst_mid_run :
  cover property (disable iff (!rst_n) busy_at_reset && !trst_in_reset && $rose(
      rst_sync_n
  ))
    hit("cov_rst_mid_run");

  cov_trst_mid_run :
  cover property (disable iff (!rst_n) !trst_n && st_busy) hit("cov_trst_mid_run");

  // ==========================================================================
  // Element boundary
  // ==========================================================================
  // A write ends one element and the next element starts with a read of the
  // same address.
  cov_boundary_write_read :
  cover property (disable iff (!rst_n)
      op_valid_is && !op_read_is && ag_load ##1 op_valid_is && op_read_is && $stable(
      addr_is
  ))
    hit("cov_boundary_write_read");

  // ==========================================================================
  // Functional request during a test
  // ==========================================================================
  cov_func_mid_element :
  cover property (disable iff (!rst_n) blocked != '0 && op_valid_is && !ag_load)
    hit("cov_func_mid_element");

  cov_func_mid_transparent :
  cover property (disable iff (!rst_n) blocked != '0 && run_transparent && tr_valid_is)
    hit("cov_func_mid_transparent");

  final foreach (named_hits[name]) $display("cover %s %0d", name, named_hits[name]);

endmodule

bind ast_mbist ast_mbist_cov u_mbist_cov (.*);
