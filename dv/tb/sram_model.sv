// ============================================================================
// sram_model.sv : behavioural single-port SRAM with cell faults
// ============================================================================

module sram_model #(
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
    output logic [71:0] rdata
);

  // --------------------------------------------------------------------------
  // Fault kinds
  // --------------------------------------------------------------------------
  localparam integer FAULT_SAF = 0;
  localparam integer FAULT_TF = 1;
  localparam integer FAULT_CFIN = 2;
  localparam integer FAULT_CFID = 3;
  localparam integer FAULT_CFST = 4;
  localparam integer FAULT_RET = 5;
  localparam integer FAULT_ADOF = 6;
  localparam integer FAULT_NPSF = 7;
  localparam integer FAULT_WM = 8;

  typedef struct {
    int     kind;
    int     aaddr;
    int     abit;
    int     aval;
    int     vaddr;
    int     vbit;
    int     vval;
    int     cycles;
    int     pattern;
    longint written;
  } fault_t;

  localparam integer COL_BITS = $clog2(CMUX);
  localparam integer ROWS = WORDS / CMUX;
  localparam longint NEVER_WRITTEN = -1;

  localparam logic [71:0] WIDTH_MASK = (WIDTH >= 72) ? {72{1'b1}} : ((72'd1 << WIDTH) - 72'd1);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic   [71:0] mem                [WORDS];
  fault_t        faults             [    $];
  bit            x_when_idle = 1'b0;
  int            errors = 0;

  logic   [71:0] pipe_data          [  1:3];
  logic          pipe_valid         [  1:3];

  // decoder-open and retention state
  int            prev_addr = -1;
  longint        cycle_count = 0;

  initial begin
    if (LAT < 1 || LAT > 3) $fatal(1, "sram_model: LAT %0d out of range", LAT);
    if (WIDTH < 1 || WIDTH > 72) $fatal(1, "sram_model: WIDTH %0d out of range", WIDTH);
    for (int i = 1; i <= 3; i++) begin
      pipe_valid[i] = 1'b0;
      pipe_data[i]  = '0;
    end
    clear(1'b0, 0);
  end

  // --------------------------------------------------------------------------
  // Content and fault set-up
  // --------------------------------------------------------------------------
  task automatic clear(input bit random_fill, input int seed);
    int unsigned state;
    state = seed;
    faults.delete();
    prev_addr = -1;
    for (int a = 0; a < WORDS; a++) begin
      if (random_fill) begin
        logic [71:0] word;
        for (int k = 0; k < 3; k++) word[k*24+:24] = $urandom(state) >> 3;
        state  = state * 32'd1103515245 + 32'd12345 + a;
        mem[a] = word & WIDTH_MASK;
      end else begin
        mem[a] = '0;
      end
    end
  endtask

  task automatic add_fault(input int kind, input int aaddr, input int abit, input int aval,
                           input int vaddr, input int vbit, input int vval, input int cycles = 0,
                           input int pattern = 0);
    fault_t fault;
    if (aaddr >= WORDS || vaddr >= WORDS || vbit >= WIDTH || (kind == FAULT_ADOF ? abit >= 16 : abit >= WIDTH))
      $fatal(1, "sram_model: fault cell outside %0d x %0d", WORDS, WIDTH);
    fault.kind  = kind;
    fault.aaddr = aaddr;
    fault.abit  = abit;
    fault.aval  = aval;
    fault.vaddr = vaddr;
    fault.vbit  = vbit;
    fault.vval    = vval;
    fault.cycles  = cycles;
    fault.pattern = pattern;
    fault.written = NEVER_WRITTEN;
    faults.push_back(fault);
  endtask

  // physical neighbour of a cell: 0 north, 1 east, 2 south, 3 west
  function automatic bit neighbour(input int a, input int b, input int side);
    int row;
    int column;
    row    = a >> COL_BITS;
    column = b * CMUX + (a & (CMUX - 1));
    case (side)
      0: row--;
      1: column++;
      2: row++;
      default: column--;
    endcase
    if (row < 0 || row >= ROWS || column < 0 || column >= WIDTH * CMUX) return 1'b0;
    return mem[(row<<COL_BITS)|(column%CMUX)][column/CMUX];
  endfunction

  // an access that follows its address partner in a faulty bit lands on the partner
  function automatic int decode(input int a);
    int target;
    target = a;
    if (prev_addr >= 0) begin
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_ADOF && faults[i].aaddr == a && prev_addr == (a ^ (1 << faults[i].abit)))
          target = prev_addr;
      end
    end
    prev_addr = a;
    return target;
  endfunction

  // state coupling, neighbourhood, then stuck-at cells
  task automatic apply_static();
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_CFST && mem[faults[i].aaddr][faults[i].abit] == faults[i].aval[0])
        mem[faults[i].vaddr][faults[i].vbit] = faults[i].vval[0];
    end
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_NPSF) begin
        logic [3:0] held;
        for (int side = 0; side < 4; side++) begin
          held[3-side] = neighbour(faults[i].aaddr, faults[i].abit, side);
        end
        if (held == faults[i].pattern[3:0])
          mem[faults[i].aaddr][faults[i].abit] = faults[i].aval[0];
      end
    end
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_SAF) mem[faults[i].aaddr][faults[i].abit] = faults[i].aval[0];
    end
  endtask

  // retention decay, checked when the word is read
  task automatic read_word(input int a, output logic [71:0] word);
    bit decayed;
    decayed = 1'b0;
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_RET && faults[i].aaddr == a && faults[i].written != NEVER_WRITTEN &&
          mem[a][faults[i].abit] == faults[i].aval[0] &&
          cycle_count - faults[i].written >= faults[i].cycles) begin
        mem[a][faults[i].abit] = ~faults[i].aval[0];
        decayed = 1'b1;
      end
    end
    if (decayed) apply_static();
    word = mem[a] & WIDTH_MASK;
  endtask

  task automatic poke(input int a, input logic [71:0] word);
    mem[a] = word & WIDTH_MASK;
  endtask

  function automatic logic [71:0] peek(input int a);
    return mem[a];
  endfunction

  // --------------------------------------------------------------------------
  // Write with transition and coupling faults
  // --------------------------------------------------------------------------
  task automatic write_word(input int a, input logic [71:0] data, input logic [71:0] mask);
    logic [71:0] old_word;
    logic [71:0] new_word;
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_WM) mask[faults[i].abit] = faults[i].aval[0];
    end
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_RET && faults[i].aaddr == a && mask[faults[i].abit])
        faults[i].written = cycle_count;
    end
    old_word = mem[a];
    new_word = ((old_word & ~mask) | (data & mask)) & WIDTH_MASK;

    // blocked transitions
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_TF && faults[i].aaddr == a) begin
        if (faults[i].aval == 1 && !old_word[faults[i].abit] && new_word[faults[i].abit])
          new_word[faults[i].abit] = 1'b0;
        if (faults[i].aval == 0 && old_word[faults[i].abit] && !new_word[faults[i].abit])
          new_word[faults[i].abit] = 1'b1;
      end
    end
    mem[a] = new_word;

    // transition coupling
    foreach (faults[i]) begin
      if ((faults[i].kind == FAULT_CFIN || faults[i].kind == FAULT_CFID) && faults[i].aaddr == a) begin
        bit rose;
        bit fell;
        rose = !old_word[faults[i].abit] && new_word[faults[i].abit];
        fell = old_word[faults[i].abit] && !new_word[faults[i].abit];
        if ((faults[i].aval == 1 && rose) || (faults[i].aval == 0 && fell)) begin
          if (faults[i].kind == FAULT_CFIN)
            mem[faults[i].vaddr][faults[i].vbit] = ~mem[faults[i].vaddr][faults[i].vbit];
          else mem[faults[i].vaddr][faults[i].vbit] = faults[i].vval[0];
        end
      end
    end

    apply_static();
  endtask

  // --------------------------------------------------------------------------
  // Port
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [71:0] word;
    int          target;
    cycle_count <= cycle_count + 1;
    for (int i = 3; i > 1; i--) begin
      pipe_data[i]  <= pipe_data[i-1];
      pipe_valid[i] <= pipe_valid[i-1];
    end
    pipe_valid[1] <= 1'b0;

    if (!active) begin
      // before the block has seen a clock edge in reset
    end else if (req === 1'b1) begin
      if (addr >= WORDS) begin
        errors++;
        $error("sram_model %m: address %0h beyond %0d words", addr, WORDS);
      end else if (we === 1'b1) begin
        target = decode(addr);
        write_word(target, wdata, wmask);
      end else if (we === 1'b0) begin
        target = decode(addr);
        read_word(target, word);
        pipe_data[1]  <= word;
        pipe_valid[1] <= 1'b1;
      end else begin
        errors++;
        $error("sram_model %m: unknown write enable");
      end
    end else if (req !== 1'b0) begin
      errors++;
      $error("sram_model %m: unknown chip select");
    end
  end

  // read data holds until the next read presents
  logic [71:0] rdata_held = '0;

  always @(posedge clk) rdata_held <= rdata;

  always_comb begin
    if (pipe_valid[LAT]) rdata = pipe_data[LAT];
    else if (x_when_idle) rdata = 'x;
    else rdata = rdata_held;
  end

endmodule
