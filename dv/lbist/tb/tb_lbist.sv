// ============================================================================
// tb_lbist.sv : logic BIST top-level testbench against the model
// ============================================================================

module tb_lbist #(
    parameter integer CONFIG = 4
);

  `include "ast_lbist_defs.vh"
  `include "ast_lbist_cfg.vh"

  localparam integer CH = AST_LBIST_CH;
  localparam integer E = AST_LBIST_E;
  localparam integer K = AST_LBIST_K;
  localparam integer LCHAIN = AST_LBIST_LCHAIN;
  localparam integer MISMATCH_LIMIT = 20;
  localparam integer WATCHDOG_MARGIN = 1000;
  localparam integer SLOTS = 64;

  // stimulus codes
  localparam integer ST_RST = 1;
  localparam integer ST_POR = 2;
  localparam integer ST_CH = 3;
  localparam integer ST_FUNC = 4;
  localparam integer ST_APBW = 5;
  localparam integer ST_APBR = 6;
  localparam integer ST_APBSAVE = 7;
  localparam integer ST_APBDIFFER = 8;
  localparam integer ST_FAULT = 9;
  localparam integer ST_XSEED = 10;
  localparam integer ST_XMODE = 11;
  localparam integer ST_FLOP = 12;
  localparam integer ST_END = 13;

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic [AST_LBIST_ADDR_W-1:0] paddr = '0;
  logic [                31:0] pwdata = '0;
  logic [                 3:0] pstrb = '0;
  logic [                 2:0] pprot = '0;
  logic [                31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        por_start = 1'b0;
  logic                        done;
  logic                        pass;
  logic                        test_mode;
  logic                        scan_en;
  logic                        core_clk_en;
  logic [              CH-1:0] chain_si;
  logic [              CH-1:0] chain_so;
  logic                        ch_in_valid = 1'b0;
  logic [               E-1:0] ch_in = '0;
  logic                        ch_out_valid;
  logic [               K-1:0] ch_out;
  logic                        func_clk_en = 1'b0;
  logic                        core_clk;

  // A random start state can hold the reset synchronizer's output low from
  // time 0, and then the units' asynchronous resets see no falling edge. The
  // clock therefore gives one edge before cycle 1, with rst_n already at its
  // cycle 1 level, as a power-on reset held through a clock edge would.
  always #5 clk = ~clk;

  // ==========================================================================
  // Design, clock controller and core
  // ==========================================================================
  ast_lbist #(
      .CONFIG(CONFIG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .por_start   (por_start),
      .done        (done),
      .pass        (pass),
      .test_mode   (test_mode),
      .scan_en     (scan_en),
      .core_clk_en (core_clk_en),
      .chain_si    (chain_si),
      .chain_so    (chain_so),
      .ch_in_valid (ch_in_valid),
      .ch_in       (ch_in),
      .ch_out_valid(ch_out_valid),
      .ch_out      (ch_out)
  );

  ast_lbist_occ u_occ (
      .clk        (clk),
      .test_mode  (test_mode),
      .test_clk_en(core_clk_en),
      .func_clk_en(func_clk_en),
      .core_clk   (core_clk)
  );

  lbist_core #(
      .CH    (CH),
      .LCHAIN(LCHAIN)
  ) u_core (
      .core_clk(core_clk),
      .scan_en (scan_en),
      .chain_si(chain_si),
      .chain_so(chain_so)
  );

  // ==========================================================================
  // Case files
  // ==========================================================================
  string         dir;

  int            stim_cycle     [$];
  int            stim_op        [$];
  int            stim_a         [$];
  int            stim_b         [$];
  int            stim_c         [$];
  logic  [ 31:0] stim_addr      [$];
  logic  [ 31:0] stim_data      [$];
  logic          stim_value     [$];
  int            stim_line_no   [$];
  int            end_cycle = -1;
  int            apb_at         [int];

  int            exp_cycle      [$];
  logic  [  6:0] exp_bits       [$];
  logic  [  7:0] exp_ch_out     [$];
  logic  [  7:0] exp_xmask      [$];
  logic  [127:0] exp_chain_si   [$];

  function automatic int open_case(string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_lbist: cannot open %s/%s", dir, name);
    return fd;
  endfunction

  function automatic bit blank(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\r") return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int fault_code(string kind);
    if (kind == "sa0") return 1;
    if (kind == "sa1") return 2;
    if (kind == "str") return 3;
    if (kind == "stf") return 4;
    return 0;
  endfunction

  task automatic bad_line(string name, int line_no, string line);
    $fatal(1, "tb_lbist: %s line %0d unparsed: %s", name, line_no, line);
  endtask

  task automatic read_stim();
    int fd;
    int line_no;
    int cycle;
    int last;
    int a, b, c;
    logic [31:0] addr;
    logic [31:0] data;
    logic [63:0] wide;
    string line;
    string command;
    string word;

    fd = open_case("stim.txt");
    line_no = 0;
    last = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (blank(line)) continue;
      if (end_cycle >= 0) $fatal(1, "tb_lbist: stim.txt line %0d after the end line", line_no);
      command = "";
      if ($sscanf(line, "%d %s", cycle, command) != 2) bad_line("stim.txt", line_no, line);
      if (cycle < 1 || cycle < last)
        $fatal(1, "tb_lbist: stim.txt line %0d for cycle %0d out of order", line_no, cycle);
      last = cycle;
      a = 0;
      b = 0;
      c = 0;
      addr = '0;
      data = '0;
      stim_value.push_back(1'b0);
      if (command == "rst" || command == "por" || command == "func") begin
        if ($sscanf(line, "%d %s %d", cycle, command, a) != 3) bad_line("stim.txt", line_no, line);
        stim_op.push_back(command == "rst" ? ST_RST : command == "por" ? ST_POR : ST_FUNC);
      end else if (command == "ch") begin
        if ($sscanf(line, "%d %s %d %h", cycle, command, a, data) != 4)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(ST_CH);
      end else if (command == "apbw") begin
        if ($sscanf(line, "%d %s %h %h %d %d", cycle, command, addr, data, b, c) != 6)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(ST_APBW);
      end else if (command == "apbr") begin
        if ($sscanf(line, "%d %s %h %h %d", cycle, command, addr, data, c) != 5)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(ST_APBR);
      end else if (command == "apbsave" || command == "apbdiffer") begin
        if ($sscanf(line, "%d %s %h %d", cycle, command, addr, a) != 4)
          bad_line("stim.txt", line_no, line);
        if (a < 0 || a >= SLOTS)
          $fatal(1, "tb_lbist: stim.txt line %0d uses slot %0d of %0d", line_no, a, SLOTS);
        stim_op.push_back(command == "apbsave" ? ST_APBSAVE : ST_APBDIFFER);
      end else if (command == "fault") begin
        if ($sscanf(line, "%d %s %s %d %d", cycle, command, word, b, c) != 5)
          bad_line("stim.txt", line_no, line);
        a = fault_code(word);
        if (a == 0) $fatal(1, "tb_lbist: stim.txt line %0d has fault kind %s", line_no, word);
        stim_op.push_back(ST_FAULT);
      end else if (command == "xseed") begin
        if ($sscanf(line, "%d %s %d", cycle, command, wide) != 3)
          bad_line("stim.txt", line_no, line);
        data = wide[31:0];
        stim_op.push_back(ST_XSEED);
      end else if (command == "xmode") begin
        if ($sscanf(line, "%d %s %s", cycle, command, word) != 3)
          bad_line("stim.txt", line_no, line);
        if (word != "rand" && word != "x")
          $fatal(1, "tb_lbist: stim.txt line %0d has X mode %s", line_no, word);
        a = word == "x";
        stim_op.push_back(ST_XMODE);
      end else if (command == "flop") begin
        if ($sscanf(line, "%d %s %d %d %s", cycle, command, b, c, word) != 5)
          bad_line("stim.txt", line_no, line);
        if (word == "0") stim_value[$] = 1'b0;
        else if (word == "1") stim_value[$] = 1'b1;
        else if (word == "x") stim_value[$] = 1'bx;
        else $fatal(1, "tb_lbist: stim.txt line %0d has flop value %s", line_no, word);
        stim_op.push_back(ST_FLOP);
      end else if (command == "end") begin
        stim_op.push_back(ST_END);
        end_cycle = cycle;
      end else begin
        bad_line("stim.txt", line_no, line);
      end
      stim_cycle.push_back(cycle);
      stim_a.push_back(a);
      stim_b.push_back(b);
      stim_c.push_back(c);
      stim_addr.push_back(addr);
      stim_data.push_back(data);
      stim_line_no.push_back(line_no);
    end
    $fclose(fd);
    if (end_cycle < 0) $fatal(1, "tb_lbist: stim.txt has no end line");

    // An access takes a setup and an access cycle, so access edges of two
    // accesses lie at least two cycles apart.
    for (int s = 0; s < stim_op.size(); s++) begin
      if (stim_op[s] < ST_APBW || stim_op[s] > ST_APBDIFFER) continue;
      cycle = stim_cycle[s];
      if (cycle < 2)
        $fatal(
            1,
            "tb_lbist: stim.txt line %0d: access edge %0d leaves no setup cycle",
            stim_line_no[s],
            cycle
        );
      if (apb_at.exists(cycle) || apb_at.exists(cycle - 1) || apb_at.exists(cycle + 1))
        $fatal(
            1,
            "tb_lbist: stim.txt line %0d: access in cycle %0d overlaps another",
            stim_line_no[s],
            cycle
        );
      if (stim_addr[s] > 32'hFF)
        $fatal(
            1,
            "tb_lbist: stim.txt line %0d: address %h is wider than paddr",
            stim_line_no[s],
            stim_addr[s]
        );
      apb_at[cycle] = s;
    end
  endtask

  task automatic read_expect();
    int fd;
    int line_no;
    int cycle;
    int last;
    int v[7];
    logic [127:0] out_word;
    logic [127:0] mask_word;
    logic [127:0] si_word;
    string line;

    fd = open_case("expect.txt");
    line_no = 0;
    last = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (blank(line)) continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %h %h %h",
              cycle,
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              out_word,
              mask_word,
              si_word
          ) != 11)
        bad_line("expect.txt", line_no, line);
      if (cycle <= last)
        $fatal(1, "tb_lbist: expect.txt line %0d for cycle %0d out of order", line_no, cycle);
      if (exp_cycle.size() == 0 && cycle != 1)
        $fatal(1, "tb_lbist: expect.txt starts at cycle %0d, not 1", cycle);
      last = cycle;
      for (int p = 0; p < 7; p++) begin
        if (v[p] != 0 && v[p] != 1)
          $fatal(1, "tb_lbist: expect.txt line %0d has pin value %0d", line_no, v[p]);
      end
      if ((out_word >> K) != 0 || (mask_word >> K) != 0 || (si_word >> CH) != 0)
        $fatal(1, "tb_lbist: expect.txt line %0d has a value wider than its pin", line_no);
      exp_cycle.push_back(cycle);
      exp_bits.push_back({v[6][0], v[5][0], v[4][0], v[3][0], v[2][0], v[1][0], v[0][0]});
      exp_ch_out.push_back(out_word[7:0]);
      exp_xmask.push_back(mask_word[7:0]);
      exp_chain_si.push_back(si_word);
    end
    $fclose(fd);
    if (exp_cycle.size() == 0) $fatal(1, "tb_lbist: expect.txt holds no line");
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  int cycle = 0;
  int edges = -1;
  int mismatches = 0;
  int compared_cycles = 0;
  int apb_checks = 0;
  int flop_checks = 0;
  int expect_next = 0;
  logic [31:0] slot[SLOTS];
  bit slot_full[SLOTS];

  task automatic mismatch(string pin, string expected, string seen);
    mismatches++;
    $error("tb_lbist: cycle %0d pin %s expected %s seen %s", cycle, pin, expected, seen);
    if (mismatches >= MISMATCH_LIMIT)
      $fatal(1, "TEST FAILED: run stopped after %0d mismatches", mismatches);
  endtask

  task automatic check_bit(string pin, logic expected, logic seen);
    if (seen !== expected) mismatch(pin, $sformatf("%b", expected), $sformatf("%b", seen));
  endtask

  // Output bits that the model gives as unknown must be x in a four-state
  // run, and are left out of the comparison when X sources draw values.
  task automatic check_pins();
    int e;
    logic [K-1:0] want;
    logic [K-1:0] mask;
    bit bad;

    while (expect_next + 1 < exp_cycle.size() && exp_cycle[expect_next+1] <= cycle) expect_next++;
    e = expect_next;
    compared_cycles++;

    check_bit("test_mode", exp_bits[e][0], test_mode);
    check_bit("scan_en", exp_bits[e][1], scan_en);
    check_bit("core_clk_en", exp_bits[e][2], core_clk_en);
    check_bit("done", exp_bits[e][3], done);
    check_bit("pass", exp_bits[e][4], pass);
    check_bit("pready", exp_bits[e][5], pready);
    check_bit("ch_out_valid", exp_bits[e][6], ch_out_valid);

    want = exp_ch_out[e][K-1:0];
    mask = exp_xmask[e][K-1:0];
    bad  = 1'b0;
    for (int k = 0; k < K; k++) begin
      if (mask[k]) begin
        want[k] = 1'bx;
        if (u_core.xmode_x && ch_out[k] !== 1'bx) bad = 1'b1;
      end else if (ch_out[k] !== want[k]) begin
        bad = 1'b1;
      end
    end
    if (bad) mismatch("ch_out", $sformatf("%h", want), $sformatf("%h", ch_out));

    if (chain_si !== exp_chain_si[e][CH-1:0])
      mismatch("chain_si", $sformatf("%h", exp_chain_si[e][CH-1:0]), $sformatf("%h", chain_si));
  endtask

  task automatic check_access(int s);
    string pin;
    pin = $sformatf("prdata (0x%02h)", stim_addr[s][7:0]);
    apb_checks++;
    case (stim_op[s])
      ST_APBW:
      check_bit($sformatf("pslverr (write 0x%02h)", stim_addr[s][7:0]), stim_c[s][0], pslverr);
      ST_APBR: begin
        check_bit($sformatf("pslverr (read 0x%02h)", stim_addr[s][7:0]), stim_c[s][0], pslverr);
        if (prdata !== stim_data[s])
          mismatch(pin, $sformatf("%h", stim_data[s]), $sformatf("%h", prdata));
      end
      ST_APBSAVE: begin
        check_bit($sformatf("pslverr (read 0x%02h)", stim_addr[s][7:0]), 1'b0, pslverr);
        if ($isunknown(prdata)) mismatch(pin, "a known value", $sformatf("%h", prdata));
        slot[stim_a[s]] = prdata;
        slot_full[stim_a[s]] = 1'b1;
      end
      default: begin
        check_bit($sformatf("pslverr (read 0x%02h)", stim_addr[s][7:0]), 1'b0, pslverr);
        if (!slot_full[stim_a[s]])
          $fatal(
              1,
              "tb_lbist: stim.txt line %0d compares with the empty slot %0d",
              stim_line_no[s],
              stim_a[s]
          );
        if ($isunknown(prdata) || prdata === slot[stim_a[s]])
          mismatch(pin, $sformatf("a value other than %h", slot[stim_a[s]]), $sformatf("%h", prdata
                   ));
      end
    endcase
  endtask

  task automatic check_flop(int s);
    flop_checks++;
    if (!u_core.flop_exists(stim_b[s], stim_c[s]))
      $fatal(
          1,
          "tb_lbist: stim.txt line %0d names flop (%0d, %0d) outside the core",
          stim_line_no[s],
          stim_b[s],
          stim_c[s]
      );
    check_bit($sformatf("core flop (%0d, %0d)", stim_b[s], stim_c[s]), stim_value[s],
              u_core.flop_value(stim_b[s], stim_c[s]));
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic drive_apb();
    int s;
    if (apb_at.exists(cycle + 1)) begin
      s       = apb_at[cycle+1];
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = stim_op[s] == ST_APBW;
      paddr   = stim_addr[s][AST_LBIST_ADDR_W-1:0];
      pwdata  = stim_op[s] == ST_APBW ? stim_data[s] : '0;
      pstrb   = stim_op[s] == ST_APBW ? 4'(stim_b[s]) : 4'b0000;
      pprot   = 3'(s);
    end else if (apb_at.exists(cycle)) begin
      penable = 1'b1;
    end else begin
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = '0;
      pwdata  = '0;
      pstrb   = '0;
      pprot   = 3'(cycle);
    end
  endtask

  task automatic apply(int s);
    case (stim_op[s])
      ST_RST:   rst_n = stim_a[s] != 0;
      ST_POR:   por_start = stim_a[s] != 0;
      ST_FUNC:  func_clk_en = stim_a[s] != 0;
      ST_CH: begin
        ch_in_valid = stim_a[s] != 0;
        ch_in       = stim_data[s][E-1:0];
      end
      ST_FAULT: u_core.set_fault(stim_a[s], stim_b[s], stim_c[s]);
      ST_XSEED: u_core.set_xseed(stim_data[s]);
      ST_XMODE: u_core.set_xmode(stim_a[s] != 0);
      default:  ;
    endcase
  endtask

  // Inputs change at the falling edge inside each cycle. The outputs are
  // sampled one time unit later, after the asynchronous reset and the read
  // data have settled, and hold that value until the rising edge.
  task automatic play();
    int line;
    int flop_lines[$];
    line = 0;
    for (cycle = 1; cycle <= end_cycle; cycle++) begin
      @(negedge clk);
      if (edges != cycle - 1) $fatal(1, "tb_lbist: cycle %0d lost its count of edges", cycle);
      flop_lines.delete();
      while (line < stim_op.size() && stim_cycle[line] == cycle) begin
        if (stim_op[line] == ST_FLOP) flop_lines.push_back(line);
        else apply(line);
        line++;
      end
      drive_apb();
      #1;
      check_pins();
      if (apb_at.exists(cycle)) check_access(apb_at[cycle]);
      else if (prdata !== 32'd0)
        mismatch("prdata (no access)", "00000000", $sformatf("%h", prdata));
      foreach (flop_lines[f]) check_flop(flop_lines[f]);
    end
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    edges++;
    if (end_cycle >= 0 && edges > end_cycle + WATCHDOG_MARGIN)
      $fatal(
          1,
          "tb_lbist: watchdog, edge %0d passed the last stimulus cycle %0d by %0d",
          edges,
          end_cycle,
          WATCHDOG_MARGIN
      );
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    for (int s = 0; s < SLOTS; s++) slot_full[s] = 1'b0;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "tb_lbist: +case_dir= is missing");
    read_stim();
    read_expect();

    // start state, before the reset
    repeat (8) #0;
    if ($isunknown({test_mode, scan_en, core_clk_en, done, pass, ch_out_valid, ch_out, chain_si}))
      $display("tb_lbist: design outputs at time 0 unknown (four-state start)");
    else $display("tb_lbist: design outputs at time 0 known (random start)");
    for (int s = 0; s < stim_op.size() && stim_cycle[s] == 1; s++) begin
      if (stim_op[s] == ST_RST) rst_n = stim_a[s] != 0;
    end
    if (exp_cycle[exp_cycle.size()-1] > end_cycle)
      $fatal(
          1,
          "tb_lbist: expect.txt has a line for cycle %0d after the end cycle %0d",
          exp_cycle[exp_cycle.size()-1],
          end_cycle
      );

    play();

    $display("tb_lbist: configuration %0d, %0d cycles compared, %0d accesses, %0d flop checks",
             CONFIG, compared_cycles, apb_checks, flop_checks);
    $display("tb_lbist: core of %0d flops and %0d X sources, %0d shift and %0d capture pulses",
             u_core.flops, u_core.xsources, u_core.shifts, u_core.captures);
    if (u_core.unknown_pulses != 0)
      $display(
          "tb_lbist: %0d core clock pulses with an unknown clock or scan_en", u_core.unknown_pulses
      );
    $display("tb_lbist: %0d mismatches", mismatches);
    if (mismatches == 0 && compared_cycles > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches in %0d cycles", mismatches, compared_cycles);
    end
  end

endmodule
