// ============================================================================
// fv_collar_bypass.sv : formal harness for the collar bypass
// ============================================================================

module fv_collar_bypass (
    input logic        clk,
    input logic        rst_n,
    input logic        test_mode,
    input logic        op_valid_is,
    input logic        op_read_is,
    input logic        op_sel_is,
    input logic [15:0] addr_is,
    input logic [71:0] wdata_is,
    input logic [71:0] wmask_is,
    input logic        func_req,
    input logic        func_we,
    input logic [15:0] func_addr,
    input logic [71:0] func_wdata,
    input logic [71:0] func_wmask,
    input logic [71:0] mem_rdata
);

  logic [71:0] func_rdata;
  logic        mem_req;
  logic        mem_we;
  logic [15:0] mem_addr;
  logic [71:0] mem_wdata;
  logic [71:0] mem_wmask;
  logic [71:0] cap_data_cs;
  logic        blocked;

  ast_collar #(
      .WIDTH    (13),
      .LAT      (2),
      .GROUP_LAT(3)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_mode  (test_mode),
      .op_valid_is(op_valid_is),
      .op_read_is (op_read_is),
      .op_sel_is  (op_sel_is),
      .addr_is    (addr_is),
      .wdata_is   (wdata_is),
      .wmask_is   (wmask_is),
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

  // the proof starts in reset, as the chip does
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) a_start_in_reset : assume (!rst_n);
  end

  // test mode as seen by the collar, kept apart from the design
  logic in_test;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_test <= 1'b0;
    end else begin
      in_test <= test_mode;
    end
  end

  wire bypass_ok = mem_req == func_req && mem_we == func_we && mem_addr == func_addr &&
      mem_wdata == func_wdata && mem_wmask == func_wmask;

  always_comb begin
    if (!in_test) a_bypass_pins : assert (bypass_ok);
    a_read_data_passes : assert (func_rdata == mem_rdata);
  end

endmodule
