// ============================================================================
// fv_stc_outcome.sv : formal harness, one outcome per run and no stale done
// ============================================================================

module fv_stc_outcome #(
    parameter integer CONFIG = 1
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       psel,
    input wire                       penable,
    input wire                       pwrite,
    input wire [                7:0] paddr,
    input wire [               31:0] pwdata,
    input wire [                3:0] pstrb,
    input wire [                2:0] pprot,
    input wire                       por_go,
    input wire [               15:0] eng_done,
    input wire [               15:0] eng_pass,
    input wire                       sys_hold_ack
);

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"
  `include "fv_stc_env.svh"

  // ==========================================================================
  // Reference engine port
  // ==========================================================================
  // Each port is followed by the outcome rules of the engine port section,
  // with D and P taken from two flops of its own that leave reset with the
  // block. The port's go, sel and expire inputs are read through the
  // engine port instance names that the top fixes.
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] WINDOW = 2'd1;
  localparam [1:0] ACCEPTED = 2'd2;
  localparam [1:0] SAMPLE = 2'd3;

  for (genvar j = 0; j < NE; j++) begin : g_port
    wire       go = u_stc.g_engine[j].u_engine.go;
    wire       sel = u_stc.g_engine[j].u_engine.sel;
    wire       expire = u_stc.g_engine[j].u_engine.expire;
    wire       running = u_stc.g_engine[j].u_engine.running;
    wire [2:0] outcome = u_stc.g_engine[j].u_engine.outcome;
    wire       started_now = go && sel;

    reg  [1:0] done_sync_q;
    reg  [1:0] pass_sync_q;
    reg        done_prev_q;
    reg  [1:0] phase_q;
    reg  [7:0] window_q;
    reg        seen_q;
    reg        hung_q;
    reg  [2:0] outcome_q;
    reg        fresh_q;
    reg        decided_q;
    reg        started_q;
    reg        running_q;
    reg  [2:0] outcome_prev_q;

    wire       d_now = done_sync_q[1];
    wire       p_now = pass_sync_q[1];
    wire       d_rise = d_now && !done_prev_q;

    reg  [1:0] phase_next;
    reg  [7:0] window_next;
    reg        hung_next;
    reg  [2:0] outcome_next;
    reg        fresh_next;
    reg        decided;

    always @(*) begin
      phase_next   = phase_q;
      window_next  = (window_q == 8'hFF) ? window_q : window_q + 8'd1;
      hung_next    = hung_q && !d_rise;
      outcome_next = outcome_q;
      fresh_next   = fresh_q;
      decided      = 1'b0;

      if (started_now) begin
        window_next = 8'd0;
        fresh_next  = 1'b0;
        if (hung_q) begin
          outcome_next = AST_STC_OUT_HUNG;
          decided      = 1'b1;
        end else if (!d_now && seen_q) begin
          outcome_next = AST_STC_OUT_BUSY;
          decided      = 1'b1;
        end else if (!d_now) begin
          phase_next = ACCEPTED;
        end else begin
          phase_next = WINDOW;
        end
      end else if (phase_q != IDLE && expire) begin
        phase_next   = IDLE;
        outcome_next = AST_STC_OUT_TIMEOUT;
        decided      = 1'b1;
        if (!d_now) hung_next = 1'b1;
      end else if (phase_q == WINDOW) begin
        if (window_next == ACCEPT) begin
          if (!d_now) begin
            phase_next = ACCEPTED;
          end else begin
            phase_next   = IDLE;
            outcome_next = AST_STC_OUT_REFUSED;
            decided      = 1'b1;
          end
        end
      end else if (phase_q == ACCEPTED) begin
        if (d_now) begin
          phase_next = SAMPLE;
          fresh_next = 1'b1;
        end
      end else if (phase_q == SAMPLE) begin
        phase_next   = IDLE;
        outcome_next = p_now ? AST_STC_OUT_PASS : AST_STC_OUT_FAIL;
        decided      = 1'b1;
      end
    end

    always @(posedge clk or negedge pready) begin
      if (!pready) begin
        done_sync_q    <= 2'b00;
        pass_sync_q    <= 2'b00;
        done_prev_q    <= 1'b0;
        phase_q        <= IDLE;
        window_q       <= 8'd0;
        seen_q         <= 1'b0;
        hung_q         <= 1'b0;
        outcome_q      <= AST_STC_OUT_NONE;
        fresh_q        <= 1'b0;
        decided_q      <= 1'b0;
        started_q      <= 1'b0;
        running_q      <= 1'b0;
        outcome_prev_q <= AST_STC_OUT_NONE;
      end else begin
        done_sync_q    <= {done_sync_q[0], eng_done[j]};
        pass_sync_q    <= {pass_sync_q[0], eng_pass[j]};
        done_prev_q    <= d_now;
        phase_q        <= phase_next;
        window_q       <= window_next;
        seen_q         <= seen_q || d_now;
        hung_q         <= hung_next;
        outcome_q      <= outcome_next;
        fresh_q        <= fresh_next;
        decided_q      <= decided;
        started_q      <= started_now;
        running_q      <= running;
        outcome_prev_q <= outcome;
      end
    end

    // ========================================================================
    // Properties
    // ========================================================================
    always @(posedge clk) begin
      if (live) begin
        // one outcome per started run
        assert (running == (phase_q != IDLE));
        assert (eng_start[j] == running);
        assert (outcome == outcome_q);
        if (started_now) assert (!running);
        if (running && !running_q) assert (started_q);
        if (!running && running_q) assert (decided_q);
        if (outcome != outcome_prev_q) assert (decided_q);

        // no PASS or FAIL without a done seen high after acceptance
        if (!running && running_q && (outcome == AST_STC_OUT_PASS || outcome == AST_STC_OUT_FAIL))
          assert (fresh_q);
      end
    end

    // ========================================================================
    // Cover
    // ========================================================================
    always @(posedge clk) begin
      if (live) begin
        cover (decided_q && outcome == AST_STC_OUT_PASS);
        cover (decided_q && outcome == AST_STC_OUT_FAIL);
        cover (decided_q && outcome == AST_STC_OUT_BUSY);
        cover (decided_q && outcome == AST_STC_OUT_REFUSED);
        cover (decided_q && outcome == AST_STC_OUT_TIMEOUT);
        cover (decided_q && outcome == AST_STC_OUT_HUNG);
      end
    end
  end

endmodule
