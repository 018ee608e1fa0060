// ============================================================================
// ast_stc_engine.v : engine start, accept window and outcome
// ============================================================================

module ast_stc_engine (
    clk,
    rst_n,
    eng_done,
    eng_pass,
    go,
    sel,
    expire,
    eng_start,
    running,
    outcome,
    hung,
    seen,
    done_seen
);

  `include "ast_stc_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  parameter integer ACCEPT = 16;

  localparam integer WINDOW_W = AST_STC_ACCEPT_W;
  localparam integer OUTCOME_W = AST_STC_OUTCOME_W;

  localparam [31:0] WINDOW_LOAD_WORD = ACCEPT - 1;
  localparam [WINDOW_W-1:0] WINDOW_LOAD = WINDOW_LOAD_WORD[WINDOW_W-1:0];
  localparam [WINDOW_W-1:0] WINDOW_ONE = 1;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_WINDOW = 2'd1;
  localparam [1:0] PHASE_RUN = 2'd2;
  localparam [1:0] PHASE_PASS = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // engine pins
  input wire eng_done;
  input wire eng_pass;
  output reg eng_start;

  // step control
  input wire go;
  input wire sel;
  input wire expire;

  // state
  output wire running;
  output reg [OUTCOME_W-1:0] outcome;
  output reg hung;
  output reg seen;
  output wire done_seen;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  wire done_sync;
  wire pass_sync;

  ast_sync #(
      .WIDTH(1)
  ) u_done_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (eng_done),
      .q    (done_sync)
  );

  ast_sync #(
      .WIDTH(1)
  ) u_pass_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (eng_pass),
      .q    (pass_sync)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  reg [1:0] phase_q;
  reg [WINDOW_W-1:0] window_q;
  reg done_last_q;

  reg [1:0] phase_d;
  reg [WINDOW_W-1:0] window_d;
  reg [OUTCOME_W-1:0] outcome_d;
  reg hung_d;

  wire done_rise;

  assign done_rise = done_sync && !done_last_q;

  // ==========================================================================
  // Outcome rules
  // ==========================================================================
  always @* begin
    phase_d   = phase_q;
    window_d  = window_q;
    outcome_d = outcome;
    hung_d    = hung && !done_rise;

    case (phase_q)
      // start edge
      // go arrives late in the cycle (an ABORT at the start edge holds it
      // low) and reaches every port, so the window count loads while idle
      // and go selects only the phase and the outcome.
      PHASE_IDLE: begin
        window_d = WINDOW_LOAD;
        if (go && sel) begin
          if (hung) begin
            outcome_d = AST_STC_OUT_HUNG;
          end else if (!done_sync && seen) begin
            outcome_d = AST_STC_OUT_BUSY;
          end else if (!done_sync) begin
            phase_d = PHASE_RUN;
          end else begin
            phase_d = PHASE_WINDOW;
          end
        end
      end

      // done still high at the window end is a refusal
      PHASE_WINDOW: begin
        window_d = window_q - WINDOW_ONE;
        if (window_q == {WINDOW_W{1'b0}}) begin
          if (done_sync) begin
            phase_d   = PHASE_IDLE;
            outcome_d = AST_STC_OUT_REFUSED;
          end else begin
            phase_d = PHASE_RUN;
          end
        end
      end

      PHASE_RUN: begin
        if (done_sync) phase_d = PHASE_PASS;
      end

      // pass is taken one cycle after done, so both synchronizers have settled
      default: begin
        phase_d   = PHASE_IDLE;
        outcome_d = pass_sync ? AST_STC_OUT_PASS : AST_STC_OUT_FAIL;
      end
    endcase

    // watchdog
    // The expiry ends any run still open, the pass edge and the window end
    // included. A done low at that edge leaves the engine running unseen.
    if (expire && (phase_q != PHASE_IDLE)) begin
      phase_d   = PHASE_IDLE;
      outcome_d = AST_STC_OUT_TIMEOUT;
      if (!done_sync) hung_d = 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= PHASE_IDLE;
      window_q    <= {WINDOW_W{1'b0}};
      done_last_q <= 1'b0;
      eng_start   <= 1'b0;
      outcome     <= AST_STC_OUT_NONE;
      hung        <= 1'b0;
      seen        <= 1'b0;
    end else begin
      phase_q     <= phase_d;
      window_q    <= window_d;
      done_last_q <= done_sync;
      eng_start   <= (phase_d != PHASE_IDLE);
      outcome     <= outcome_d;
      hung        <= hung_d;
      seen        <= seen || done_sync;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign running   = eng_start;
  assign done_seen = done_sync;

endmodule
