// ============================================================================
// fv_stc_length.sv : formal harness, schedule length bound and release
// ============================================================================

module fv_stc_length #(
    parameter integer CONFIG = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [ 7:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire        por_go,
    input wire [15:0] eng_done,
    input wire [15:0] eng_pass,
    input wire        sys_hold_ack
);

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"
  `include "fv_stc_env.svh"

`ifdef NO_APB
  always @(*) assume (!psel);
`endif

  localparam integer AGE_W = 40;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer FIELD_STEP = AST_STC_FIELD_FIRST;

  // G + TIMEOUT x 2^SHIFT of one step, plus 1
  function automatic [AGE_W-1:0] step_bound;
    input [AST_STC_TIMEOUT_W-1:0] timeout;
    input [4:0] shift;
    begin
      step_bound = 1 + G + ({{(AGE_W - AST_STC_TIMEOUT_W) {1'b0}}, timeout}
          << ((shift > AST_STC_MAX_SHIFT) ? AST_STC_MAX_SHIFT : shift));
    end
  endfunction

  localparam [AST_STC_TIMEOUT_W-1:0] POR_TIMEOUT =
      AST_STC_TABLE[AST_STC_POR_FIRST*AST_STC_ENTRY_W+AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W];
  localparam [AST_STC_TIMEOUT_W-1:0] FIELD_TIMEOUT =
      AST_STC_TABLE[FIELD_STEP*AST_STC_ENTRY_W+AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W];
  localparam [AGE_W-1:0] POR_BOUND = step_bound(POR_TIMEOUT, AST_STC_SHIFT);

  // The row has one power-on and one field step. SCHED writes keep the
  // field range on that step, so the bound is the step's own.
  initial begin
    if (AST_STC_POR_FIRST != AST_STC_POR_LAST || AST_STC_FIELD_FIRST != AST_STC_FIELD_LAST)
      $error("fv_stc_length: the row must have one power-on and one field step");
  end

  always @(*) begin
    if (psel && pwrite && paddr == AST_STC_R_SCHED) begin
      assume (pwdata[AST_STC_SCHED_FIELD_FIRST_LSB+:4] == FIELD_STEP);
      assume (pwdata[AST_STC_SCHED_FIELD_LAST_LSB+:4] == FIELD_STEP);
    end
  end

  // ==========================================================================
  // Settings in force
  // ==========================================================================
  // Followed from the setting writes that complete without pslverr.
  reg  [AST_STC_TIMEOUT_W-1:0] timeout_q;
  reg  [                  4:0] shift_q;
  wire                         write_ok = psel && penable && pready && pwrite && !pslverr;

  always @(posedge clk or negedge pready) begin
    if (!pready) begin
      timeout_q <= FIELD_TIMEOUT;
      shift_q   <= AST_STC_SHIFT;
    end else if (write_ok) begin
      if (paddr == AST_STC_R_SCHED) shift_q <= pwdata[AST_STC_SCHED_SHIFT_LSB+:5];
      if (paddr == AST_STC_R_STEP0 + 4 * FIELD_STEP)
        timeout_q <= pwdata[AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W];
    end
  end

  // ==========================================================================
  // Schedule ages
  // ==========================================================================
  // p is the first edge at which por_go is seen high, g the first
  // acknowledge rise seen after the request rose.
  reg             release_q;
  reg             grant_q;
  reg             por_open_q;
  reg             field_open_q;
  reg [AGE_W-1:0] por_age_q;
  reg [AGE_W-1:0] field_age_q;
  reg [AGE_W-1:0] field_bound_q;

  wire            por_taken = por_sync_q[1] && !por_prev_q;
  wire            grant_now = sys_hold_req && !grant_q && a_rise;

  always @(posedge clk or negedge pready) begin
    if (!pready) begin
      release_q     <= 1'b0;
      grant_q       <= 1'b0;
      por_open_q    <= 1'b0;
      field_open_q  <= 1'b0;
      por_age_q     <= {AGE_W{1'b0}};
      field_age_q   <= {AGE_W{1'b0}};
      field_bound_q <= {AGE_W{1'b0}};
    end else begin
      release_q <= sys_release;
      grant_q   <= sys_hold_req && (grant_q || a_rise);

      if (por_taken) begin
        por_open_q <= 1'b1;
        por_age_q  <= {AGE_W{1'b0}};
      end else begin
        if (sys_release) por_open_q <= 1'b0;
        if (por_age_q != AGE_MAX) por_age_q <= por_age_q + 1'b1;
      end

      if (grant_now) begin
        field_open_q  <= 1'b1;
        field_age_q   <= {AGE_W{1'b0}};
        field_bound_q <= step_bound(timeout_q, shift_q);
      end else begin
        if (!sys_hold_req) field_open_q <= 1'b0;
        if (field_age_q != AGE_MAX) field_age_q <= field_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (live) begin
      // sys_release never falls while rst_n is high
      if (release_q) assert (sys_release);

      // the power-on schedule ends at z <= p + bound, released from z + 1
      if (por_open_q) assert (por_age_q <= POR_BOUND);

      // a field schedule ends at z <= g + bound, request low from z + 1
      if (field_open_q) assert (field_age_q <= field_bound_q);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (live) begin
      cover (por_open_q && sys_release);
      cover (field_open_q && !sys_hold_req);
      cover (field_open_q && !sys_hold_req && field_age_q == field_bound_q);
    end
  end

endmodule
