// ============================================================================
// fv_psn_chain.sv : formal harness, word order and count through the chain
// ============================================================================

module fv_psn_chain (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [ 7:0] in_data,
    input wire [63:0] scan_out,
    input wire [ 0:0] fail_valid,
    input wire [15:0] fail_addr,
    input wire [71:0] fail_bits,
    input wire [31:0] fuse_rd_data
);

  `include "ast_psn_defs.vh"

  // CHAIN3 row: W = 8, three nodes, two scan hosts and one repair host
  localparam integer CONFIG = 5;
  localparam integer W = 8;
  localparam integer NUM_NODES = 3;
  localparam integer LATENCY = NUM_NODES + 3;
  localparam integer HEAD_DELAY = 2;
  localparam integer KIND_DELAY = LATENCY - HEAD_DELAY;

  wire out_valid;
  wire [W-1:0] out_data;
  wire repair_done;
  wire [1:0] scan_en;
  wire [1:0] scan_shift;
  wire [1:0] capture_en;
  wire [63:0] scan_in;
  wire [1:0] rep_row_en;
  wire [31:0] rep_row_addr;
  wire [1:0] rep_col_en;
  wire [13:0] rep_col_io;
  wire fuse_rd_en;
  wire [1:0] fuse_rd_addr;
  wire fuse_pgm_en;
  wire [6:0] fuse_pgm_addr;

  ast_psn #(
      .CONFIG(CONFIG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .repair_done  (repair_done),
      .scan_en      (scan_en),
      .scan_shift   (scan_shift),
      .capture_en   (capture_en),
      .scan_in      (scan_in),
      .scan_out     (scan_out),
      .fail_valid   (fail_valid),
      .fail_addr    (fail_addr),
      .fail_bits    (fail_bits),
      .rep_row_en   (rep_row_en),
      .rep_row_addr (rep_row_addr),
      .rep_col_en   (rep_col_en),
      .rep_col_io   (rep_col_io),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The block starts in reset. Later resets are free.
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // ==========================================================================
  // Accepted words
  // ==========================================================================
  wire sync_n = u_dut.rst_sync_n;
  wire load_active = u_dut.load_active;
  wire taken = sync_n & (load_active ? u_dut.inj_valid : in_valid);
  wire [W-1:0] taken_data = load_active ? u_dut.inj_data : in_data;
  wire [1:0] head_kind = u_dut.chain_sb[AST_PSN_SB_KIND_LSB+:2];
  wire head_passes = u_dut.chain_valid[0] &
      ((head_kind == AST_PSN_KIND_HDR) | (head_kind == AST_PSN_KIND_DISC));

  // Delay lines, cleared with the block so that words lost to a reset are
  // not expected. Stage j holds the value of j + 1 cycles ago.
  reg [LATENCY-1:0] line_valid;
  reg [LATENCY*W-1:0] line_data;
  reg [KIND_DELAY-1:0] line_passes;

  always @(posedge clk or negedge sync_n) begin
    if (!sync_n) begin
      line_valid  <= {LATENCY{1'b0}};
      line_data   <= {(LATENCY * W) {1'b0}};
      line_passes <= {KIND_DELAY{1'b0}};
    end else begin
      line_valid  <= {line_valid[LATENCY-2:0], taken};
      line_data   <= {line_data[(LATENCY-1)*W-1:0], taken_data};
      line_passes <= {line_passes[KIND_DELAY-2:0], head_passes};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && sync_n) begin
      // out_valid in cycle k + N + 3 exactly when a word was taken in cycle k
      assert (out_valid == line_valid[LATENCY-1]);

      // header and discarded words leave unchanged
      if (out_valid && line_passes[KIND_DELAY-1]) assert (out_data == line_data[(LATENCY-1)*W+:W]);

      // the chain head holds the word taken two cycles ago
      assert (u_dut.chain_valid[0] == line_valid[HEAD_DELAY-1]);

      cover (out_valid && line_passes[KIND_DELAY-1] && $past(out_valid));
      cover (out_valid && $past(load_active, LATENCY) && $past(u_dut.inj_valid, LATENCY));
      cover (out_valid && !$past(load_active, LATENCY) && $past(in_valid, LATENCY));
    end
  end

endmodule
