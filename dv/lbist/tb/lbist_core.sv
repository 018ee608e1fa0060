// ============================================================================
// lbist_core.sv : behavioural scan core for the logic BIST testbench
// ============================================================================

module lbist_core #(
    parameter integer CH = 16,
    parameter integer LCHAIN = 24
) (
    input  logic          core_clk,
    input  logic          scan_en,
    input  logic [CH-1:0] chain_si,
    output logic [CH-1:0] chain_so
);

  // capture functions
  localparam integer OP_BUF = 0;
  localparam integer OP_INV = 1;
  localparam integer OP_AND = 2;
  localparam integer OP_OR = 3;
  localparam integer OP_XOR = 4;
  localparam integer OP_NAND = 5;
  localparam integer OP_NOR = 6;
  localparam integer OP_XNOR = 7;
  localparam integer OP_XSRC = 8;

  // fault kinds
  localparam integer FAULT_NONE = 0;
  localparam integer FAULT_SA0 = 1;
  localparam integer FAULT_SA1 = 2;
  localparam integer FAULT_STR = 3;
  localparam integer FAULT_STF = 4;

  // ==========================================================================
  // Core description
  // ==========================================================================
  int                length             [CH];
  int                func_op            [CH] [LCHAIN];
  int                a_chain            [CH] [LCHAIN];
  int                a_flop             [CH] [LCHAIN];
  int                b_chain            [CH] [LCHAIN];
  int                b_flop             [CH] [LCHAIN];
  int                fault_kind         [CH] [LCHAIN];
  logic              func_prev          [CH] [LCHAIN];

  // The start values come from an initial block, so Verilator sees a second
  // driver of the chains.
  // verilator lint_off MULTIDRIVEN
  logic [LCHAIN-1:0] chain_q            [CH];
  // verilator lint_on MULTIDRIVEN
  logic [LCHAIN-1:0] chain_d            [CH];

  // X sources
  bit                xmode_x = 1'b0;
  logic [      31:0] xrand = 32'd1;
  bit                four_state;

  // activity
  int                shifts = 0;
  int                captures = 0;
  int                unknown_pulses = 0;
  int                sequence_pulse = 0;
  int                flops = 0;
  int                xsources = 0;

  function automatic bit is_four_state();
    logic probe;
    probe = 1'bx;
    return probe === 1'bx;
  endfunction

  task automatic load_core(string dir);
    int fd;
    int code;
    int c, i, op, ac, ai, bc, bi;
    int chains;
    int line_no;
    string line;
    string word;
    bit seen[CH][LCHAIN];

    chains  = -1;
    line_no = 0;
    for (c = 0; c < CH; c++) begin
      length[c] = 0;
      for (i = 0; i < LCHAIN; i++) seen[c][i] = 1'b0;
    end

    fd = $fopen({dir, "/core.txt"}, "r");
    if (fd == 0) $fatal(1, "lbist_core: cannot open %s/core.txt", dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      word = "";
      code = $sscanf(line, "%s", word);
      if (code != 1 || word == "") continue;
      if (word == "chains") begin
        if ($sscanf(line, "%s %d", word, chains) != 2)
          $fatal(1, "lbist_core: core.txt line %0d unparsed: %s", line_no, line);
        if (chains != CH)
          $fatal(1, "lbist_core: core.txt has %0d chains, the row has %0d", chains, CH);
      end else if (word == "chain") begin
        if ($sscanf(line, "%s %d %d", word, c, i) != 3)
          $fatal(1, "lbist_core: core.txt line %0d unparsed: %s", line_no, line);
        if (c < 0 || c >= CH || i < 1 || i > LCHAIN)
          $fatal(
              1,
              "lbist_core: chain %0d of length %0d outside the row (CH %0d, LCHAIN %0d)",
              c,
              i,
              CH,
              LCHAIN
          );
        length[c] = i;
      end else if (word == "flop") begin
        if ($sscanf(line, "%s %d %d %d %d %d %d %d", word, c, i, op, ac, ai, bc, bi) != 8)
          $fatal(1, "lbist_core: core.txt line %0d unparsed: %s", line_no, line);
        if (c < 0 || c >= CH || i < 0 || i >= length[c])
          $fatal(
              1,
              "lbist_core: core.txt line %0d names flop (%0d, %0d) outside its chain",
              line_no,
              c,
              i
          );
        if (op < OP_BUF || op > OP_XSRC)
          $fatal(1, "lbist_core: core.txt line %0d has capture function %0d", line_no, op);
        if (ac < 0 || ac >= CH || bc < 0 || bc >= CH)
          $fatal(1, "lbist_core: core.txt line %0d reads a chain outside the row", line_no);
        if (ai < 0 || ai >= length[ac] || bi < 0 || bi >= length[bc])
          $fatal(1, "lbist_core: core.txt line %0d reads a flop outside its chain", line_no);
        if (seen[c][i]) $fatal(1, "lbist_core: flop (%0d, %0d) described twice", c, i);
        seen[c][i] = 1'b1;
        func_op[c][i] = op;
        a_chain[c][i] = ac;
        a_flop[c][i] = ai;
        b_chain[c][i] = bc;
        b_flop[c][i] = bi;
        if (op == OP_XSRC) xsources++;
      end else begin
        $fatal(1, "lbist_core: core.txt line %0d unparsed: %s", line_no, line);
      end
    end
    $fclose(fd);

    if (chains < 0) $fatal(1, "lbist_core: core.txt has no chains line");
    for (c = 0; c < CH; c++) begin
      if (length[c] == 0) $fatal(1, "lbist_core: core.txt has no length for chain %0d", c);
      for (i = 0; i < length[c]; i++) begin
        if (!seen[c][i]) $fatal(1, "lbist_core: core.txt has no line for flop (%0d, %0d)", c, i);
        flops++;
      end
    end
  endtask

  // Every flop starts at a random value of the run's seed, so that nothing
  // depends on the chains' power-up content.
  initial begin
    string dir;
    logic [LCHAIN-1:0] start[CH];
    four_state = is_four_state();
    for (int c = 0; c < CH; c++) begin
      length[c] = 1;
      for (int i = 0; i < LCHAIN; i++) begin
        func_op[c][i] = OP_BUF;
        a_chain[c][i] = c;
        a_flop[c][i] = 0;
        b_chain[c][i] = c;
        b_flop[c][i] = 0;
        fault_kind[c][i] = FAULT_NONE;
        func_prev[c][i] = 1'b0;
        start[c][i] = 1'($urandom);
      end
    end
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "lbist_core: +case_dir= is missing");
    load_core(dir);
    chain_q <= start;
  end

  // ==========================================================================
  // Access from the testbench
  // ==========================================================================
  task automatic set_fault(int kind, int c, int i);
    if (c < 0 || c >= CH || i < 0 || i >= length[c])
      $fatal(1, "lbist_core: fault on flop (%0d, %0d) outside the core", c, i);
    fault_kind[c][i] = kind;
  endtask

  task automatic set_xseed(logic [31:0] seed);
    xrand = (seed == 32'd0) ? 32'd1 : seed;
  endtask

  task automatic set_xmode(bit unknown);
    if (unknown && !four_state)
      $fatal(1, "lbist_core: X sources of 1'bx need a four-state simulator");
    xmode_x = unknown;
  endtask

  function automatic logic flop_value(int c, int i);
    return chain_q[c][i];
  endfunction

  function automatic bit flop_exists(int c, int i);
    return c >= 0 && c < CH && i >= 0 && i < length[c];
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================
  // xorshift32
  function automatic logic draw_x();
    if (xmode_x) return 1'bx;
    xrand = xrand ^ (xrand << 13);
    xrand = xrand ^ (xrand >> 17);
    xrand = xrand ^ (xrand << 5);
    return xrand[0];
  endfunction

  function automatic logic capture_function(int c, int i);
    logic a;
    logic b;
    a = chain_q[a_chain[c][i]][a_flop[c][i]];
    b = chain_q[b_chain[c][i]][b_flop[c][i]];
    case (func_op[c][i])
      OP_BUF:  return a;
      OP_INV:  return ~a;
      OP_AND:  return a & b;
      OP_OR:   return a | b;
      OP_XOR:  return a ^ b;
      OP_NAND: return ~(a & b);
      OP_NOR:  return ~(a | b);
      OP_XNOR: return ~(a ^ b);
      default: return draw_x();
    endcase
  endfunction

  // A transition fault holds the function's value from before the previous
  // pulse of the same capture sequence when the value moved the slow way.
  task automatic capture_all(int pulse);
    logic value;
    logic slow;
    for (int c = 0; c < CH; c++) begin
      chain_d[c] = chain_q[c];
      for (int i = 0; i < length[c]; i++) begin
        value = capture_function(c, i);
        case (fault_kind[c][i])
          FAULT_SA0: chain_d[c][i] = 1'b0;
          FAULT_SA1: chain_d[c][i] = 1'b1;
          FAULT_STR: begin
            slow = ~func_prev[c][i] & value;
            chain_d[c][i] = (pulse >= 2) ? (slow ? func_prev[c][i] : value) : value;
          end
          FAULT_STF: begin
            slow = func_prev[c][i] & ~value;
            chain_d[c][i] = (pulse >= 2) ? (slow ? func_prev[c][i] : value) : value;
          end
          default:   chain_d[c][i] = value;
        endcase
        func_prev[c][i] = value;
      end
    end
  endtask

  task automatic shift_all();
    for (int c = 0; c < CH; c++) begin
      chain_d[c] = chain_q[c] << 1;
      chain_d[c][0] = chain_si[c];
    end
  endtask

  // ==========================================================================
  // Pulses
  // ==========================================================================
  always @(posedge core_clk) begin
    if (core_clk !== 1'b1 || $isunknown(scan_en)) begin
      unknown_pulses++;
      for (int c = 0; c < CH; c++) chain_d[c] = 'x;
      sequence_pulse = 0;
    end else if (scan_en) begin
      shifts++;
      sequence_pulse = 0;
      shift_all();
    end else begin
      captures++;
      sequence_pulse++;
      capture_all(sequence_pulse);
    end
    chain_q <= chain_d;
  end

  always_comb begin
    for (int c = 0; c < CH; c++) chain_so[c] = chain_q[c][length[c]-1];
  end

endmodule
