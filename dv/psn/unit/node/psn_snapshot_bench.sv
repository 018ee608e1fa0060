// ============================================================================
// psn_snapshot_bench.sv : read snapshot of a repair node under fail events
// ============================================================================

module psn_snapshot_bench #(
    parameter int W = 8,
    parameter int NODE_ID = 4,
    parameter int SEED = 1
) (
    output logic done,
    output int   errors
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  localparam int WPR = 32 / W;
  localparam int SB_W = AST_PSN_SB_W;
  localparam int PERIOD = 10;
  localparam int READS = 200;
  localparam logic [AST_PSN_DESC_W-1:0] DESC = ast_psn_repair_desc(64, 4, 8, 1, 1);

  // RH_STATUS with ENABLE set and no failing bit: CLEAN, REPAIRABLE, ANALYZING
  localparam logic [15:0] STATUS_LOW = 16'h000B;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [W-1:0] in_data = '0;
  logic [SB_W-1:0] in_sb = '0;
  logic out_valid;
  logic [W-1:0] out_data;
  logic [SB_W-1:0] out_sb;
  logic scan_en;
  logic scan_shift;
  logic capture_en;
  logic [31:0] scan_in;
  logic fail_valid = 1'b0;
  logic [1:0] rep_row_en;
  logic [31:0] rep_row_addr;
  logic [1:0] rep_col_en;
  logic [13:0] rep_col_io;

  always #(PERIOD / 2) clk = ~clk;

  ast_psn_node #(
      .NODE_ID(NODE_ID),
      .DESC   (DESC),
      .W      (W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_sb       (in_sb),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_sb      (out_sb),
      .scan_en     (scan_en),
      .scan_shift  (scan_shift),
      .capture_en  (capture_en),
      .scan_in     (scan_in),
      .scan_out    (32'hFFFF_FFFF),
      .fail_valid  (fail_valid),
      .fail_addr   (16'd0),
      .fail_bits   (72'd0),
      .rep_row_en  (rep_row_en),
      .rep_row_addr(rep_row_addr),
      .rep_col_en  (rep_col_en),
      .rep_col_io  (rep_col_io)
  );

  function automatic int edge_now();
    return int'(($time - 64'(PERIOD / 2)) / 64'(PERIOD));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("snapshot W=%0d t=%0t %s", W, $time, what);
  endtask

  // ==========================================================================
  // Reference
  // ==========================================================================
  // An event in cycle d is counted in the status from cycle d + 4 on.
  int event_cycles[$];
  logic [31:0] want_q[$];
  int reads_checked;

  function automatic int count_at(input int cycle);
    int count;
    count = 0;
    foreach (event_cycles[i]) if (event_cycles[i] + 4 <= cycle) count++;
    return count;
  endfunction

  function automatic logic [SB_W-1:0] reg_sb(input int idx, input int pos, input bit write);
    logic [SB_W-1:0] sb;
    sb = '0;
    sb[AST_PSN_SB_KIND_LSB+:2] = AST_PSN_KIND_REG;
    sb[AST_PSN_SB_ID_LSB+:5] = 5'(NODE_ID);
    sb[AST_PSN_SB_REG_LSB+:5] = 5'(idx);
    sb[AST_PSN_SB_POS_LSB+:2] = 2'(pos);
    sb[AST_PSN_SB_WRITE_BIT] = write;
    return sb;
  endfunction

  // fail events without a failing bit on random cycles once enabled
  bit events_on = 0;

  always @(posedge clk) begin
    if (fail_valid) event_cycles.push_back(edge_now());
    fail_valid <= events_on && ($urandom_range(3) != 0);
  end

  // the pins of the other host kind stay low
  always @(posedge clk) begin
    if (rst_n && (scan_en || scan_shift || capture_en || scan_in != '0)) fail("scan pins not low");
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_sb[AST_PSN_SB_KIND_LSB+:2] == AST_PSN_KIND_REG &&
        !out_sb[AST_PSN_SB_WRITE_BIT]) begin
      int pos;
      logic [31:0] want;
      pos  = int'(out_sb[AST_PSN_SB_POS_LSB+:2]);
      want = want_q[0];
      if (out_data !== want[pos*W+:W])
        fail($sformatf("read word %0d is %h, expected %h", pos, out_data, want[pos*W+:W]));
      if (pos == WPR - 1) begin
        void'(want_q.pop_front());
        reads_checked++;
      end
    end
  end

  // ==========================================================================
  // Program
  // ==========================================================================
  initial begin
    void'($urandom(SEED));
    done = 0;
    errors = 0;
    reads_checked = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // RH_CTRL ENABLE
    for (int k = 0; k < WPR; k++) begin
      in_valid <= 1'b1;
      in_data  <= (k == 0) ? W'(1) : '0;
      in_sb    <= reg_sb(int'(AST_PSN_R_RH_CTRL), k, 1);
      @(posedge clk);
    end
    in_valid <= 1'b0;
    in_sb <= '0;
    @(posedge clk);
    events_on = 1;

    // RH_STATUS reads, each word one to three cycles apart
    for (int n = 0; n < READS; n++) begin
      for (int k = 0; k < WPR; k++) begin
        int gap;
        gap = $urandom_range(2);
        if (gap > 0) begin
          in_valid <= 1'b0;
          in_sb <= '0;
          repeat (gap) @(posedge clk);
        end
        in_valid <= 1'b1;
        in_data  <= W'($urandom);
        in_sb    <= reg_sb(int'(AST_PSN_R_RH_STATUS), k, 0);
        if (k == 0) want_q.push_back({16'(count_at(edge_now() + 1)), STATUS_LOW});
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    in_sb <= '0;
    events_on = 0;
    repeat (10) @(posedge clk);

    if (reads_checked != READS) fail($sformatf("%0d reads checked of %0d", reads_checked, READS));
    $display("snapshot W=%0d: %0d reads checked, %0d events, %0d errors", W, reads_checked,
             event_cycles.size(), errors);
    done = 1;
  end

endmodule
