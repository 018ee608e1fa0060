// ============================================================================
// ast_lbist_ctrl.v : run phases, loads, captures and exit
// ============================================================================

module ast_lbist_ctrl (
    clk,
    rst_n,
    run_go,
    run_mode,
    abort_req,
    set_n,
    set_l,
    set_d,
    set_i,
    set_s,
    set_p,
    ch_word_valid,
    test_mode,
    scan_en,
    core_clk_en,
    prpg_seed,
    prpg_clear,
    prpg_step,
    chain_load,
    unload_sample,
    unload_valid,
    misr_clear,
    run_end,
    overrun,
    pattern
);

  `include "ast_lbist_defs.vh"

  // The settle count runs to 2S + 2 and then saturates.
  localparam integer SETTLE_W = AST_LBIST_S_W + 2;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_SETTLE = 2'd1;
  localparam [1:0] PHASE_LOAD = 2'd2;
  localparam [1:0] PHASE_CAPTURE = 2'd3;

  localparam [1:0] NEXT_FIRST_LOAD = 2'd0;
  localparam [1:0] NEXT_LOAD = 2'd1;
  localparam [1:0] NEXT_CAPTURE = 2'd2;
  localparam [1:0] NEXT_EXIT = 2'd3;

  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;
  localparam [SETTLE_W-1:0] SETTLE_MAX = {SETTLE_W{1'b1}};
  localparam [AST_LBIST_LOAD_W-1:0] LOAD_ONE = 1;
  localparam [AST_LBIST_L_W-1:0] SHIFT_ONE = 1;
  localparam [AST_LBIST_D_W-1:0] DIV_ONE = 1;
  localparam [AST_LBIST_D_W-1:0] DIV_TWO = 2;
  localparam [AST_LBIST_I_W-1:0] INIT_ONE = 1;
  localparam [AST_LBIST_P_W-1:0] CAPTURE_ONE = 1;

  input wire clk;
  input wire rst_n;

  // run requests and settings
  input wire run_go;
  input wire run_mode;
  input wire abort_req;
  input wire [AST_LBIST_N_W-1:0] set_n;
  input wire [AST_LBIST_L_W-1:0] set_l;
  input wire [AST_LBIST_D_W-1:0] set_d;
  input wire [AST_LBIST_I_W-1:0] set_i;
  input wire [AST_LBIST_S_W-1:0] set_s;
  input wire [AST_LBIST_P_W-1:0] set_p;
  input wire ch_word_valid;

  // core pins
  output reg test_mode;
  output reg scan_en;
  output reg core_clk_en;

  // data path controls
  output wire prpg_seed;
  output wire prpg_clear;
  output wire prpg_step;
  output wire chain_load;
  output reg unload_sample;
  output reg unload_valid;
  output wire misr_clear;
  output wire run_end;
  output wire overrun;
  output wire [AST_LBIST_LOAD_W-1:0] pattern;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [1:0] phase_q;
  reg [1:0] next_q;
  reg mode_q;
  reg aborted_q;
  reg pulse_seen_q;

  // settle timing, counted from the last enable edge
  reg [SETTLE_W-1:0] settle_q;
  reg settle_late_q;
  reg toggle_due_q;
  reg fall_due_q;
  reg end_due_q;

  // load
  reg shift_due_q;
  reg [AST_LBIST_D_W-1:0] div_q;
  reg [AST_LBIST_L_W-1:0] shift_left_q;
  reg shift_last_q;
  reg [AST_LBIST_I_W-1:0] init_left_q;
  reg init_on_q;
  reg ring_clear_q;

  // capture sequence
  reg [AST_LBIST_P_W-1:0] capture_left_q;
  reg capture_last_q;

  // pattern count
  reg [AST_LBIST_LOAD_W-1:0] pattern_q;
  reg first_load_q;
  reg final_load_q;
  reg pattern_at_n_q;

  reg [1:0] phase_d;
  reg [1:0] next_d;
  reg mode_d;
  reg aborted_d;
  reg pulse_seen_d;
  reg [SETTLE_W-1:0] settle_d;
  reg settle_late_d;
  reg toggle_due_d;
  reg fall_due_d;
  reg end_due_d;
  reg shift_due_d;
  reg [AST_LBIST_D_W-1:0] div_d;
  reg [AST_LBIST_L_W-1:0] shift_left_d;
  reg shift_last_d;
  reg [AST_LBIST_I_W-1:0] init_left_d;
  reg init_on_d;
  reg [AST_LBIST_P_W-1:0] capture_left_d;
  reg capture_last_d;
  reg [AST_LBIST_LOAD_W-1:0] pattern_d;
  reg first_load_d;
  reg final_load_d;
  reg test_mode_d;
  reg scan_en_d;

  // ==========================================================================
  // Settle targets
  // ==========================================================================
  // The counter is 0 at a run's last enable edge and 1 at its pulse edge,
  // and starts at 1 at edge a + 2. scan_en changes at S + 1, the next group's
  // first enable edge is 2S, test_mode falls at 2S + 1 and the done edge is
  // 2S + 2. Each flag is set one edge ahead, so the compares are one lower.
  wire [SETTLE_W-1:0] settle_s;
  wire [SETTLE_W-1:0] settle_open;
  wire [SETTLE_W-1:0] settle_fall;
  wire [SETTLE_W-1:0] settle_end;
  wire [SETTLE_W-1:0] settle_exit;
  wire [SETTLE_W-1:0] settle_next;

  assign settle_s    = {2'b00, set_s};
  assign settle_fall = {1'b0, set_s, 1'b0};
  assign settle_open = settle_fall - SETTLE_ONE;
  assign settle_end  = {1'b0, set_s, 1'b1};
  assign settle_exit = settle_s + SETTLE_ONE;
  assign settle_next = (settle_q == SETTLE_MAX) ? SETTLE_MAX : settle_q + SETTLE_ONE;

  // ==========================================================================
  // Events of this cycle's edge
  // ==========================================================================
  wire run_on;
  wire final_exit;
  wire abort_hit;
  wire word_accept;
  wire shift_fire;
  wire capture_fire;
  wire capture_begun;
  wire load_next;

  assign run_on = run_go || (phase_q != PHASE_IDLE);
  assign final_exit = (phase_q == PHASE_SETTLE) && (next_q == NEXT_EXIT);

  // An ABORT during the exit of a run, or after an earlier one, changes no
  // timing. aborted_q still holds the last run's flag in the run_go cycle.
  assign abort_hit = abort_req && run_on && (run_go || !aborted_q) && !final_exit;

  assign word_accept = mode_q && (phase_q == PHASE_LOAD) && ch_word_valid && !abort_hit;
  assign shift_fire = (shift_due_q && !abort_hit) || (word_accept && !init_on_q);
  assign capture_fire = (phase_q == PHASE_CAPTURE);
  assign capture_begun = capture_fire || ((phase_q == PHASE_SETTLE) && (next_q == NEXT_CAPTURE));

  // With S = 1 the scan_en rise shares its edge with the first shift enable
  // and the phase has already moved on, so the toggle looks at next_q alone.
  assign load_next = (next_q == NEXT_FIRST_LOAD) || (next_q == NEXT_LOAD);

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @* begin
    phase_d        = phase_q;
    next_d         = next_q;
    mode_d         = mode_q;
    aborted_d      = aborted_q;
    pulse_seen_d   = pulse_seen_q || shift_fire || capture_fire;
    settle_d       = settle_next;
    shift_due_d    = 1'b0;
    div_d          = div_q;
    shift_left_d   = shift_left_q;
    shift_last_d   = shift_last_q;
    init_left_d    = init_left_q;
    init_on_d      = init_on_q;
    capture_left_d = capture_left_q;
    capture_last_d = capture_last_q;
    pattern_d      = pattern_q;
    first_load_d   = first_load_q;
    final_load_d   = final_load_q;
    test_mode_d    = test_mode;
    scan_en_d      = scan_en;

    // scan_en change and PATTERN step
    if (toggle_due_q) begin
      scan_en_d = load_next && !abort_hit;
      if ((next_q == NEXT_LOAD) && !abort_hit) begin
        pattern_d    = pattern_q + LOAD_ONE;
        first_load_d = 1'b0;
        final_load_d = pattern_at_n_q;
      end
    end

    if (fall_due_q) test_mode_d = 1'b0;

    if (run_go) begin
      phase_d      = PHASE_SETTLE;
      next_d       = NEXT_FIRST_LOAD;
      mode_d       = run_mode;
      aborted_d    = 1'b0;
      pulse_seen_d = 1'b0;
      settle_d     = SETTLE_ONE;
      pattern_d    = LOAD_ONE;
      first_load_d = 1'b1;
      final_load_d = (set_n == {AST_LBIST_N_W{1'b0}});
      test_mode_d  = 1'b1;
      scan_en_d    = 1'b0;
    end else begin
      case (phase_q)
        PHASE_LOAD: begin
          if (shift_fire) begin
            settle_d     = {SETTLE_W{1'b0}};
            shift_left_d = shift_left_q - SHIFT_ONE;
            shift_last_d = (shift_left_q == SHIFT_ONE);
            shift_due_d  = !mode_q && (set_d == DIV_ONE);
            div_d        = set_d - DIV_TWO;
          end else if (!mode_q) begin
            shift_due_d = (div_q == {AST_LBIST_D_W{1'b0}});
            div_d       = div_q - DIV_ONE;
          end

          if (word_accept && init_on_q) begin
            init_left_d = init_left_q - INIT_ONE;
            init_on_d   = (init_left_q != INIT_ONE);
          end

          if (shift_fire && shift_last_q) begin
            phase_d     = PHASE_SETTLE;
            next_d      = final_load_d ? NEXT_EXIT : NEXT_CAPTURE;
            shift_due_d = 1'b0;
          end
        end

        PHASE_CAPTURE: begin
          settle_d       = {SETTLE_W{1'b0}};
          capture_left_d = capture_left_q - CAPTURE_ONE;
          capture_last_d = (capture_left_q == CAPTURE_ONE);
          if (capture_last_q) begin
            phase_d = PHASE_SETTLE;
            next_d  = (aborted_q || abort_hit) ? NEXT_EXIT : NEXT_LOAD;
          end
        end

        default: ;
      endcase

      if (end_due_q) phase_d = PHASE_IDLE;
    end

    // ABORT
    // A begun capture sequence ends as scheduled and the exit follows it.
    // Otherwise scan_en falls at the later of this edge and S edges after
    // the last pulse. A run with no pulse yet counts this edge as its last
    // pulse edge, and scan_en makes no scheduled rise after the ABORT.
    if (abort_hit) begin
      aborted_d = 1'b1;
      if (!capture_begun) begin
        phase_d     = PHASE_SETTLE;
        next_d      = NEXT_EXIT;
        shift_due_d = 1'b0;
        if (run_go || !pulse_seen_q) begin
          settle_d = SETTLE_ONE;
        end else if (settle_late_q) begin
          settle_d  = settle_exit;
          scan_en_d = 1'b0;
        end
      end
    end

    // settle flags for the next edge
    settle_late_d = (settle_d >= settle_s);
    toggle_due_d  = (phase_d == PHASE_SETTLE) && (settle_d == settle_s);
    fall_due_d    = (phase_d == PHASE_SETTLE) && (next_d == NEXT_EXIT) && (settle_d == settle_fall);
    end_due_d     = (phase_d == PHASE_SETTLE) && (next_d == NEXT_EXIT) && (settle_d == settle_end);

    // next load or capture sequence
    if ((phase_d == PHASE_SETTLE) && (next_d != NEXT_EXIT) && (settle_d == settle_open)) begin
      if (next_d == NEXT_CAPTURE) begin
        phase_d        = PHASE_CAPTURE;
        capture_left_d = set_p - CAPTURE_ONE;
        capture_last_d = (set_p == CAPTURE_ONE);
      end else begin
        phase_d      = PHASE_LOAD;
        shift_due_d  = !mode_d;
        shift_left_d = set_l - SHIFT_ONE;
        shift_last_d = (set_l == SHIFT_ONE);
        init_left_d  = set_i;
        init_on_d    = (set_i != {AST_LBIST_I_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PHASE_IDLE;
      next_q         <= NEXT_FIRST_LOAD;
      mode_q         <= 1'b0;
      aborted_q      <= 1'b0;
      pulse_seen_q   <= 1'b0;
      settle_q       <= {SETTLE_W{1'b0}};
      settle_late_q  <= 1'b0;
      toggle_due_q   <= 1'b0;
      fall_due_q     <= 1'b0;
      end_due_q      <= 1'b0;
      shift_due_q    <= 1'b0;
      div_q          <= {AST_LBIST_D_W{1'b0}};
      shift_left_q   <= {AST_LBIST_L_W{1'b0}};
      shift_last_q   <= 1'b0;
      init_left_q    <= {AST_LBIST_I_W{1'b0}};
      init_on_q      <= 1'b0;
      ring_clear_q   <= 1'b0;
      capture_left_q <= {AST_LBIST_P_W{1'b0}};
      capture_last_q <= 1'b0;
      pattern_q      <= {AST_LBIST_LOAD_W{1'b0}};
      first_load_q   <= 1'b0;
      final_load_q   <= 1'b0;
      pattern_at_n_q <= 1'b0;
      test_mode      <= 1'b0;
      scan_en        <= 1'b0;
      core_clk_en    <= 1'b0;
      unload_sample  <= 1'b0;
      unload_valid   <= 1'b0;
    end else begin
      phase_q        <= phase_d;
      next_q         <= next_d;
      mode_q         <= mode_d;
      aborted_q      <= aborted_d;
      pulse_seen_q   <= pulse_seen_d;
      settle_q       <= settle_d;
      settle_late_q  <= settle_late_d;
      toggle_due_q   <= toggle_due_d;
      fall_due_q     <= fall_due_d;
      end_due_q      <= end_due_d;
      shift_due_q    <= shift_due_d;
      div_q          <= div_d;
      shift_left_q   <= shift_left_d;
      shift_last_q   <= shift_last_d;
      init_left_q    <= init_left_d;
      init_on_q      <= init_on_d;
      ring_clear_q   <= mode_q && shift_fire && shift_last_q;
      capture_left_q <= capture_left_d;
      capture_last_q <= capture_last_d;
      pattern_q      <= pattern_d;
      first_load_q   <= first_load_d;
      final_load_q   <= final_load_d;
      pattern_at_n_q <= (pattern_q == {1'b0, set_n});
      test_mode      <= test_mode_d;
      scan_en        <= scan_en_d;
      core_clk_en    <= shift_fire || capture_fire;
      unload_sample  <= shift_fire;
      unload_valid   <= shift_fire && !first_load_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign prpg_seed = run_go && (run_mode == AST_LBIST_MODE_SELFTEST[0]);
  assign prpg_clear = (run_go && (run_mode == AST_LBIST_MODE_COMPRESS[0])) || ring_clear_q;
  assign prpg_step = shift_fire || word_accept;
  assign chain_load = shift_fire;
  assign misr_clear = run_go;
  assign run_end = end_due_q;
  assign overrun = mode_q && (phase_q != PHASE_IDLE) && ch_word_valid && !word_accept;
  assign pattern = pattern_q;

endmodule
