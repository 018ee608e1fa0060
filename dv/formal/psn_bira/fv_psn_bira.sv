// ============================================================================
// fv_psn_bira.sv : formal harness, analyzer solution against a fail map
// ============================================================================

module fv_psn_bira #(
    parameter integer ROWS = 1,
    parameter integer COLS = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire [11:0] repair_word,
    input wire        event_valid_es,
    input wire [ 1:0] event_row_es,
    input wire [ 3:0] event_bits_es
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // Four rows of four IOs. The repair word port is as wide as R = C = 2
  // needs and the analyzer takes its low REP_W bits.
  localparam integer ROW_W = 2;
  localparam integer IO_W = 2;
  localparam integer WIDTH = 4;
  localparam integer MEM_ROWS = 4;
  localparam integer CELLS = MEM_ROWS * WIDTH;
  localparam integer ROW_FIELD_W = 1 + ROW_W;
  localparam integer IO_FIELD_W = 1 + IO_W;
  localparam integer IO_BASE = ROWS * ROW_FIELD_W;
  localparam integer REP_W = ROWS * ROW_FIELD_W + COLS * IO_FIELD_W;

  wire [REP_W-1:0] solution_ss;
  wire [1:0] rows_used_ss;
  wire [1:0] ios_used_ss;
  wire unrepairable_ss;

  ast_psn_bira #(
      .ROWS (ROWS),
      .COLS (COLS),
      .ROW_W(ROW_W),
      .IO_W (IO_W),
      .WIDTH(WIDTH)
  ) u_bira (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .repair_word    (repair_word[REP_W-1:0]),
      .event_valid_es (event_valid_es),
      .event_row_es   (event_row_es),
      .event_bits_es  (event_bits_es),
      .solution_ss    (solution_ss),
      .rows_used_ss   (rows_used_ss),
      .ios_used_ss    (ios_used_ss),
      .unrepairable_ss(unrepairable_ss)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // The event waits here one cycle before the analysis, and CLEAR drops it.
  reg fv_valid_cs;
  reg [ROW_W-1:0] fv_row_cs;
  reg [WIDTH-1:0] fv_bits_cs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_valid_cs <= 1'b0;
      fv_row_cs   <= {ROW_W{1'b0}};
      fv_bits_cs  <= {WIDTH{1'b0}};
    end else begin
      fv_valid_cs <= event_valid_es && !clear;
      fv_row_cs   <= event_row_es;
      fv_bits_cs  <= event_bits_es;
    end
  end

  // failing bits in order, every one a candidate in a four-bit word
  reg [3:0] fv_cand_valid;
  reg [4*IO_W-1:0] fv_cand_index;
  integer io_bit;
  integer found;

  always @(*) begin
    fv_cand_valid = 4'd0;
    fv_cand_index = {(4 * IO_W) {1'b0}};
    found = 0;
    for (io_bit = 0; io_bit < WIDTH; io_bit = io_bit + 1) begin
      if (fv_bits_cs[io_bit]) begin
        fv_cand_valid[found] = 1'b1;
        fv_cand_index[found*IO_W+:IO_W] = io_bit[IO_W-1:0];
        found = found + 1;
      end
    end
  end

  // ==========================================================================
  // Fail map since CLEAR
  // ==========================================================================
  // Cell r * WIDTH + b is row r, IO b. The map follows the analysis stage and
  // a delayed copy follows the status stage, so both see CLEAR at one edge.
  reg [CELLS-1:0] map_as;
  reg [CELLS-1:0] map_ss;

  // spares already enabled at the last CLEAR, as row and IO sets
  reg [MEM_ROWS-1:0] pre_rows;
  reg [WIDTH-1:0] pre_ios;
  reg [1:0] pre_row_slots;
  reg [1:0] pre_io_slots;

  integer slot;
  reg [MEM_ROWS-1:0] word_rows;
  reg [WIDTH-1:0] word_ios;
  reg [1:0] word_row_slots;
  reg [1:0] word_io_slots;

  always @(*) begin
    word_rows = {MEM_ROWS{1'b0}};
    word_ios = {WIDTH{1'b0}};
    word_row_slots = 2'd0;
    word_io_slots = 2'd0;
    for (slot = 0; slot < ROWS; slot = slot + 1) begin
      if (repair_word[slot*ROW_FIELD_W]) begin
        word_rows[repair_word[slot*ROW_FIELD_W+1+:ROW_W]] = 1'b1;
        word_row_slots = word_row_slots + 2'd1;
      end
    end
    for (slot = 0; slot < COLS; slot = slot + 1) begin
      if (repair_word[IO_BASE+slot*IO_FIELD_W]) begin
        word_ios[repair_word[IO_BASE+slot*IO_FIELD_W+1+:IO_W]] = 1'b1;
        word_io_slots = word_io_slots + 2'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_as        <= {CELLS{1'b0}};
      map_ss        <= {CELLS{1'b0}};
      pre_rows      <= {MEM_ROWS{1'b0}};
      pre_ios       <= {WIDTH{1'b0}};
      pre_row_slots <= 2'd0;
      pre_io_slots  <= 2'd0;
    end else if (clear) begin
      map_as        <= {CELLS{1'b0}};
      map_ss        <= {CELLS{1'b0}};
      pre_rows      <= word_rows;
      pre_ios       <= word_ios;
      pre_row_slots <= word_row_slots;
      pre_io_slots  <= word_io_slots;
    end else begin
      if (fv_valid_cs)
        map_as <= map_as | ({{(CELLS - WIDTH) {1'b0}}, fv_bits_cs} << (fv_row_cs * WIDTH));
      map_ss <= map_as;
    end
  end

  // ==========================================================================
  // Cover of the map by a row set and an IO set
  // ==========================================================================
  // IOs that a row set leaves to be covered
  function [WIDTH-1:0] ios_needed;
    input [CELLS-1:0] map;
    input [MEM_ROWS-1:0] rows;
    integer row;
    begin
      ios_needed = {WIDTH{1'b0}};
      for (row = 0; row < MEM_ROWS; row = row + 1)
      if (!rows[row]) ios_needed = ios_needed | map[row*WIDTH+:WIDTH];
    end
  endfunction

  function covers;
    input [CELLS-1:0] map;
    input [MEM_ROWS-1:0] rows;
    input [WIDTH-1:0] ios;
    covers = (ios_needed(map, rows) & ~ios) == {WIDTH{1'b0}};
  endfunction

  function [2:0] ones4;
    input [3:0] value;
    ones4 = {2'b0, value[0]} + {2'b0, value[1]} + {2'b0, value[2]} + {2'b0, value[3]};
  endfunction

  // solution as sets, with its slot counts
  reg [MEM_ROWS-1:0] sol_rows;
  reg [WIDTH-1:0] sol_ios;
  reg [1:0] sol_row_slots;
  reg [1:0] sol_io_slots;

  always @(*) begin
    sol_rows = {MEM_ROWS{1'b0}};
    sol_ios = {WIDTH{1'b0}};
    sol_row_slots = 2'd0;
    sol_io_slots = 2'd0;
    for (slot = 0; slot < ROWS; slot = slot + 1) begin
      if (solution_ss[slot*ROW_FIELD_W]) begin
        sol_rows[solution_ss[slot*ROW_FIELD_W+1+:ROW_W]] = 1'b1;
        sol_row_slots = sol_row_slots + 2'd1;
      end
    end
    for (slot = 0; slot < COLS; slot = slot + 1) begin
      if (solution_ss[IO_BASE+slot*IO_FIELD_W]) begin
        sol_ios[solution_ss[IO_BASE+slot*IO_FIELD_W+1+:IO_W]] = 1'b1;
        sol_io_slots = sol_io_slots + 2'd1;
      end
    end
  end

  // Every extension of the preloaded rows within the free row slots is
  // tried, and the IOs it leaves must fit the free IO slots.
  reg any_repair;
  reg [MEM_ROWS-1:0] try_rows;
  reg [WIDTH-1:0] try_ios;
  integer row_set;

  always @(*) begin
    any_repair = 1'b0;
    for (row_set = 0; row_set < 16; row_set = row_set + 1) begin
      try_rows = row_set[3:0] | pre_rows;
      try_ios  = ios_needed(map_ss, try_rows) | pre_ios;
      if (ones4(
              row_set[3:0] & ~pre_rows
          ) <= {1'b0, ROWS[1:0] - pre_row_slots} && ones4(
              try_ios & ~pre_ios
          ) <= {1'b0, COLS[1:0] - pre_io_slots})
        any_repair = 1'b1;
    end
  end

  // ==========================================================================
  // Sub-analyzer invariants
  // ==========================================================================
  // These make the cover of the map inductive, so the prove tasks need no
  // bound. Each live sub-analyzer covers the map and holds the preloaded
  // spares, and its empty slots are zero.
  localparam integer SUBS = (ROWS == 2 && COLS == 2) ? 6 :
      (ROWS + COLS == 3) ? 3 : (ROWS == 1 && COLS == 1) ? 2 : 1;
  localparam integer TOKENS = ROWS + COLS;

  genvar sub;

  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : g_inv
      wire failed = u_bira.g_sub[sub].u_sub.failed_q;
      wire [2:0] pos = u_bira.g_sub[sub].u_sub.pos_q;
      wire [1:0] row_valid = u_bira.g_sub[sub].u_sub.row_valid_q;
      wire [2*ROW_W-1:0] row_addr = u_bira.g_sub[sub].u_sub.row_addr_q;
      wire [1:0] io_valid = u_bira.g_sub[sub].u_sub.io_valid_q;
      wire [2*IO_W-1:0] io_index = u_bira.g_sub[sub].u_sub.io_index_q;

      reg [MEM_ROWS-1:0] rows;
      reg [WIDTH-1:0] ios;
      reg slots_clean;
      integer field;

      always @(*) begin
        rows = {MEM_ROWS{1'b0}};
        ios = {WIDTH{1'b0}};
        slots_clean = 1'b1;
        for (field = 0; field < 2; field = field + 1) begin
          if (row_valid[field]) rows[row_addr[field*ROW_W+:ROW_W]] = 1'b1;
          if (io_valid[field]) ios[io_index[field*IO_W+:IO_W]] = 1'b1;
          if (!row_valid[field] && row_addr[field*ROW_W+:ROW_W] != 0) slots_clean = 1'b0;
          if (!io_valid[field] && io_index[field*IO_W+:IO_W] != 0) slots_clean = 1'b0;
        end
      end

      wire sub_covers = covers(map_as, rows, ios);

      always @(posedge clk) begin
        if (started && rst_n) begin
          assert (slots_clean);
          assert (pos <= TOKENS);
          if (ROWS < 2) assert (!row_valid[1]);
          if (ROWS < 1) assert (!row_valid[0]);
          if (COLS < 2) assert (!io_valid[1]);
          if (COLS < 1) assert (!io_valid[0]);
          if (!failed) assert (sub_covers);
          if (!failed) assert ((pre_rows & ~rows) == 0 && (pre_ios & ~ios) == 0);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire solution_covers = covers(map_ss, sol_rows, sol_ios);

  always @(posedge clk) begin
    if (started && rst_n) begin
      // the candidate stage holds the lowest failing bits of its event
      assert (u_bira.event_valid_cs == fv_valid_cs);
      if (fv_valid_cs) begin
        assert (u_bira.event_row_cs == fv_row_cs);
        assert (u_bira.candidate_valid_cs == fv_cand_valid);
        assert (u_bira.candidate_index_cs == fv_cand_index);
        assert (!u_bira.candidate_many_cs);
      end

      // a repairable analysis covers every failing cell since CLEAR
      if (!unrepairable_ss) assert (solution_covers);

      // within the spares, with the status counts matching the word
      assert (sol_row_slots == rows_used_ss);
      assert (sol_io_slots == ios_used_ss);
      assert (rows_used_ss <= ROWS);
      assert (ios_used_ss <= COLS);

      // the preloaded spares stay in the solution
      if (!unrepairable_ss) assert ((pre_rows & ~sol_rows) == 0 && (pre_ios & ~sol_ios) == 0);

`ifndef FV_NO_COMPLETE
      // unrepairable only when no repair exists
      if (unrepairable_ss) assert (!any_repair);
`endif

      cover (unrepairable_ss && pre_row_slots == 2'd0 && pre_io_slots == 2'd0);
      cover (rows_used_ss == ROWS && ios_used_ss == COLS && !unrepairable_ss &&
             pre_row_slots == 2'd0 && pre_io_slots == 2'd0);
    end
  end

endmodule
