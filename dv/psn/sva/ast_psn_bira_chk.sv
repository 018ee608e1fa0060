// ============================================================================
// ast_psn_bira_chk.sv : redundancy analyzer assertions
// ============================================================================

module ast_psn_bira_chk #(
    parameter int ROWS  = 1,
    parameter int COLS  = 1,
    parameter int ROW_W = 1,
    parameter int IO_W  = 1,
    parameter int WIDTH = 1,
    parameter int SUBS  = 1
) (
    clk,
    rst_n,
    clear,
    repair_word,
    event_valid_es,
    event_row_es,
    event_bits_es,
    event_valid_cs,
    event_row_cs,
    candidate_valid_cs,
    candidate_index_cs,
    candidate_many_cs,
    solution_ss,
    rows_used_ss,
    ios_used_ss,
    unrepairable_ss,
    sub_alive,
    sub_spares,
    sub_word,
    chosen
);

  localparam int ROW_FIELD_W = 1 + ROW_W;
  localparam int IO_FIELD_W = 1 + IO_W;
  localparam int IO_BASE = ROWS * ROW_FIELD_W;
  localparam int REP_W = ROWS * ROW_FIELD_W + COLS * IO_FIELD_W;
  localparam int SPARE_CNT_W = 3;
  localparam int SHADOW_DEPTH = 8;
  localparam int SHADOW_CNT_W = 4;
  localparam int CANDIDATES = 4;

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic [REP_W-1:0] repair_word;
  input logic event_valid_es;
  input logic [ROW_W-1:0] event_row_es;
  input logic [WIDTH-1:0] event_bits_es;
  input logic event_valid_cs;
  input logic [ROW_W-1:0] event_row_cs;
  input logic [CANDIDATES-1:0] candidate_valid_cs;
  input logic [CANDIDATES*IO_W-1:0] candidate_index_cs;
  input logic candidate_many_cs;
  input logic [REP_W-1:0] solution_ss;
  input logic [1:0] rows_used_ss;
  input logic [1:0] ios_used_ss;
  input logic unrepairable_ss;
  input logic [SUBS-1:0] sub_alive;
  input logic [SUBS*SPARE_CNT_W-1:0] sub_spares;
  input logic [SUBS*REP_W-1:0] sub_word;
  input logic [SUBS-1:0] chosen;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Repair word helpers
  // ==========================================================================
  function automatic bit word_covers(logic [REP_W-1:0] word, logic [ROW_W-1:0] row,
                                     logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] left;
    left = bits;
    for (int field = 0; field < ROWS; field++) begin
      if (word[field*ROW_FIELD_W] && word[field*ROW_FIELD_W+1+:ROW_W] == row) return 1'b1;
    end
    for (int field = 0; field < COLS; field++) begin
      for (int io = 0; io < WIDTH; io++) begin
        if (word[IO_BASE+field*IO_FIELD_W] && word[IO_BASE+field*IO_FIELD_W+1+:IO_W] == io)
          left[io] = 1'b0;
      end
    end
    return left == '0;
  endfunction

  function automatic int rows_in(logic [REP_W-1:0] word);
    int count = 0;
    for (int field = 0; field < ROWS; field++) count += word[field*ROW_FIELD_W];
    return count;
  endfunction

  function automatic int ios_in(logic [REP_W-1:0] word);
    int count = 0;
    for (int field = 0; field < COLS; field++) count += word[IO_BASE+field*IO_FIELD_W];
    return count;
  endfunction

  // the word with every disabled field zeroed
  function automatic logic [REP_W-1:0] enabled_part(logic [REP_W-1:0] word);
    logic [REP_W-1:0] kept = '0;
    for (int field = 0; field < ROWS; field++) begin
      if (word[field*ROW_FIELD_W])
        kept[field*ROW_FIELD_W+:ROW_FIELD_W] = word[field*ROW_FIELD_W+:ROW_FIELD_W];
    end
    for (int field = 0; field < COLS; field++) begin
      if (word[IO_BASE+field*IO_FIELD_W])
        kept[IO_BASE+field*IO_FIELD_W+:IO_FIELD_W] = word[IO_BASE+field*IO_FIELD_W+:IO_FIELD_W];
    end
    return kept;
  endfunction

  // ==========================================================================
  // Expected choice
  // ==========================================================================
  logic [ SUBS-1:0] expected_choice;
  logic [REP_W-1:0] expected_word;

  always_comb begin
    int best;
    int best_spares;
    int spares;
    best = -1;
    best_spares = 0;
    for (int sub = 0; sub < SUBS; sub++) begin
      spares = rows_in(sub_word[sub*REP_W+:REP_W]) + ios_in(sub_word[sub*REP_W+:REP_W]);
      if (sub_alive[sub] && (best < 0 || spares < best_spares)) begin
        best = sub;
        best_spares = spares;
      end
    end
    expected_choice = '0;
    expected_word   = '0;
    if (best >= 0) begin
      expected_choice[best] = 1'b1;
      expected_word = sub_word[best*REP_W+:REP_W];
    end
  end

  logic [SUBS*SPARE_CNT_W-1:0] spare_counts;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      spare_counts[sub*SPARE_CNT_W+:SPARE_CNT_W] =
          SPARE_CNT_W'(rows_in(sub_word[sub*REP_W+:REP_W]) + ios_in(sub_word[sub*REP_W+:REP_W]));
    end
  end

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // The event in analysis is kept here in full, and its candidates are found
  // again by a plain scan of the word.
  logic shadow_valid_cs;
  logic [ROW_W-1:0] shadow_row_cs;
  logic [WIDTH-1:0] shadow_bits_cs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_cs <= 1'b0;
      shadow_row_cs   <= '0;
      shadow_bits_cs  <= '0;
    end else begin
      shadow_valid_cs <= event_valid_es && !clear;
      shadow_row_cs   <= event_row_es;
      shadow_bits_cs  <= event_bits_es;
    end
  end

  logic [CANDIDATES-1:0] expected_valid;
  logic [CANDIDATES*IO_W-1:0] expected_index;
  logic expected_many;

  always_comb begin
    int found;
    found = 0;
    expected_valid = '0;
    expected_index = '0;
    for (int io = 0; io < WIDTH; io++) begin
      if (shadow_bits_cs[io]) begin
        if (found < CANDIDATES) begin
          expected_valid[found] = 1'b1;
          expected_index[found*IO_W+:IO_W] = IO_W'(io);
        end
        found++;
      end
    end
    expected_many = (found > CANDIDATES);
  end

  a_candidate_valid :
  assert property (event_valid_cs == shadow_valid_cs);

  a_candidate_lowest_bits :
  assert property (event_valid_cs |-> event_row_cs == shadow_row_cs &&
                   candidate_valid_cs == expected_valid &&
                   candidate_index_cs == expected_index && candidate_many_cs == expected_many);

  // ==========================================================================
  // Per sub-analyzer cover of the event in analysis
  // ==========================================================================
  logic [SUBS-1:0] sub_covers_event;
  logic [SUBS-1:0] sub_keeps_spares;
  logic [SUBS*REP_W-1:0] sub_word_past;
  logic [ROW_W-1:0] event_row_past;
  logic [WIDTH-1:0] event_bits_past;

  always_ff @(posedge clk) begin
    sub_word_past   <= sub_word;
    event_row_past  <= shadow_row_cs;
    event_bits_past <= shadow_bits_cs;
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      logic [REP_W-1:0] old_word;
      logic [REP_W-1:0] new_word;
      old_word = enabled_part(sub_word_past[sub*REP_W+:REP_W]);
      new_word = sub_word[sub*REP_W+:REP_W];
      sub_covers_event[sub] = word_covers(new_word, event_row_past, event_bits_past);
      sub_keeps_spares[sub] = (enabled_part(new_word) & old_word) == old_word;
    end
  end

  // ==========================================================================
  // Fail list since CLEAR
  // ==========================================================================
  // Up to SHADOW_DEPTH failing words are kept beside the analyzer, one copy
  // at the analysis stage and one at the status stage. Past that depth the
  // list check stops until the next CLEAR.
  logic [SHADOW_DEPTH*ROW_W-1:0] list_row_as;
  logic [SHADOW_DEPTH*WIDTH-1:0] list_bits_as;
  logic [SHADOW_CNT_W-1:0] list_count_as;
  logic list_over_as;
  logic [SHADOW_DEPTH*ROW_W-1:0] list_row_ss;
  logic [SHADOW_DEPTH*WIDTH-1:0] list_bits_ss;
  logic [SHADOW_CNT_W-1:0] list_count_ss;
  logic list_over_ss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_row_as   <= '0;
      list_bits_as  <= '0;
      list_count_as <= '0;
      list_over_as  <= 1'b0;
      list_row_ss   <= '0;
      list_bits_ss  <= '0;
      list_count_ss <= '0;
      list_over_ss  <= 1'b0;
    end else if (clear) begin
      list_count_as <= '0;
      list_over_as  <= 1'b0;
      list_count_ss <= '0;
      list_over_ss  <= 1'b0;
    end else begin
      if (shadow_valid_cs && shadow_bits_cs != '0) begin
        if (list_count_as == SHADOW_DEPTH) begin
          list_over_as <= 1'b1;
        end else begin
          list_row_as[list_count_as*ROW_W+:ROW_W] <= shadow_row_cs;
          list_bits_as[list_count_as*WIDTH+:WIDTH] <= shadow_bits_cs;
          list_count_as <= list_count_as + 1'b1;
        end
      end
      list_row_ss   <= list_row_as;
      list_bits_ss  <= list_bits_as;
      list_count_ss <= list_count_as;
      list_over_ss  <= list_over_as;
    end
  end

  logic list_covered;

  always_comb begin
    list_covered = 1'b1;
    for (int entry = 0; entry < SHADOW_DEPTH; entry++) begin
      if (entry < list_count_ss && !word_covers(
              solution_ss, list_row_ss[entry*ROW_W+:ROW_W], list_bits_ss[entry*WIDTH+:WIDTH]
          ))
        list_covered = 1'b0;
    end
  end

  // ==========================================================================
  // Solution and unrepairable flag
  // ==========================================================================
  a_unrepairable_all_failed :
  assert property (##1 unrepairable_ss == (!$past(clear) && $past(sub_alive) == '0));

  a_chosen_alive :
  assert property ((chosen & ~sub_alive) == '0);

  a_chosen_onehot :
  assert property (sub_alive != '0 |-> $onehot(chosen));

  a_spare_counts :
  assert property (sub_spares == spare_counts);

  a_chosen_fewest_lowest :
  assert property (chosen == expected_choice);

  a_solution_of_chosen :
  assert property (##1 !$past(
      clear
  ) && $past(
      sub_alive
  ) != '0 |-> solution_ss == $past(
      expected_word
  ));

  a_unrepairable_solution_zero :
  assert property (unrepairable_ss |-> solution_ss == '0 && rows_used_ss == 2'd0 &&
                   ios_used_ss == 2'd0);

  a_clear_loads_repair_word :
  assert property (clear |=> !unrepairable_ss && solution_ss == enabled_part($past(repair_word)));

  // ==========================================================================
  // Spares
  // ==========================================================================
  a_rows_within_spares :
  assert property (rows_used_ss <= ROWS && rows_used_ss == rows_in(solution_ss));

  a_ios_within_spares :
  assert property (ios_used_ss <= COLS && ios_used_ss == ios_in(solution_ss));

  a_solution_fields_clean :
  assert property (solution_ss == enabled_part(solution_ss));

  // ==========================================================================
  // Analysis
  // ==========================================================================
  // An event changes the state at one edge only, and a sub-analyzer keeps
  // every spare it holds until CLEAR.
  a_state_needs_event :
  assert property (!clear && !event_valid_cs |=> $stable(sub_word) && $stable(sub_alive));

  a_failed_stays :
  assert property (!clear |=> (sub_alive & ~$past(sub_alive)) == '0);

  a_spares_kept :
  assert property (!clear |=> (sub_keeps_spares | ~$past(sub_alive)) == '1);

  a_event_covered :
  assert property (event_valid_cs && !clear |=> (sub_covers_event | ~sub_alive) == '1);

  a_solution_covers_list :
  assert property (!unrepairable_ss && !list_over_ss |-> list_covered);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_unrepairable :
  cover property (unrepairable_ss);

  c_all_spares_used :
  cover property (!unrepairable_ss && rows_used_ss == ROWS && ios_used_ss == COLS);

  c_later_sub_chosen :
  cover property (!unrepairable_ss && chosen != '0 && chosen[0] == 1'b0);

  c_same_row_back_to_back :
  cover property (event_valid_cs && candidate_valid_cs != '0 ##1 event_valid_cs &&
                  candidate_valid_cs != '0 && event_row_cs == $past(
      event_row_cs
  ));

  c_many_failing_bits :
  cover property (event_valid_cs && candidate_many_cs);

endmodule

bind ast_psn_bira ast_psn_bira_chk #(
    .ROWS (ROWS),
    .COLS (COLS),
    .ROW_W(ROW_W),
    .IO_W (IO_W),
    .WIDTH(WIDTH),
    .SUBS (SUBS)
) u_bira_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .repair_word       (repair_word),
    .event_valid_es    (event_valid_es),
    .event_row_es      (event_row_es),
    .event_bits_es     (event_bits_es),
    .event_valid_cs    (event_valid_cs),
    .event_row_cs      (event_row_cs),
    .candidate_valid_cs(candidate_valid_cs),
    .candidate_index_cs(candidate_index_cs),
    .candidate_many_cs (candidate_many_cs),
    .solution_ss       (solution_ss),
    .rows_used_ss      (rows_used_ss),
    .ios_used_ss       (ios_used_ss),
    .unrepairable_ss   (unrepairable_ss),
    .sub_alive         (sub_alive),
    .sub_spares        (sub_spares),
    .sub_word          (sub_word),
    .chosen            (chosen)
);

// ============================================================================
// Sub-analyzer state
// ============================================================================

module ast_psn_bira_sub_chk #(
    parameter int ROWS  = 1,
    parameter int COLS  = 1,
    parameter int ROW_W = 1,
    parameter int IO_W  = 1
) (
    clk,
    rst_n,
    clear,
    pre_row_valid,
    pre_row_addr,
    pre_io_valid,
    pre_io_index,
    event_valid_cs,
    event_row_cs,
    candidate_valid_cs,
    candidate_index_cs,
    candidate_many_cs,
    failed_q,
    pos_q,
    row_valid_q,
    row_addr_q,
    io_valid_q,
    io_index_q
);

  localparam int SLOTS = 2;
  localparam int POS_W = 3;
  localparam int TOKENS = ROWS + COLS;
  localparam int CANDIDATES = 4;
  localparam int STATE_W = 1 + POS_W + SLOTS * (2 + ROW_W + IO_W);

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic [SLOTS-1:0] pre_row_valid;
  input logic [SLOTS*ROW_W-1:0] pre_row_addr;
  input logic [SLOTS-1:0] pre_io_valid;
  input logic [SLOTS*IO_W-1:0] pre_io_index;
  input logic event_valid_cs;
  input logic [ROW_W-1:0] event_row_cs;
  input logic [CANDIDATES-1:0] candidate_valid_cs;
  input logic [CANDIDATES*IO_W-1:0] candidate_index_cs;
  input logic candidate_many_cs;
  input logic failed_q;
  input logic [POS_W-1:0] pos_q;
  input logic [SLOTS-1:0] row_valid_q;
  input logic [SLOTS*ROW_W-1:0] row_addr_q;
  input logic [SLOTS-1:0] io_valid_q;
  input logic [SLOTS*IO_W-1:0] io_index_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [STATE_W-1:0] state = {failed_q, pos_q, row_valid_q, row_addr_q, io_valid_q, io_index_q};

  // the event's cover by the held spares, from its candidates
  logic slots_clean;
  logic row_held;
  logic bits_held;

  always_comb begin
    logic [CANDIDATES-1:0] left;
    slots_clean = 1'b1;
    row_held = 1'b0;
    left = candidate_valid_cs;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int rank = 0; rank < CANDIDATES; rank++) begin
        if (io_valid_q[slot] && io_index_q[slot*IO_W+:IO_W] == candidate_index_cs[rank*IO_W+:IO_W])
          left[rank] = 1'b0;
      end
      if (row_valid_q[slot] && row_addr_q[slot*ROW_W+:ROW_W] == event_row_cs) row_held = 1'b1;
      if (!row_valid_q[slot] && row_addr_q[slot*ROW_W+:ROW_W] != '0) slots_clean = 1'b0;
      if (!io_valid_q[slot] && io_index_q[slot*IO_W+:IO_W] != '0) slots_clean = 1'b0;
      if (slot >= ROWS && row_valid_q[slot]) slots_clean = 1'b0;
      if (slot >= COLS && io_valid_q[slot]) slots_clean = 1'b0;
    end
    bits_held = (left == '0) && !candidate_many_cs;
  end

  a_slots_clean :
  assert property (slots_clean);

  a_position_bound :
  assert property (pos_q <= TOKENS);

  // the event beside CLEAR is dropped
  a_clear_restarts :
  assert property (clear |=> !failed_q && pos_q == '0 && row_valid_q == $past(
      pre_row_valid
  ) && row_addr_q == $past(
      pre_row_addr
  ) && io_valid_q == $past(
      pre_io_valid
  ) && io_index_q == $past(
      pre_io_index
  ));

  a_failed_frozen :
  assert property (failed_q && !clear |=> $stable(state));

  a_held_word_no_change :
  assert property (event_valid_cs && !clear && (row_held || bits_held) |=> $stable(state));

endmodule

bind ast_psn_bira_sub ast_psn_bira_sub_chk #(
    .ROWS (ROWS),
    .COLS (COLS),
    .ROW_W(ROW_W),
    .IO_W (IO_W)
) u_bira_sub_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .pre_row_valid     (pre_row_valid),
    .pre_row_addr      (pre_row_addr),
    .pre_io_valid      (pre_io_valid),
    .pre_io_index      (pre_io_index),
    .event_valid_cs    (event_valid_cs),
    .event_row_cs      (event_row_cs),
    .candidate_valid_cs(candidate_valid_cs),
    .candidate_index_cs(candidate_index_cs),
    .candidate_many_cs (candidate_many_cs),
    .failed_q          (failed_q),
    .pos_q             (pos_q),
    .row_valid_q       (row_valid_q),
    .row_addr_q        (row_addr_q),
    .io_valid_q        (io_valid_q),
    .io_index_q        (io_index_q)
);
