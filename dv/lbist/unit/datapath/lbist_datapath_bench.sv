// ============================================================================
// lbist_datapath_bench.sv : ring, phase shifter, compactor and MISR of a row
// ============================================================================

module lbist_datapath_bench #(
    parameter int ROW = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam integer CONFIG = ROW;

  `include "ast_lbist_defs.vh"
  `include "ast_lbist_cfg.vh"

  localparam int CH = AST_LBIST_CH;
  localparam int E = AST_LBIST_E;
  localparam int K = AST_LBIST_K;
  localparam int RING_W = AST_LBIST_RING_W;
  localparam int MISR_W = AST_LBIST_MISR_W;
  localparam int TAP_W = AST_LBIST_TAP_W;
  localparam int TAPS = AST_LBIST_PS_TAPS;
  localparam int COL_W = AST_LBIST_MAX_K;
  localparam int MAX_CH = AST_LBIST_MAX_CH;
  localparam int MAX_E = AST_LBIST_MAX_E;
  localparam int MAX_K = AST_LBIST_MAX_K;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic rst_n = 1'b0;
  logic ch_in_valid = 1'b0;
  logic [E-1:0] ch_in = '0;
  logic [RING_W-1:0] seed = '0;
  logic seed_load = 1'b0;
  logic clear = 1'b0;
  logic step = 1'b0;
  logic inject = 1'b0;
  logic load = 1'b0;
  logic [CH-1:0] chain_so = '0;
  logic sample = 1'b0;
  logic sample_valid = 1'b0;
  logic [CH-1:0] mask = '0;
  logic misr_clear = 1'b0;
  logic misr_enable = 1'b0;
  logic [MISR_W-1:0] golden = '0;

  logic ch_word_valid;
  logic [RING_W-1:0] state;
  logic [RING_W-1:0] state_next;
  logic [CH-1:0] chain_si;
  logic [K-1:0] ch_out;
  logic ch_out_valid;
  logic [MISR_W-1:0] misr_state;
  logic misr_match;

  ast_lbist_prpg #(
      .E        (E),
      .RING_POLY(AST_LBIST_RING_POLY),
      .INJ      (AST_LBIST_INJ)
  ) u_prpg (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_in_valid  (ch_in_valid),
      .ch_in        (ch_in),
      .seed         (seed),
      .seed_load    (seed_load),
      .clear        (clear),
      .step         (step),
      .inject       (inject),
      .ch_word_valid(ch_word_valid),
      .state        (state),
      .state_next   (state_next)
  );

  ast_lbist_phase_shift #(
      .CH(CH),
      .PS(AST_LBIST_PS)
  ) u_phase_shift (
      .clk       (clk),
      .rst_n     (rst_n),
      .state_next(state_next),
      .load      (load),
      .chain_si  (chain_si)
  );

  ast_lbist_compactor #(
      .CH  (CH),
      .K   (K),
      .COLS(AST_LBIST_COLS)
  ) u_compactor (
      .clk         (clk),
      .rst_n       (rst_n),
      .chain_so    (chain_so),
      .sample      (sample),
      .sample_valid(sample_valid),
      .mask        (mask),
      .ch_out      (ch_out),
      .ch_out_valid(ch_out_valid)
  );

  ast_lbist_misr #(
      .K        (K),
      .MISR_POLY(AST_LBIST_MISR_POLY),
      .MISR_IN  (AST_LBIST_MISR_IN)
  ) u_misr (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (misr_clear),
      .enable  (misr_enable),
      .in_valid(ch_out_valid),
      .in_data (ch_out),
      .golden  (golden),
      .state   (misr_state),
      .match   (misr_match)
  );

  // ==========================================================================
  // Reference tables
  // ==========================================================================
  // Unpacked from the row's packed constants, one entry per chain, channel
  // and output.
  int inj_tap[MAX_E];
  int ps_tap[MAX_CH][TAPS];
  logic [MAX_K-1:0] column[MAX_CH];
  logic [MISR_W-1:0] misr_in[MAX_K];

  initial begin
    for (int e = 0; e < MAX_E; e++) inj_tap[e] = int'(AST_LBIST_INJ[e*TAP_W+:TAP_W]);
    for (int c = 0; c < MAX_CH; c++) begin
      for (int t = 0; t < TAPS; t++) ps_tap[c][t] = int'(AST_LBIST_PS[(c*TAPS+t)*TAP_W+:TAP_W]);
      column[c] = AST_LBIST_COLS[c*COL_W+:COL_W];
    end
    for (int k = 0; k < MAX_K; k++) misr_in[k] = AST_LBIST_MISR_IN[k*MISR_W+:MISR_W];
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Written bit by bit from the equations of the Data path section of the
  // interface specification.
  function automatic logic [31:0] step_internal_xor(input logic [31:0] s, input logic [31:0] poly);
    logic [31:0] n;
    n[0] = s[31];
    for (int i = 1; i < 32; i++) n[i] = s[i-1] ^ (poly[i] & s[31]);
    return n;
  endfunction

  logic ref_word_valid;
  logic [MAX_E-1:0] ref_word;
  logic [RING_W-1:0] ref_ring;
  logic [MAX_CH-1:0] ref_chain_si;
  logic [MAX_CH-1:0] ref_unload;
  logic ref_unload_valid;
  logic [MAX_K-1:0] ref_out;
  logic ref_out_valid;
  logic [MISR_W-1:0] ref_misr;

  function automatic logic [RING_W-1:0] ref_ring_next(input logic inject_word);
    logic [RING_W-1:0] n;
    n = step_internal_xor(ref_ring, AST_LBIST_RING_POLY);
    if (inject_word) begin
      for (int e = 0; e < E; e++) n[inj_tap[e]] ^= ref_word[e];
    end
    return n;
  endfunction

  task automatic ref_reset();
    ref_word_valid   = 1'b0;
    ref_word         = '0;
    ref_ring         = '0;
    ref_chain_si     = '0;
    ref_unload       = '0;
    ref_unload_valid = 1'b0;
    ref_out          = '0;
    ref_out_valid    = 1'b0;
    ref_misr         = '0;
  endtask

  // one rising edge, every register from its value before the edge
  task automatic ref_edge();
    logic [RING_W-1:0] ring_next;
    logic [MAX_CH-1:0] shifter;
    logic [ MAX_K-1:0] compacted;
    logic [MISR_W-1:0] misr_vector;
    logic [MAX_CH-1:0] so_wide;

    ring_next = ref_ring_next(inject);
    shifter   = '0;
    for (int c = 0; c < CH; c++) begin
      for (int t = 0; t < TAPS; t++) shifter[c] ^= ring_next[ps_tap[c][t]];
    end

    compacted = '0;
    for (int c = 0; c < CH; c++) begin
      if (!mask[c]) begin
        for (int k = 0; k < K; k++) begin
          if (column[c][k]) compacted[k] ^= ref_unload[c];
        end
      end
    end

    misr_vector = '0;
    for (int k = 0; k < K; k++) begin
      if (ref_out[k]) misr_vector ^= misr_in[k];
    end

    // MISR
    if (misr_clear) ref_misr = '0;
    else if (misr_enable && ref_out_valid)
      ref_misr = step_internal_xor(ref_misr, AST_LBIST_MISR_POLY) ^ misr_vector;

    // compactor output register
    if (ref_unload_valid) ref_out = compacted;
    ref_out_valid = ref_unload_valid;

    // chain output register
    so_wide = '0;
    so_wide[CH-1:0] = chain_so;
    ref_unload_valid = sample && sample_valid;
    if (sample) ref_unload = so_wide;

    // chain input register
    if (load) ref_chain_si = shifter;

    // ring generator
    if (seed_load) ref_ring = seed;
    else if (clear) ref_ring = '0;
    else if (step) ref_ring = ring_next;

    // channel input register
    ref_word_valid = ch_in_valid;
    ref_word = '0;
    ref_word[E-1:0] = ch_in;
  endtask

  // ==========================================================================
  // Compare
  // ==========================================================================
  task automatic expect_bits(input string what, input logic [127:0] seen, input logic [127:0] want);
    checks++;
    if (seen !== want) begin
      errors++;
      if (errors <= 20)
        $error("row %0d %s: seen %h, expected %h at %0t", ROW, what, seen, want, $time);
    end
  endtask

  task automatic compare_registers();
    expect_bits("ch_word_valid", 128'(ch_word_valid), 128'(ref_word_valid));
    expect_bits("ring state", 128'(state), 128'(ref_ring));
    expect_bits("chain_si", 128'(chain_si), 128'(ref_chain_si[CH-1:0]));
    expect_bits("ch_out", 128'(ch_out), 128'(ref_out[K-1:0]));
    expect_bits("ch_out_valid", 128'(ch_out_valid), 128'(ref_out_valid));
    expect_bits("MISR state", 128'(misr_state), 128'(ref_misr));
    expect_bits("MISR match", 128'(misr_match), 128'(ref_misr == golden));
  endtask

  // state_next follows this cycle's inject, so it is compared once the
  // inputs of the cycle are driven
  task automatic compare_next();
    expect_bits("state_next", 128'(state_next), 128'(ref_ring_next(inject)));
  endtask

  always @(posedge clk) begin
    if (rst_n) ref_edge();
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Segments of random density. The chain mask and the MISR clear change
  // only between segments, with the unload pipeline empty, as the settings
  // and the run start do in the block.
  int step_pct;
  int load_pct;
  int sample_pct;
  int valid_pct;
  int word_pct;
  int seed_pct;
  int clear_pct;
  int reset_count;
  int match_count;

  function automatic logic chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [CH-1:0] random_chains(input int pct);
    logic [CH-1:0] bits;
    for (int c = 0; c < CH; c++) bits[c] = chance(pct);
    return bits;
  endfunction

  task automatic drive_idle();
    seed_load    = 1'b0;
    clear        = 1'b0;
    step         = 1'b0;
    load         = 1'b0;
    sample       = 1'b0;
    sample_valid = 1'b0;
    misr_clear   = 1'b0;
  endtask

  task automatic drive_cycle();
    int action;
    ch_in_valid  = chance(word_pct);
    ch_in        = E'($urandom());

    // seed, clear and step never coincide, as in the controller's schedule
    action       = $urandom_range(99);
    seed_load    = (action < seed_pct);
    clear        = !seed_load && (action < seed_pct + clear_pct);
    step         = !seed_load && !clear && chance(step_pct);
    load         = step ? chance(load_pct) : chance(load_pct / 4);

    sample       = chance(sample_pct);
    sample_valid = chance(valid_pct);
    chain_so     = CH'({$urandom(), $urandom(), $urandom(), $urandom()});
    if (chance(5)) seed = $urandom();

    // a golden equal to the model's MISR state raises match until the MISR moves
    golden = chance(10) ? ref_misr : $urandom();
  endtask

  task automatic new_segment();
    step_pct    = $urandom_range(100, 10);
    load_pct    = $urandom_range(100, 50);
    sample_pct  = $urandom_range(100, 20);
    valid_pct   = $urandom_range(100, 50);
    word_pct    = $urandom_range(100, 30);
    seed_pct    = $urandom_range(3);
    clear_pct   = $urandom_range(3);
    inject      = chance(50);
    misr_enable = chance(85);
  endtask

  task automatic settle_between_segments();
    drive_idle();
    repeat (3) begin
      @(negedge clk);
      compare_registers();
      compare_next();
    end
    case ($urandom_range(
        3
    ))
      0: mask = '0;
      1: mask = random_chains(10);
      2: mask = random_chains(50);
      default: mask = ~random_chains(5);
    endcase
    misr_clear = chance(50);
    @(negedge clk);
    compare_registers();
    misr_clear = 1'b0;
  endtask

  // asynchronous reset in the middle of a cycle, checked before the next edge
  task automatic reset_pulse();
    #($urandom_range(8, 2));
    rst_n = 1'b0;
    #1;
    ref_reset();
    compare_registers();
    reset_count++;
    repeat (2) @(negedge clk);
    compare_registers();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Checks on the pins
  // ==========================================================================
  default clocking cb @(posedge clk);
  endclocking

  // ch_out changes only with a valid word
  a_out_holds :
  assert property (disable iff (!rst_n) $changed(ch_out) |-> ch_out_valid)
  else $error("row %0d: ch_out changed without ch_out_valid", ROW);

  // a valid word follows a valid sample two edges earlier
  a_out_valid_source :
  assert property (disable iff (!rst_n) sample && sample_valid |=> ##1 ch_out_valid)
  else $error("row %0d: valid sample gave no valid word", ROW);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int cycle;
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    reset_count = 0;
    match_count = 0;
    ref_reset();

    // the tables must follow the specification's own rules
    for (int e = 0; e < E; e++) begin
      checks++;
      if (inj_tap[e] != (e * 32) / E) begin
        errors++;
        $error("row %0d: INJ of channel %0d is %0d, not floor(e * 32 / E)", ROW, e, inj_tap[e]);
      end
    end

    repeat (3) @(negedge clk);
    compare_registers();
    rst_n = 1'b1;
    new_segment();

    cycle = 0;
    while (cycle < CYCLES) begin
      int length;
      length = $urandom_range(400, 40);
      for (int i = 0; i < length; i++) begin
        @(negedge clk);
        compare_registers();
        if (misr_match) match_count++;
        drive_cycle();
        #1;
        compare_next();
      end
      cycle += length;
      if (chance(20)) reset_pulse();
      settle_between_segments();
      new_segment();
    end

    if (reset_count == 0) begin
      @(negedge clk);
      reset_pulse();
    end
    if (match_count == 0) begin
      errors++;
      $error("row %0d: MISR match never rose, so it was not checked high", ROW);
    end
    $display("row %0d: %0d checks, %0d errors, %0d resets, %0d matches", ROW, checks, errors,
             reset_count, match_count);
    done = 1'b1;
  end

endmodule
