// ============================================================================
// tb_stc_known.sv : known control outputs from reset, netlist runs
// ============================================================================

module tb_stc_known #(
    parameter integer NE = 1
) (
    input logic          clk,
    input logic          rst_n,
    input int            cycle,
    input logic [NE-1:0] eng_start,
    input logic          sys_release,
    input logic          sys_hold_req,
    input logic          done,
    input logic          pass,
    input logic          fault_crit,
    input logic          fault_noncrit,
    input logic          irq,
    input logic          pready,
    input logic          pslverr
);

  localparam integer REPORT_LIMIT = 10;

  int reset_cycle = 0;
  int first_cycle = 0;
  int last_cycle = 0;
  int checked = 0;
  int unknown = 0;

  task automatic check_known(string pin, logic [NE-1:0] value);
    if (!$isunknown(value)) return;
    unknown++;
    if (unknown <= REPORT_LIMIT)
      $error("tb_stc_known: cycle %0d pin %s unknown (%b) after reset", cycle, pin, value);
  endtask

  // Sampled a little after the testbench's own sample point, in every cycle
  // from the first one with rst_n low.
  always @(negedge clk) begin
    #2;
    if (reset_cycle == 0 && rst_n === 1'b0 && cycle > 0) reset_cycle = cycle;
    if (reset_cycle != 0) begin
      if (first_cycle == 0) first_cycle = cycle;
      last_cycle = cycle;
      checked++;
      check_known("eng_start", eng_start);
      check_known("sys_release", NE'(sys_release));
      check_known("sys_hold_req", NE'(sys_hold_req));
      check_known("done", NE'(done));
      check_known("pass", NE'(pass));
      check_known("fault_crit", NE'(fault_crit));
      check_known("fault_noncrit", NE'(fault_noncrit));
      check_known("irq", NE'(irq));
      check_known("pready", NE'(pready));
      check_known("pslverr", NE'(pslverr));
    end
  end

  final begin
    if (reset_cycle == 0) $error("tb_stc_known: rst_n was never seen low");
    else if (unknown == 0)
      $display(
          "tb_stc_known: control outputs known in cycles %0d to %0d (%0d cycles) from rst_n low in cycle %0d",
          first_cycle,
          last_cycle,
          checked,
          reset_cycle
      );
    else $error("tb_stc_known: %0d unknown control outputs after reset", unknown);
  end

endmodule

bind tb_stc tb_stc_known #(
    .NE(NE)
) u_known (
    .clk          (clk),
    .rst_n        (rst_n),
    .cycle        (cycle),
    .eng_start    (eng_start),
    .sys_release  (sys_release),
    .sys_hold_req (sys_hold_req),
    .done         (done),
    .pass         (pass),
    .fault_crit   (fault_crit),
    .fault_noncrit(fault_noncrit),
    .irq          (irq),
    .pready       (pready),
    .pslverr      (pslverr)
);
