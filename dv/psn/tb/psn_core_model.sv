// ============================================================================
// psn_core_model.sv : scan core with chains and capture clock control
// ============================================================================

module psn_core_model #(
    parameter integer HOST = 0
) (
    input  logic        clk,
    input  logic        scan_en,
    input  logic        scan_shift,
    input  logic        capture_en,
    input  logic [31:0] scan_in,
    output logic [31:0] scan_out,
    input  logic        final_check,
    output int          errors,
    output int          checks
);

  localparam integer MAX_CHAINS = 32;
  localparam integer MAX_LEN = 256;

  // --------------------------------------------------------------------------
  // Configuration, read from the case
  // --------------------------------------------------------------------------
  int                 chains;
  int                 latency;
  int                 seed;
  int                 length             [MAX_CHAINS];
  logic [MAX_LEN-1:0] chain              [MAX_CHAINS];
  int                 fault_chain        [         $];
  int                 fault_pos          [         $];
  int                 fault_level        [         $];
  bit                 present;

  int                 edge_count;
  int                 pulse_edges        [         $];
  int                 shifts;
  int                 captures;
  int                 shift_violations;
  int                 capture_violations;

  initial begin
    string dir;
    int fd;
    int code;
    int op, host, a, b, c, d;
    logic [31:0] x;
    chains = 0;
    latency = 1;
    seed = 0;
    present = 1'b0;
    errors = 0;
    checks = 0;
    edge_count = 0;
    shifts = 0;
    captures = 0;
    shift_violations = 0;
    capture_violations = 0;
    for (int i = 0; i < MAX_CHAINS; i++) begin
      length[i] = 1;
      chain[i]  = '0;
    end
    if ($value$plusargs("case_dir=%s", dir)) begin
      fd = $fopen({dir, "/cores.txt"}, "r");
      if (fd == 0) $fatal(1, "psn_core_model %0d: cannot open %s/cores.txt", HOST, dir);
      while (!$feof(
          fd
      )) begin
        code = $fscanf(fd, "%d %d %d %d %d %d %h\n", op, host, a, b, c, d, x);
        if (code != 7) break;
        if (host != HOST) continue;
        case (op)
          1: begin
            present = 1'b1;
            chains  = a;
            latency = b;
            seed    = int'(x);
          end
          2: length[a] = b;
          3: chain[a][b*32+:32] = x;
          4: begin
            fault_chain.push_back(a);
            fault_pos.push_back(b);
            fault_level.push_back(int'(x));
          end
          default: $fatal(1, "psn_core_model %0d: bad line code %0d", HOST, op);
        endcase
      end
      $fclose(fd);
    end
  end

  // --------------------------------------------------------------------------
  // Chain outputs
  // --------------------------------------------------------------------------
  always_comb begin
    scan_out = '0;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (c < chains) scan_out[c] = chain[c][length[c]-1];
    end
  end

  // --------------------------------------------------------------------------
  // Capture function
  // --------------------------------------------------------------------------
  function automatic bit key(int c, int i);
    return ((c * 7 + i * 3 + seed) % 5) == 0;
  endfunction

  task automatic captured(output logic [MAX_LEN-1:0] next[MAX_CHAINS]);
    int nc;
    for (int c = 0; c < MAX_CHAINS; c++) next[c] = '0;
    for (int c = 0; c < chains; c++) begin
      nc = (c + 1) % chains;
      for (int i = 0; i < length[c]; i++) begin
        next[c][i] = chain[c][(i+1)%length[c]] ^ chain[nc][i%length[nc]] ^ key(c, i);
      end
    end
    foreach (fault_chain[k]) next[fault_chain[k]][fault_pos[k]] = fault_level[k][0];
  endtask

  // --------------------------------------------------------------------------
  // Edges
  // --------------------------------------------------------------------------
  // Chains change by nonblocking assignment, so the host samples scan_out
  // from before the edge whatever the process order.
  always @(posedge clk) begin
    logic [MAX_LEN-1:0] next[MAX_CHAINS];
    bit pulse;
    pulse = 1'b0;
    for (int k = pulse_edges.size() - 1; k >= 0; k--) begin
      if (pulse_edges[k] == edge_count) begin
        pulse = 1'b1;
        pulse_edges.delete(k);
      end
    end
    if (present && capture_en === 1'b1) pulse_edges.push_back(edge_count + latency);
    if (present) begin
      if (scan_shift === 1'b1) begin
        for (int c = 0; c < chains; c++) begin
          chain[c] <= ((chain[c] << 1) | MAX_LEN'(scan_in[c])) & ((MAX_LEN'(1) << length[c]) - 1);
        end
        shifts <= shifts + 1;
        if (scan_en !== 1'b1) shift_violations <= shift_violations + 1;
        if (pulse) capture_violations <= capture_violations + 1;
      end else if (pulse) begin
        if (scan_en !== 1'b0) begin
          capture_violations <= capture_violations + 1;
        end else begin
          captured(next);
          for (int c = 0; c < chains; c++) chain[c] <= next[c];
          captures <= captures + 1;
        end
      end
    end
    edge_count <= edge_count + 1;
  end

  // --------------------------------------------------------------------------
  // Chain inputs beyond the core's chains are unused outputs, driven low
  // --------------------------------------------------------------------------
  int unused_high = 0;

  always @(posedge clk) begin
    if (present && chains < MAX_CHAINS && (scan_in >> chains) != '0) begin
      if (unused_high == 0)
        $error("psn_core_model %0d: scan_in %h drives chains beyond %0d", HOST, scan_in, chains);
      unused_high <= unused_high + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Final state against the model
  // --------------------------------------------------------------------------
  always @(posedge final_check) begin
    string dir;
    int fd;
    int code;
    int op, host, a, b, c, d;
    logic [31:0] x;
    if ($value$plusargs("case_dir=%s", dir)) begin
      fd = $fopen({dir, "/core_exp.txt"}, "r");
      if (fd == 0) begin
        errors++;
        $error("psn_core_model %0d: cannot open %s/core_exp.txt", HOST, dir);
      end else begin
        while (!$feof(
            fd
        )) begin
          code = $fscanf(fd, "%d %d %d %d %d %d %h\n", op, host, a, b, c, d, x);
          if (code != 7) break;
          if (host != HOST) continue;
          checks++;
          if (op == 1) begin
            if (chain[a][b*32+:32] !== x) begin
              errors++;
              $error("psn_core_model %0d: chain %0d word %0d is %h, model %h", HOST, a, b,
                     chain[a][b*32+:32], x);
            end
          end else begin
            if (unused_high != 0) begin
              errors++;
              $error("psn_core_model %0d: scan_in high beyond the chains in %0d cycles", HOST,
                     unused_high);
            end
            if (shifts != a || captures != b || shift_violations != c || capture_violations != d) begin
              errors++;
              $error({"psn_core_model %0d: shifts %0d captures %0d shift violations %0d ",
                      "capture violations %0d, model %0d %0d %0d %0d"}, HOST, shifts, captures,
                       shift_violations, capture_violations, a, b, c, d);
            end
          end
        end
        $fclose(fd);
      end
    end
  end

endmodule
