// ============================================================================
// ast_fail_count_chk.sv : fail counter assertions
// ============================================================================

module ast_fail_count_chk (
    clk,
    rst_n,
    run_mode,
    count_clear,
    fail_fs,
    stored_ports_fs,
    counted,
    new_row,
    fail_total,
    fail_rows,
    io_count
);

  `include "ast_defs.vh"

  localparam integer TOTAL_W = 32;
  localparam integer IO_W = 16;

  input logic clk;
  input logic rst_n;
  input logic [1:0] run_mode;
  input logic count_clear;
  input logic [AST_MAX_PORTS-1:0] fail_fs;
  input logic [AST_MAX_PORTS-1:0] stored_ports_fs;
  input logic [AST_MAX_PORTS-1:0] counted;
  input logic [AST_MAX_PORTS-1:0] new_row;
  input logic [AST_MAX_PORTS*TOTAL_W-1:0] fail_total;
  input logic [AST_MAX_PORTS*TOTAL_W-1:0] fail_rows;
  input logic [AST_DATA_W*IO_W-1:0] io_count;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Counted reads
  // ==========================================================================
  a_counted_fail :
  assert property ((counted & ~fail_fs) == '0);

  a_stored_only :
  assert property (run_mode != AST_MODE_NORMAL |-> (counted & ~stored_ports_fs) == '0);

  a_normal_all :
  assert property (run_mode == AST_MODE_NORMAL |-> counted == fail_fs);

  // ==========================================================================
  // Clear
  // ==========================================================================
  a_clear_zero :
  assert property (count_clear |=> fail_total == '0 && fail_rows == '0 && io_count == '0);

  // a record at the clear edge is dropped
  a_clear_drops :
  assert property (count_clear |=> fail_fs == '0);

  // ==========================================================================
  // Counter steps
  // ==========================================================================
  // Each $past takes a slice of the input port. Verilator 5.052 never samples
  // the $past of a net declared inside a generate block (it stays at its
  // initial 0), so no such net is used here.
  genvar port;
  generate
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin : g_port
      a_total_step :
      assert property (!count_clear |=> fail_total[port*TOTAL_W+:TOTAL_W] == $past(
          fail_total[port*TOTAL_W+:TOTAL_W]
      ) + ($past(
          counted[port]
      ) && $past(
          fail_total[port*TOTAL_W+:TOTAL_W]
      ) != '1));

      a_rows_step :
      assert property (!count_clear |=> fail_rows[port*TOTAL_W+:TOTAL_W] == $past(
          fail_rows[port*TOTAL_W+:TOTAL_W]
      ) + ($past(
          counted[port] && new_row[port]
      ) && $past(
          fail_rows[port*TOTAL_W+:TOTAL_W]
      ) != '1));
    end
  endgenerate

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < AST_DATA_W; bit_index = bit_index + 1) begin : g_io
      a_io_never_down :
      assert property (!count_clear |=> io_count[bit_index*IO_W+:IO_W] >= $past(
          io_count[bit_index*IO_W+:IO_W]
      ));

      a_io_single_step :
      assert property (!count_clear |=> io_count[bit_index*IO_W+:IO_W] - $past(
          io_count[bit_index*IO_W+:IO_W]
      ) <= 1);
    end
  endgenerate

endmodule
