// ============================================================================
// ast_collar_chk.sv : collar bypass, select and capture assertions
// ============================================================================

module ast_collar_chk #(
    parameter integer WIDTH = 72
) (
    clk,
    rst_n,
    test_mode,
    test_sel_q,
    op_valid_is,
    op_read_is,
    op_sel_is,
    addr_is,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_wmask,
    func_rdata,
    mem_req,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    cap_data_cs,
    blocked
);

  `include "ast_defs.vh"

  localparam [AST_DATA_W-1:0] WIDTH_MASK = (WIDTH >= AST_DATA_W) ?
      {AST_DATA_W{1'b1}} : ({AST_DATA_W{1'b1}} >> (AST_DATA_W - WIDTH));

  input logic clk;
  input logic rst_n;
  input logic test_mode;
  input logic test_sel_q;
  input logic op_valid_is;
  input logic op_read_is;
  input logic op_sel_is;
  input logic [AST_ADDR_W-1:0] addr_is;
  input logic func_req;
  input logic func_we;
  input logic [AST_ADDR_W-1:0] func_addr;
  input logic [AST_DATA_W-1:0] func_wdata;
  input logic [AST_DATA_W-1:0] func_wmask;
  input logic [AST_DATA_W-1:0] func_rdata;
  input logic mem_req;
  input logic mem_we;
  input logic [AST_ADDR_W-1:0] mem_addr;
  input logic [AST_DATA_W-1:0] mem_wdata;
  input logic [AST_DATA_W-1:0] mem_wmask;
  input logic [AST_DATA_W-1:0] mem_rdata;
  input logic [AST_DATA_W-1:0] cap_data_cs;
  input logic blocked;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Bypass
  // ==========================================================================
  // These hold in reset too, so they carry no disable.
  a_bypass_pins :
  assert property (disable iff (1'b0)
    !test_sel_q |-> mem_req == func_req && mem_we == func_we && mem_addr == func_addr &&
                    mem_wdata == func_wdata && mem_wmask == func_wmask);

  a_read_data_passes :
  assert property (disable iff (1'b0) func_rdata == mem_rdata);

  // test mode as the collar sees it, registered here apart from the design
  logic test_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) test_seen_q <= 1'b0;
    else test_seen_q <= test_mode;
  end

  a_bypass_after_release :
  assert property (disable iff (!rst_n)
    !test_seen_q |-> mem_req == func_req && mem_we == func_we && mem_addr == func_addr &&
                     mem_wdata == func_wdata && mem_wmask == func_wmask);

  // Sampled at the falling clock edge: from a random start state the simulator
  // only applies a reset that was already low at time 0 at the first rising
  // edge, where real flops would have been cleared by the reset level.
  a_reset_is_bypass :
  assert property (@(negedge clk) disable iff (1'b0) !rst_n |-> !test_sel_q);

  // ==========================================================================
  // Test mode
  // ==========================================================================
  a_select_follows :
  assert property (disable iff (!rst_n) ##1 test_sel_q == $past(test_mode));

  a_test_request :
  assert property (disable iff (!rst_n) ##1 test_sel_q |-> mem_req == $past(
      op_valid_is && op_sel_is
  ));

  a_test_op :
  assert property (disable iff (!rst_n) ##1 test_sel_q && $past(
      op_valid_is && op_sel_is
  ) |-> mem_we == !$past(
      op_read_is
  ) && mem_addr == $past(
      addr_is
  ));

  a_upper_bits_low :
  assert property (disable iff (!rst_n)
    test_sel_q |-> (mem_wdata & ~WIDTH_MASK) == '0 && (mem_wmask & ~WIDTH_MASK) == '0);

  a_capture_upper_low :
  assert property (disable iff (!rst_n) (cap_data_cs & ~WIDTH_MASK) == '0);

  // ==========================================================================
  // Blocked functional access
  // ==========================================================================
  a_blocked_pulse :
  assert property (disable iff (!rst_n) ##1 blocked == $past(test_sel_q && func_req));

  a_blocked_not_at_sram :
  assert property (disable iff (!rst_n) test_sel_q && func_req && !$past(
      op_valid_is && op_sel_is
  ) |-> !mem_req);

  c_blocked :
  cover property (disable iff (!rst_n) blocked);

endmodule

bind ast_collar ast_collar_chk #(
    .WIDTH(WIDTH)
) u_collar_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_mode  (test_mode),
    .test_sel_q (test_sel_q),
    .op_valid_is(op_valid_is),
    .op_read_is (op_read_is),
    .op_sel_is  (op_sel_is),
    .addr_is    (addr_is),
    .func_req   (func_req),
    .func_we    (func_we),
    .func_addr  (func_addr),
    .func_wdata (func_wdata),
    .func_wmask (func_wmask),
    .func_rdata (func_rdata),
    .mem_req    (mem_req),
    .mem_we     (mem_we),
    .mem_addr   (mem_addr),
    .mem_wdata  (mem_wdata),
    .mem_wmask  (mem_wmask),
    .mem_rdata  (mem_rdata),
    .cap_data_cs(cap_data_cs),
    .blocked    (blocked)
);
