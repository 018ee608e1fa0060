// ============================================================================
// ast_stc_timer.v : step watchdog, period timer and hold wait
// ============================================================================

module ast_stc_timer (
    clk,
    rst_n,
    shift,
    wd_start,
    wd_timeout,
    wd_expire,
    period,
    periodic,
    periodic_set,
    timer_req,
    hold_start,
    hold_wait,
    hold_expire
);

  `include "ast_stc_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // Reset PERIOD and PERIODIC of the row. A row whose PERIODIC resets to 1
  // runs its timer from reset.
  parameter [AST_STC_PERIOD_W-1:0] RST_PERIOD = 32'd1000;
  parameter RST_PERIODIC = 1'b0;

  localparam integer PRESCALE_W = AST_STC_MAX_SHIFT;
  localparam integer TIMEOUT_W = AST_STC_TIMEOUT_W;
  localparam integer SHIFT_W = AST_STC_SHIFT_W;
  localparam integer PERIOD_W = AST_STC_PERIOD_W;
  localparam integer HOLD_W = AST_STC_HOLD_W;

  localparam [PRESCALE_W-1:0] PRESCALE_ONE = 1;
  localparam [PRESCALE_W-1:0] PRESCALE_TWO = 2;
  localparam [TIMEOUT_W-1:0] TICK_ONE = 1;
  localparam [TIMEOUT_W-1:0] TICK_TWO = 2;
  localparam [PERIOD_W-1:0] PERIOD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_ONE = 1;
  localparam [HOLD_W-1:0] HOLD_TWO = 2;
  localparam [31:0] SHIFT_MAX_WORD = AST_STC_MAX_SHIFT;
  localparam [SHIFT_W-1:0] SHIFT_MAX = SHIFT_MAX_WORD[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_ZERO = 0;
  localparam [SHIFT_W-1:0] SHIFT_ONE = 1;

  localparam [PERIOD_W-1:0] RST_PERIOD_LEFT = RST_PERIODIC ? RST_PERIOD - PERIOD_ONE : 0;
  localparam RST_TIMER_REQ = RST_PERIODIC && (RST_PERIOD == PERIOD_ONE);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // watchdog
  input wire [SHIFT_W-1:0] shift;
  input wire wd_start;
  input wire [TIMEOUT_W-1:0] wd_timeout;
  output reg wd_expire;

  // period timer
  input wire [PERIOD_W-1:0] period;
  input wire periodic;
  input wire periodic_set;
  output wire timer_req;

  // hold wait
  input wire hold_start;
  input wire [HOLD_W-1:0] hold_wait;
  output reg hold_expire;

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  // The counters hold the cycles elapsed since the start edge s. wd_start
  // arrives late from the APB decode (an ABORT at s holds it low), so it
  // sets one flop and the counters load at s + 1, two cycles in. Timeouts of
  // one and two cycles expire from those two edges directly. SHIFT and
  // TIMEOUT do not change from s to s + 1.
  reg [PRESCALE_W-1:0] prescale_q;
  reg [PRESCALE_W-1:0] mask_q;
  reg [TIMEOUT_W-1:0] ticks_q;
  reg [TIMEOUT_W-1:0] tick_last_q;
  reg wd_load_q;
  reg wd_on_q;

  reg [PRESCALE_W-1:0] start_mask;
  wire [SHIFT_W-1:0] shift_used;
  wire shift_zero;
  wire shift_one;
  wire timeout_one;
  wire timeout_two;
  wire prescale_full;
  wire wd_last;

  integer bit_index;

  assign shift_used = (shift > SHIFT_MAX) ? SHIFT_MAX : shift;
  assign shift_zero = (shift_used == SHIFT_ZERO);
  assign shift_one  = (shift_used == SHIFT_ONE);

  // 2^SHIFT - 1
  always @* begin
    for (bit_index = 0; bit_index < PRESCALE_W; bit_index = bit_index + 1) begin
      start_mask[bit_index] = (bit_index < shift_used);
    end
  end

  // TIMEOUT x 2^SHIFT of one and of two cycles
  assign timeout_one = shift_zero && (wd_timeout == TICK_ONE);
  assign timeout_two = (shift_zero && (wd_timeout == TICK_TWO)) ||
      (shift_one && (wd_timeout == TICK_ONE));

  assign prescale_full = &(prescale_q | ~mask_q);
  assign wd_last = wd_on_q && prescale_full && (ticks_q == tick_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q  <= {PRESCALE_W{1'b0}};
      mask_q      <= {PRESCALE_W{1'b0}};
      ticks_q     <= {TIMEOUT_W{1'b0}};
      tick_last_q <= {TIMEOUT_W{1'b0}};
      wd_load_q   <= 1'b0;
      wd_on_q     <= 1'b0;
      wd_expire   <= 1'b0;
    end else begin
      wd_load_q <= wd_start;

      // counters, free of wd_start
      if (wd_load_q) begin
        prescale_q  <= (shift_zero || shift_one) ? {PRESCALE_W{1'b0}} : PRESCALE_TWO;
        mask_q      <= start_mask;
        ticks_q     <= shift_zero ? TICK_TWO : (shift_one ? TICK_ONE : {TIMEOUT_W{1'b0}});
        tick_last_q <= wd_timeout - TICK_ONE;
      end else if (wd_on_q) begin
        if (prescale_full) begin
          prescale_q <= {PRESCALE_W{1'b0}};
          ticks_q    <= ticks_q + TICK_ONE;
        end else begin
          prescale_q <= prescale_q + PRESCALE_ONE;
        end
      end

      if (wd_start) begin
        wd_on_q   <= 1'b0;
        wd_expire <= timeout_one;
      end else if (wd_load_q) begin
        wd_on_q   <= !timeout_one && !timeout_two;
        wd_expire <= timeout_two;
      end else begin
        wd_on_q   <= wd_on_q && !wd_last;
        wd_expire <= wd_last;
      end
    end
  end

  // ==========================================================================
  // Period timer
  // ==========================================================================
  // period_left_q counts down to the next request edge, at which it is 0 and
  // the request flop is high. A PERIOD of 0 wraps to 2^32 cycles.
  reg [PERIOD_W-1:0] period_left_q;
  reg timer_req_q;

  wire period_reload;

  assign period_reload = periodic_set || (periodic && timer_req_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_left_q <= RST_PERIOD_LEFT;
      timer_req_q   <= RST_TIMER_REQ;
    end else if (period_reload) begin
      period_left_q <= period - PERIOD_ONE;
      timer_req_q   <= (period == PERIOD_ONE);
    end else if (periodic) begin
      period_left_q <= period_left_q - PERIOD_ONE;
      timer_req_q   <= (period_left_q == PERIOD_ONE);
    end else begin
      timer_req_q <= 1'b0;
    end
  end

  // The gate stops requests from the edge of a write that clears PERIODIC,
  // one edge before the flop would.
  assign timer_req = timer_req_q && periodic;

  // ==========================================================================
  // Hold wait
  // ==========================================================================
  // hold_start arrives late from the APB decode, so it sets one flop and
  // the count loads at the next edge, two cycles in. HOLD_WAIT cannot change
  // there, because the request has set BUSY.
  reg [HOLD_W-1:0] hold_left_q;
  reg hold_load_q;
  reg hold_on_q;

  wire hold_last;
  wire hold_short;

  assign hold_last  = hold_on_q && (hold_left_q == HOLD_ONE);
  assign hold_short = (hold_wait == HOLD_ONE) || (hold_wait == HOLD_TWO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left_q <= {HOLD_W{1'b0}};
      hold_load_q <= 1'b0;
      hold_on_q   <= 1'b0;
      hold_expire <= 1'b0;
    end else begin
      hold_load_q <= hold_start;

      // the count ignores hold_start, whose flag stops it instead
      if (hold_load_q) hold_left_q <= hold_wait - HOLD_TWO;
      else if (hold_on_q) hold_left_q <= hold_left_q - HOLD_ONE;

      if (hold_start) begin
        hold_on_q   <= 1'b0;
        hold_expire <= (hold_wait == HOLD_ONE);
      end else if (hold_load_q) begin
        hold_on_q   <= !hold_short;
        hold_expire <= (hold_wait == HOLD_TWO);
      end else begin
        hold_on_q   <= hold_on_q && !hold_last;
        hold_expire <= hold_last;
      end
    end
  end

endmodule
