// ============================================================================
// fv_addr_visit.sv : formal harness, visit-once and reverse order
// ============================================================================

module fv_addr_visit #(
    parameter integer WORDS = 16,
    parameter integer COL_BITS = 2,
    parameter integer ORDER = 0
) (
    input logic clk,
    input logic [2:0] junk_order,
    input logic junk_down,
    input logic [4:0] junk_i
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================
  function automatic integer clog2(input integer value);
    integer bits;
    bits = 0;
    while ((1 << bits) < value) bits = bits + 1;
    return bits;
  endfunction

  localparam integer ABITS = clog2(WORDS);
  localparam integer ROWS = WORDS >> COL_BITS;
  localparam integer CNT_W = 10;

  // ==========================================================================
  // Free values
  // ==========================================================================
  // i, the probed address and the probed position are registers with no
  // reset that hold their start value, so each proof covers every value at
  // once. Segment inputs are free outside the setup and load cycles.
  logic [4:0] any_i;
  logic [AST_ADDR_W-1:0] probe_addr;
  logic [CNT_W-1:0] probe_pos;

  always_ff @(posedge clk) begin
    any_i <= any_i;
    probe_addr <= probe_addr;
    probe_pos <= probe_pos;
  end

  // ==========================================================================
  // Schedule: reset, up element, down element loaded back to back
  // ==========================================================================
  localparam integer UP_LOAD = 2;
  localparam integer DOWN_LOAD = UP_LOAD + WORDS;
  localparam integer END_CYCLE = DOWN_LOAD + WORDS;

  logic [CNT_W-1:0] cycle = '0;
  logic rst_n;
  logic load;
  logic step;
  logic setup;
  logic [2:0] nxt_order;
  logic nxt_down;
  logic [4:0] nxt_i;
  logic [AST_ADDR_W-1:0] addr_is;
  logic last;

  always_ff @(posedge clk) if (cycle <= END_CYCLE) cycle <= cycle + 1'b1;

  assign rst_n = (cycle != 0);
  assign load = (cycle == UP_LOAD) || (cycle == DOWN_LOAD);
  assign step = !load && (cycle > UP_LOAD) && (cycle < END_CYCLE);
  assign setup = (cycle == UP_LOAD - 1) || (cycle == UP_LOAD) || (cycle == DOWN_LOAD - 1)
               || (cycle == DOWN_LOAD);
  assign nxt_order = setup ? ORDER[2:0] : junk_order;
  assign nxt_down = setup ? (cycle >= DOWN_LOAD - 1) : junk_down;
  assign nxt_i = setup ? ((ORDER == AST_ORD_POW2) ? any_i : 5'd0) : junk_i;

  always_comb begin
    assume (any_i < ABITS);
    assume (probe_addr < WORDS);
    assume (probe_pos < WORDS);
  end

  ast_addr_gen u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .geo_words    (AST_WORDS_W'(WORDS)),
      .geo_rows     (AST_WORDS_W'(ROWS)),
      .geo_cmux_log2(AST_CMUX_LOG2_W'(COL_BITS)),
      .geo_abits    (5'(ABITS)),
      .nxt_order    (nxt_order),
      .nxt_down     (nxt_down),
      .nxt_i        (nxt_i),
      .load         (load),
      .step         (step),
      .addr_is      (addr_is),
      .last         (last)
  );

  // ==========================================================================
  // Position in the running element
  // ==========================================================================
  logic in_up;
  logic in_down;
  logic [CNT_W-1:0] position;

  assign in_up = (cycle > UP_LOAD) && (cycle <= DOWN_LOAD);
  assign in_down = (cycle > DOWN_LOAD) && (cycle <= END_CYCLE);
  assign position = in_down ? cycle - DOWN_LOAD - 1'b1 : cycle - UP_LOAD - 1'b1;

  // ==========================================================================
  // Probe state
  // ==========================================================================
  logic [1:0] hits_up = '0;
  logic [1:0] hits_down = '0;
  logic [AST_ADDR_W-1:0] recorded = '0;

  always_ff @(posedge clk) begin
    if (in_up && addr_is == probe_addr && hits_up != 2'd3) hits_up <= hits_up + 1'b1;
    if (in_down && addr_is == probe_addr && hits_down != 2'd3) hits_down <= hits_down + 1'b1;
    if (in_up && position == probe_pos) recorded <= addr_is;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (in_up || in_down) begin
      assert (addr_is < WORDS);
      assert (last == (position == WORDS - 1));
    end
    if (in_up && addr_is == probe_addr) assert (hits_up == 2'd0);
    if (in_down && addr_is == probe_addr) assert (hits_down == 2'd0);
    if (in_up && position == WORDS - 1) assert (hits_up + (addr_is == probe_addr) == 2'd1);
    if (in_down && position == WORDS - 1) assert (hits_down + (addr_is == probe_addr) == 2'd1);
    if (in_down && position == WORDS - 1 - probe_pos) assert (addr_is == recorded);
    if (cycle == END_CYCLE) cover (1'b1);
  end

endmodule
