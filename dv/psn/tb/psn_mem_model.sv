// ============================================================================
// psn_mem_model.sv : single-port SRAM with spare rows and IOs
// ============================================================================

module psn_mem_model #(
    parameter integer WORDS = 16,
    parameter integer WIDTH = 8,
    parameter integer LAT   = 1,
    parameter integer CMUX  = 1
) (
    input  logic        clk,
    input  logic        active,
    input  logic        req,
    input  logic        we,
    input  logic [15:0] addr,
    input  logic [71:0] wdata,
    input  logic [71:0] wmask,
    output logic [71:0] rdata,
    input  logic [ 1:0] rep_row_en,
    input  logic [31:0] rep_row_addr,
    input  logic [ 1:0] rep_col_en,
    input  logic [13:0] rep_col_io
);

  localparam integer COL_BITS = $clog2(CMUX);
  localparam integer ROWS = WORDS / CMUX;
  localparam integer SPARES = 2;
  localparam logic [71:0] WIDTH_MASK = (WIDTH >= 72) ? {72{1'b1}} : ((72'd1 << WIDTH) - 72'd1);

  typedef struct {
    int addr;
    int bits;
    int value;
  } stuck_t;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic   [71:0] main_array      [ WORDS];
  logic   [71:0] spare_row       [SPARES] [ CMUX];
  logic          spare_io        [SPARES] [WORDS];
  stuck_t        faults          [     $];
  int            errors = 0;
  int            reads = 0;
  int            writes = 0;

  logic   [71:0] pipe_data       [   1:3];
  logic          pipe_valid      [   1:3];
  logic   [71:0] rdata_held = '0;

  initial begin
    if (LAT < 1 || LAT > 3) $fatal(1, "psn_mem_model: LAT %0d out of range", LAT);
    if (WIDTH < 1 || WIDTH > 72) $fatal(1, "psn_mem_model: WIDTH %0d out of range", WIDTH);
    for (int i = 1; i <= 3; i++) begin
      pipe_valid[i] = 1'b0;
      pipe_data[i]  = '0;
    end
    clear();
  end

  // --------------------------------------------------------------------------
  // Fault set-up
  // --------------------------------------------------------------------------
  task automatic clear();
    faults.delete();
    for (int a = 0; a < WORDS; a++) main_array[a] = '0;
    for (int s = 0; s < SPARES; s++) begin
      for (int c = 0; c < CMUX; c++) spare_row[s][c] = '0;
      for (int a = 0; a < WORDS; a++) spare_io[s][a] = 1'b0;
    end
  endtask

  // one main-array cell stuck at 'value'
  task automatic add_stuck(input int a, input int b, input int value);
    stuck_t fault;
    if (a < 0 || a >= WORDS || b < 0 || b >= WIDTH)
      $fatal(1, "psn_mem_model %m: stuck cell %0d.%0d outside %0d x %0d", a, b, WORDS, WIDTH);
    fault.addr  = a;
    fault.bits  = b;
    fault.value = value;
    faults.push_back(fault);
  endtask

  // every cell of bit 'b' in rows 'first' to 'last'
  task automatic add_stuck_io(input int b, input int value, input int first = 0,
                              input int last = -1);
    if (last < 0) last = ROWS - 1;
    for (int r = first; r <= last; r++) begin
      for (int c = 0; c < CMUX; c++) add_stuck((r << COL_BITS) | c, b, value);
    end
  endtask

  // every cell of one word
  task automatic add_stuck_word(input int a, input int value);
    for (int b = 0; b < WIDTH; b++) add_stuck(a, b, value);
  endtask

  function automatic int row_of(input int a);
    return a >> COL_BITS;
  endfunction

  // --------------------------------------------------------------------------
  // Spare selection
  // --------------------------------------------------------------------------
  function automatic int spare_row_hit(input int a);
    for (int s = 0; s < SPARES; s++) begin
      if (rep_row_en[s] && int'(rep_row_addr[s*16+:16]) == row_of(a)) return s;
    end
    return -1;
  endfunction

  function automatic int spare_io_hit(input int b);
    for (int s = 0; s < SPARES; s++) begin
      if (rep_col_en[s] && int'(rep_col_io[s*7+:7]) == b) return s;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Access
  // --------------------------------------------------------------------------
  task automatic write_word(input int a, input logic [71:0] data, input logic [71:0] mask);
    int row_spare;
    mask = mask & WIDTH_MASK;
    main_array[a] = (main_array[a] & ~mask) | (data & mask);
    row_spare = spare_row_hit(a);
    if (row_spare >= 0)
      spare_row[row_spare][a&(CMUX-1)] = (spare_row[row_spare][a&(CMUX-1)] & ~mask) | (data & mask);
    for (int b = 0; b < WIDTH; b++) begin
      int io_spare;
      io_spare = spare_io_hit(b);
      if (io_spare >= 0 && mask[b]) spare_io[io_spare][a] = data[b];
    end
  endtask

  task automatic read_word(input int a, output logic [71:0] word);
    int row_spare;
    word = main_array[a];
    foreach (faults[i]) begin
      if (faults[i].addr == a) word[faults[i].bits] = faults[i].value[0];
    end
    for (int b = 0; b < WIDTH; b++) begin
      int io_spare;
      io_spare = spare_io_hit(b);
      if (io_spare >= 0) word[b] = spare_io[io_spare][a];
    end
    row_spare = spare_row_hit(a);
    if (row_spare >= 0) word = spare_row[row_spare][a&(CMUX-1)];
    word = word & WIDTH_MASK;
  endtask

  always @(posedge clk) begin
    logic [71:0] word;
    for (int i = 3; i > 1; i--) begin
      pipe_data[i]  <= pipe_data[i-1];
      pipe_valid[i] <= pipe_valid[i-1];
    end
    pipe_valid[1] <= 1'b0;
    if (!active) begin
      // pins before the first reset are not looked at
    end else if (req === 1'b1) begin
      if (int'(addr) >= WORDS) begin
        errors++;
        $error("psn_mem_model %m: address %0h beyond %0d words", addr, WORDS);
      end else if (we === 1'b1) begin
        writes++;
        write_word(int'(addr), wdata, wmask);
      end else if (we === 1'b0) begin
        reads++;
        read_word(int'(addr), word);
        pipe_data[1]  <= word;
        pipe_valid[1] <= 1'b1;
      end else begin
        errors++;
        $error("psn_mem_model %m: unknown write enable");
      end
    end else if (req !== 1'b0) begin
      errors++;
      $error("psn_mem_model %m: unknown chip select");
    end
  end

  always @(posedge clk) rdata_held <= rdata;

  always_comb begin
    if (pipe_valid[LAT]) rdata = pipe_data[LAT];
    else rdata = rdata_held;
  end

endmodule
