// ============================================================================
// tb_addr_gen.sv : address generator sequences against the order table
// ============================================================================

module tb_addr_gen;

  `include "ast_defs.vh"
  `include "ast_ca_rules.vh"

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       clk = 1'b0;
  logic                       rst_n;
  logic [    AST_WORDS_W-1:0] geo_words;
  logic [    AST_WORDS_W-1:0] geo_rows;
  logic [AST_CMUX_LOG2_W-1:0] geo_cmux_log2;
  logic [                4:0] geo_abits;
  logic [  AST_ENT_ORD_W-1:0] nxt_order;
  logic                       nxt_down;
  logic [                4:0] nxt_i;
  logic                       load;
  logic                       step;
  logic [     AST_ADDR_W-1:0] addr_is;
  logic                       last;

  always #5 clk = ~clk;

  ast_addr_gen u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .geo_words    (geo_words),
      .geo_rows     (geo_rows),
      .geo_cmux_log2(geo_cmux_log2),
      .geo_abits    (geo_abits),
      .nxt_order    (nxt_order),
      .nxt_down     (nxt_down),
      .nxt_i        (nxt_i),
      .load         (load),
      .step         (step),
      .addr_is      (addr_is),
      .last         (last)
  );

  // ==========================================================================
  // Reference sequences, written from the address order table
  // ==========================================================================
  typedef int seq_t[$];

  function automatic int clog2(int value);
    int bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // automaton cell m to address bit, built cell by cell from the rule text
  function automatic void cell_bits(int abits, int col_bits, output int bit_of_cell[16]);
    int row_bits = abits - col_bits;
    int next_row = 0;
    int next_col = 0;
    for (int m = 0; m < abits; m++) begin
      bit want_row = (m % 2 == 0);
      if ((want_row && next_row < row_bits) || (!want_row && next_col >= col_bits)) begin
        bit_of_cell[m] = col_bits + next_row;
        next_row++;
      end else begin
        bit_of_cell[m] = next_col;
        next_col++;
      end
    end
  endfunction

  function automatic int cells_to_addr(int cells, int abits, int col_bits);
    int bit_of_cell[16];
    int addr = 0;
    cell_bits(abits, col_bits, bit_of_cell);
    for (int m = 0; m < abits; m++) if (cells[m]) addr |= 1 << bit_of_cell[m];
    return addr;
  endfunction

  function automatic int ca_next(int cells, int abits);
    int rule = ast_ca_rule(abits[4:0]);
    int next = 0;
    for (int m = 0; m < abits; m++) begin
      bit left = (m > 0) ? cells[m-1] : 1'b0;
      bit right = (m < abits - 1) ? cells[m+1] : 1'b0;
      next[m] = left ^ right ^ (rule[m] & cells[m]);
    end
    return next;
  endfunction

  function automatic seq_t up_sequence(int order, int i, int words, int col_bits);
    seq_t seq;
    int   cols = 1 << col_bits;
    int   rows = words / cols;
    int   abits = clog2(words);
    case (order)
      0: for (int a = 0; a < words; a++) seq.push_back(a);
      1: for (int c = 0; c < cols; c++) for (int r = 0; r < rows; r++) seq.push_back(r * cols + c);
      2:
      for (int k = 0; k < words; k++) seq.push_back((k % 2 == 0) ? k / 2 : words - 1 - (k - 1) / 2);
      3:
      for (int s = 0; s < (1 << i); s++) for (int a = s; a < words; a += (1 << i)) seq.push_back(a);
      4: for (int v = 0; v < words; v++) seq.push_back(v ^ (v >> 1));
      5: begin
        int cells = 1;
        seq.push_back(0);
        do begin
          seq.push_back(cells_to_addr(cells, abits, col_bits));
          cells = ca_next(cells, abits);
        end while (cells != 1 && seq.size() <= words);
      end
      default: ;
    endcase
    return seq;
  endfunction

  function automatic seq_t expected_sequence(int order, bit down, int i, int words, int col_bits);
    seq_t up = up_sequence(order, i, words, col_bits);
    seq_t result;
    if (!down) return up;
    for (int k = up.size() - 1; k >= 0; k--) result.push_back(up[k]);
    return result;
  endfunction

  // ==========================================================================
  // Test plan
  // ==========================================================================
  typedef struct {
    int words;
    int col_bits;
    int order;
    bit down;
    int i;
    int ops;
    bit back_to_back;
    int cut;
  } seg_t;

  typedef struct {
    bit load;
    bit step;
    int seg;
  } cycle_t;

  seg_t   segs              [$];
  cycle_t plan              [$];
  int     errors = 0;
  int     checks = 0;
  int     segments_done = 0;
  int     full_elements = 0;

  function automatic bit pow2(int value);
    return (value & (value - 1)) == 0;
  endfunction

  task automatic add_group(int words, int col_bits, bit fast);
    int   abits = clog2(words);
    bit   rows_pow2 = pow2(words >> col_bits);
    seg_t seg;
    for (int order = 0; order <= 5; order++) begin
      int i_last = (order == 3) ? abits - 1 : 0;
      if (order >= 4 && !rows_pow2) continue;
      for (int i = 0; i <= i_last; i++) begin
        for (int down = 0; down <= 1; down++) begin
          seg.words = words;
          seg.col_bits = col_bits;
          seg.order = order;
          seg.down = down[0];
          seg.i = i;
          seg.ops = fast ? 1 : $urandom_range(1, 3);
          seg.back_to_back = fast ? 1'b1 : ($urandom_range(0, 3) != 0);
          seg.cut = 0;
          segs.push_back(seg);
        end
      end
    end
  endtask

  // element cut short and reloaded, as a rerun does
  task automatic add_cut(int words, int col_bits, int order, bit down, int i);
    seg_t seg;
    seg.words = words;
    seg.col_bits = col_bits;
    seg.order = order;
    seg.down = down;
    seg.i = i;
    seg.ops = 1;
    seg.back_to_back = 1'b0;
    seg.cut = $urandom_range(1, words - 2);
    segs.push_back(seg);
  endtask

  // One cycle per op, a step with the last op of every address but the last,
  // and the next load in place of the last op of the last address.
  task automatic build_plan();
    cycle_t cyc;
    repeat (3) begin
      cyc = '{load: 1'b0, step: 1'b0, seg: -1};
      plan.push_back(cyc);
    end
    foreach (segs[s]) begin
      int addresses = (segs[s].cut != 0) ? segs[s].cut : segs[s].words;
      bit new_group = (s == 0) || (segs[s].words != segs[s-1].words)
                    || (segs[s].col_bits != segs[s-1].col_bits);
      bit joined = (s > 0) && segs[s].back_to_back && !new_group && (segs[s-1].cut == 0);
      if (!joined) begin
        if (s > 0) begin
          cyc = '{load: 1'b0, step: 1'b0, seg: -1};
          plan.push_back(cyc);
        end
        repeat ($urandom_range(
            1, 3
        )) begin
          cyc = '{load: 1'b0, step: 1'b0, seg: -1};
          plan.push_back(cyc);
        end
      end
      cyc = '{load: 1'b1, step: 1'b0, seg: s};
      plan.push_back(cyc);
      for (int a = 0; a < addresses; a++) begin
        int cycles = segs[s].ops + (($urandom_range(0, 15) == 0) ? 1 : 0);
        for (int c = 0; c < cycles; c++) begin
          bit final_op = (c == cycles - 1);
          if (a == addresses - 1 && final_op) break;
          cyc = '{load: 1'b0, step: final_op, seg: -1};
          if (segs[s].cut != 0 && a == addresses - 1) cyc.step = 1'b0;
          plan.push_back(cyc);
        end
      end
    end
    repeat (3) begin
      cyc = '{load: 1'b0, step: 1'b0, seg: -1};
      plan.push_back(cyc);
    end
  endtask

  // ==========================================================================
  // Drive and check
  // ==========================================================================
  // Segment and geometry values are driven only from the cycle before the
  // load cycle, with random values elsewhere, to hold the design to the
  // one-cycle setup of the contract.
  task automatic drive(int index);
    load = plan[index].load;
    step = plan[index].step;
    if (index + 1 < plan.size() && plan[index+1].load) begin
      nxt_order = segs[plan[index+1].seg].order[2:0];
      nxt_down  = segs[plan[index+1].seg].down;
      nxt_i     = segs[plan[index+1].seg].i[4:0];
    end else if (plan[index].load) begin
      nxt_order = segs[plan[index].seg].order[2:0];
      nxt_down  = segs[plan[index].seg].down;
      nxt_i     = segs[plan[index].seg].i[4:0];
    end else begin
      nxt_order = 3'($urandom);
      nxt_down  = 1'($urandom);
      nxt_i     = 5'($urandom);
    end
    if (index + 1 < plan.size() && plan[index+1].load) begin
      set_geometry(segs[plan[index+1].seg]);
    end
  endtask

  task automatic set_geometry(seg_t seg);
    geo_words     = seg.words[AST_WORDS_W-1:0];
    geo_cmux_log2 = seg.col_bits[AST_CMUX_LOG2_W-1:0];
    geo_rows      = 17'(seg.words >> seg.col_bits);
    geo_abits     = 5'(clog2(seg.words));
  endtask

  task automatic check(string what, int got, int want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  seq_t expected;
  int   position;
  int   active_seg;
  bit   full_run;

  initial begin
    if (!$value$plusargs("seed=%d", position)) position = 1;
    rst_n = 1'b0;
    load = 1'b0;
    step = 1'b0;
    nxt_order = '0;
    nxt_down = 1'b0;
    nxt_i = '0;
    geo_words = 17'd16;
    geo_rows = 17'd4;
    geo_cmux_log2 = 3'd2;
    geo_abits = 5'd4;

    // The default run covers every order in both directions on every geometry
    // below, column mux 1 to 32, power-of-two and other row counts, and every
    // i of the 2^i order up to 15 on the 65,536-word geometries. Those two run
    // back to back with one op per address. +full adds random op counts and
    // stalls on 65,536 words and on 40,960 words (1,280 rows, A = 16).
    full_run = $test$plusargs("full");

    // geometries, power-of-two and other row counts
    add_group(16, 2, 1'b0);
    add_group(16, 0, 1'b0);
    add_group(64, 3, 1'b0);
    add_group(48, 1, 1'b0);
    add_group(24, 1, 1'b0);
    add_group(25, 0, 1'b0);
    add_group(64, 5, 1'b0);
    add_group(128, 4, 1'b0);
    add_group(256, 1, 1'b0);
    add_group(96, 5, 1'b0);
    add_group(1536, 2, 1'b0);
    add_group(4096, 3, 1'b0);
    add_group(65536, 5, 1'b1);
    add_group(65536, 0, 1'b1);
    if (full_run) begin
      add_group(65536, 5, 1'b0);
      add_group(40960, 3, 1'b0);
    end
    add_cut(64, 3, 5, 1'b1, 0);
    add_cut(64, 3, 2, 1'b0, 0);
    add_cut(64, 3, 3, 1'b1, 4);
    add_group(64, 3, 1'b0);
    build_plan();

    repeat (2) @(negedge clk);
    check("addr_is after reset", addr_is, 0);
    check("last after reset", last, 0);
    rst_n = 1'b1;

    active_seg = -1;
    position = 0;
    foreach (plan[k]) begin
      @(negedge clk);
      if (k > 0) begin
        if (plan[k-1].load) begin
          automatic seg_t seg = segs[plan[k-1].seg];
          active_seg = plan[k-1].seg;
          expected   = expected_sequence(seg.order, seg.down, seg.i, seg.words, seg.col_bits);
          position   = 0;
          segments_done++;
          if (expected.size() != seg.words) begin
            errors++;
            $error("reference for order %0d has %0d addresses, not %0d", seg.order,
                   expected.size(), seg.words);
          end
        end else if (plan[k-1].step) begin
          position++;
          if (position == segs[active_seg].words - 1) full_elements++;
        end
        if (active_seg >= 0 && position < expected.size()) begin
          check($sformatf(
                "seg %0d order %0d down %0d i %0d words %0d pos %0d addr",
                active_seg,
                segs[active_seg].order,
                segs[active_seg].down,
                segs[active_seg].i,
                segs[active_seg].words,
                position
                ), addr_is, expected[position]);
          check($sformatf("seg %0d pos %0d last", active_seg, position), last,
                (position == segs[active_seg].words - 1));
        end
      end
      drive(k);
    end

    $display("%s run: segments %0d, full elements %0d, checks %0d", full_run ? "full" : "default",
             segments_done, full_elements, checks);
    if (segments_done != segs.size()) begin
      errors++;
      $error("only %0d of %0d segments ran", segments_done, segs.size());
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    if (errors != 0) $fatal(1, "address generator test failed");
    $finish;
  end

endmodule
