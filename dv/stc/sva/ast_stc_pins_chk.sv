// ============================================================================
// ast_stc_pins_chk.sv : start, hold and release rules on the block pins
// ============================================================================

module ast_stc_pins_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    pslverr,
    por_go,
    eng_start,
    eng_done,
    sys_release,
    sys_hold_req,
    sys_hold_ack
);

  parameter integer CONFIG = 3;

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"

  localparam integer NE = AST_STC_NE;
  localparam integer G = AST_STC_G;
  localparam longint AGE_MAX = 64'h0000_4000_0000_0000;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [AST_STC_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic pslverr;
  input logic por_go;
  input logic [NE-1:0] eng_start;
  input logic [NE-1:0] eng_done;
  input logic sys_release;
  input logic sys_hold_req;
  input logic sys_hold_ack;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  function automatic longint older(longint age);
    return (age >= AGE_MAX) ? AGE_MAX : age + 1;
  endfunction

  // Sum of G + TIMEOUT x 2^SHIFT over the steps first to last, plus 1
  function automatic longint schedule_bound(input logic [AST_STC_TABLE_W-1:0] steps,
                                            input int first, input int last, input int shift);
    longint total;
    total = 1;
    for (int k = 0; k < AST_STC_STEPS; k++) begin
      if (k >= first && k <= last) begin
        total += G + (longint'(steps[k*AST_STC_ENTRY_W+AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W])
            << ((shift > AST_STC_MAX_SHIFT) ? AST_STC_MAX_SHIFT : shift));
      end
    end
    return total;
  endfunction

  // ==========================================================================
  // Seen inputs
  // ==========================================================================
  // pready is the block's synchronized reset, so these flops leave reset at
  // the block's own first edge.
  logic [1:0] por_sync_q;
  logic [1:0] ack_sync_q;
  logic       ack_prev_q;
  logic       por_prev_q;
  logic       a_now;
  logic       a_rise;

  assign a_now  = ack_sync_q[1];
  assign a_rise = a_now && !ack_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      por_sync_q <= 2'b00;
      ack_sync_q <= 2'b00;
      ack_prev_q <= 1'b0;
      por_prev_q <= 1'b0;
    end else if (!pready) begin
      por_sync_q <= 2'b00;
      ack_sync_q <= 2'b00;
      ack_prev_q <= 1'b0;
      por_prev_q <= 1'b0;
    end else begin
      por_sync_q <= {por_sync_q[0], por_go};
      ack_sync_q <= {ack_sync_q[0], sys_hold_ack};
      ack_prev_q <= a_now;
      por_prev_q <= por_prev_q || por_sync_q[1];
    end
  end

  // ==========================================================================
  // Start low time and starts of one step
  // ==========================================================================
  logic [NE-1:0] start_q;
  logic [NE-1:0] rises;

  assign rises = eng_start & ~start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= '0;
    else start_q <= eng_start;
  end

  for (genvar j = 0; j < NE; j++) begin : g_engine
    longint low_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) low_q <= AGE_MAX;
      else if (eng_start[j]) low_q <= 0;
      else low_q <= older(low_q);
    end

    a_start_low_g :
    assert property (rises[j] |-> low_q >= G);
  end

  // Every start of a step rises at its start edge, when all starts are low.
  a_starts_together :
  assert property (rises != '0 |-> start_q == '0);

  // ==========================================================================
  // Fresh grant before a field start
  // ==========================================================================
  // Every schedule after the release is a field schedule. grant_q is set by
  // an acknowledge rise seen while the request is high, so after it rose.
  logic req_q;
  logic grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      req_q   <= sys_hold_req;
      grant_q <= sys_hold_req && (grant_q || a_rise);
    end
  end

  a_req_after_ack_low :
  assert property (sys_hold_req && !req_q |-> !ack_prev_q);

  a_field_start_after_grant :
  assert property (rises != '0 && sys_release |-> grant_q && sys_hold_req);

  // ==========================================================================
  // Release
  // ==========================================================================
  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= 1'b0;
    else release_q <= sys_release;
  end

  a_release_never_falls :
  assert property (release_q |-> sys_release);

  a_release_only_after_por :
  assert property (sys_release |-> por_prev_q);

  // ==========================================================================
  // Schedule length bound
  // ==========================================================================
  // The power-on schedule runs the row's steps. A field schedule runs the
  // table in force at its request, which is followed here from the setting
  // writes that got no pslverr.
  localparam longint POR_BOUND = schedule_bound(
      AST_STC_TABLE, AST_STC_POR_FIRST, AST_STC_POR_LAST, AST_STC_SHIFT
  );

  logic   [AST_STC_TABLE_W-1:0] table_q;
  logic   [               31:0] sched_q;
  logic                         write_ok;
  longint                       por_age_q;
  longint                       grant_age_q;
  longint                       field_bound_q;
  logic                         por_open_q;
  logic                         field_open_q;

  assign write_ok = psel && penable && pready && pwrite && !pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q       <= AST_STC_TABLE;
      sched_q       <= AST_STC_SCHED;
      por_age_q     <= 0;
      grant_age_q   <= 0;
      field_bound_q <= 0;
      por_open_q    <= 1'b0;
      field_open_q  <= 1'b0;
    end else begin
      if (write_ok && paddr == AST_STC_R_SCHED) sched_q <= pwdata;
      if (write_ok && paddr >= AST_STC_R_STEP0 && paddr[1:0] == 2'b00) begin
        table_q[((paddr-AST_STC_R_STEP0)>>2)*AST_STC_ENTRY_W+:AST_STC_ENTRY_W] <=
            pwdata[AST_STC_ENTRY_W-1:0];
      end

      // p is the first edge at which por_go is seen high
      if (!pready) por_open_q <= 1'b0;
      else if (por_sync_q[1] && !por_prev_q) begin
        por_open_q <= 1'b1;
        por_age_q  <= 0;
      end else begin
        por_age_q <= older(por_age_q);
        if (sys_release) por_open_q <= 1'b0;
      end

      // g is the first acknowledge rise seen after the request rose
      if (sys_hold_req && !grant_q && a_rise) begin
        field_open_q  <= 1'b1;
        grant_age_q   <= 0;
        field_bound_q <= schedule_bound(
            table_q,
            sched_q[AST_STC_SCHED_FIELD_FIRST_LSB+:4],
            sched_q[AST_STC_SCHED_FIELD_LAST_LSB+:4],
            sched_q[AST_STC_SCHED_SHIFT_LSB+:5]
        );
      end else begin
        grant_age_q <= older(grant_age_q);
        if (!sys_hold_req) field_open_q <= 1'b0;
      end
    end
  end

  // z is at most p + POR_BOUND, and sys_release is high from z + 1.
  a_por_length_bound :
  assert property (por_open_q |-> por_age_q < POR_BOUND + 1);

  // z is at most g + bound, and sys_hold_req is low from z + 1.
  a_field_length_bound :
  assert property (field_open_q |-> grant_age_q < field_bound_q + 1);

  a_known :
  assert property (!$isunknown({eng_start, sys_release, sys_hold_req}));

endmodule
