// ============================================================================
// tb_stc.sv : self-test controller top-level testbench against the model
// ============================================================================

module tb_stc #(
    parameter integer CONFIG = 3
);

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"

  localparam integer NE = AST_STC_NE;
  localparam integer MISMATCH_LIMIT = 20;
  localparam integer WATCHDOG_MARGIN = 1000;

  // stimulus codes
  localparam integer ST_RST = 1;
  localparam integer ST_ERST = 2;
  localparam integer ST_POR = 3;
  localparam integer ST_ACK = 4;
  localparam integer ST_OWN = 5;
  localparam integer ST_APBW = 6;
  localparam integer ST_APBR = 7;
  localparam integer ST_END = 8;

  // expected output bits, in the order of expect.txt
  localparam integer BITS = 8;

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [AST_STC_ADDR_W-1:0] paddr = '0;
  logic [              31:0] pwdata = '0;
  logic [               3:0] pstrb = '0;
  logic [               2:0] pprot = '0;
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      por_go = 1'b0;
  logic [            NE-1:0] eng_start;
  logic [            NE-1:0] eng_done;
  logic [            NE-1:0] eng_pass;
  logic                      sys_release;
  logic                      sys_hold_req;
  logic                      sys_hold_ack = 1'b0;
  logic                      done;
  logic                      pass;
  logic                      fault_crit;
  logic                      fault_noncrit;
  logic                      irq;

  // engine side
  logic                      eng_rst_n = 1'b1;
  logic [            NE-1:0] own_toggle = '0;
  int                        own_run             [NE];
  logic [            NE-1:0] own_pass = '0;
  int                        cycle = 0;

  // A random start state can hold the reset synchronizer's output low from
  // time 0, and then the units' asynchronous resets see no falling edge. The
  // clock therefore gives one edge before cycle 1, with rst_n already at its
  // cycle 1 level, as a power-on reset held through a clock edge would.
  always #5 clk = ~clk;

  // ==========================================================================
  // Design and engines
  // ==========================================================================
  ast_stc #(
      .CONFIG(CONFIG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .por_go       (por_go),
      .eng_start    (eng_start),
      .eng_done     (eng_done),
      .eng_pass     (eng_pass),
      .sys_release  (sys_release),
      .sys_hold_req (sys_hold_req),
      .sys_hold_ack (sys_hold_ack),
      .done         (done),
      .pass         (pass),
      .fault_crit   (fault_crit),
      .fault_noncrit(fault_noncrit),
      .irq          (irq)
  );

  for (genvar j = 0; j < NE; j++) begin : g_engine
    tb_stc_engine #(
        .INDEX(j)
    ) u_engine (
        .clk       (clk),
        .rst_n     (eng_rst_n),
        .cycle     (cycle),
        .start     (eng_start[j]),
        .own_toggle(own_toggle[j]),
        .own_run   (own_run[j]),
        .own_pass  (own_pass[j]),
        .done      (eng_done[j]),
        .pass      (eng_pass[j])
    );
  end

  // ==========================================================================
  // Case files
  // ==========================================================================
  string        dir;

  int           stim_cycle     [$];
  int           stim_op        [$];
  int           stim_a         [$];
  int           stim_b         [$];
  int           stim_c         [$];
  logic  [31:0] stim_addr      [$];
  logic  [31:0] stim_data      [$];
  int           stim_line_no   [$];
  int           end_cycle = -1;
  int           apb_at         [int];

  int           exp_cycle      [$];
  logic  [15:0] exp_start      [$];
  logic  [15:0] exp_done       [$];
  logic  [15:0] exp_pass       [$];
  logic  [ 7:0] exp_bits       [$];

  function automatic int open_case(string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_stc: cannot open %s/%s", dir, name);
    return fd;
  endfunction

  function automatic bit blank(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != "\r") return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic bad_line(string name, int line_no, string line);
    $fatal(1, "tb_stc: %s line %0d unparsed: %s", name, line_no, line);
  endtask

  task automatic read_stim();
    int fd;
    int line_no;
    int cycle_no;
    int last;
    int a, b, c;
    logic [31:0] addr;
    logic [31:0] data;
    string line;
    string command;

    fd = open_case("stim.txt");
    line_no = 0;
    last = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      if (blank(line)) continue;
      if (end_cycle >= 0) $fatal(1, "tb_stc: stim.txt line %0d after the end line", line_no);
      command = "";
      if ($sscanf(line, "%d %s", cycle_no, command) != 2) bad_line("stim.txt", line_no, line);
      if (cycle_no < 1 || cycle_no < last)
        $fatal(1, "tb_stc: stim.txt line %0d for cycle %0d out of order", line_no, cycle_no);
      last = cycle_no;
      a = 0;
      b = 0;
      c = 0;
      addr = '0;
      data = '0;
      if (command == "rst" || command == "erst" || command == "por" || command == "ack") begin
        if ($sscanf(line, "%d %s %d", cycle_no, command, a) != 3)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(
            command == "rst" ? ST_RST : command == "erst" ? ST_ERST :
                          command == "por" ? ST_POR : ST_ACK);
      end else if (command == "own") begin
        if ($sscanf(line, "%d %s %d %d %d", cycle_no, command, a, b, c) != 5)
          bad_line("stim.txt", line_no, line);
        if (a < 0 || a >= NE) $fatal(1, "tb_stc: stim.txt line %0d names engine %0d", line_no, a);
        stim_op.push_back(ST_OWN);
      end else if (command == "apbw") begin
        if ($sscanf(line, "%d %s %h %h %d %d", cycle_no, command, addr, data, b, c) != 6)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(ST_APBW);
      end else if (command == "apbr") begin
        if ($sscanf(line, "%d %s %h %h %d", cycle_no, command, addr, data, c) != 5)
          bad_line("stim.txt", line_no, line);
        stim_op.push_back(ST_APBR);
      end else if (command == "end") begin
        stim_op.push_back(ST_END);
        end_cycle = cycle_no;
      end else begin
        bad_line("stim.txt", line_no, line);
      end
      stim_cycle.push_back(cycle_no);
      stim_a.push_back(a);
      stim_b.push_back(b);
      stim_c.push_back(c);
      stim_addr.push_back(addr);
      stim_data.push_back(data);
      stim_line_no.push_back(line_no);
    end
    $fclose(fd);
    if (end_cycle < 0) $fatal(1, "tb_stc: stim.txt has no end line");

    // An access takes a setup and an access cycle, so access edges of two
    // accesses lie at least two cycles apart.
    for (int s = 0; s < stim_op.size(); s++) begin
      if (stim_op[s] != ST_APBW && stim_op[s] != ST_APBR) continue;
      cycle_no = stim_cycle[s];
      if (cycle_no < 2)
        $fatal(
            1,
            "tb_stc: stim.txt line %0d: access edge %0d leaves no setup cycle",
            stim_line_no[s],
            cycle_no
        );
      if (apb_at.exists(cycle_no) || apb_at.exists(cycle_no - 1) || apb_at.exists(cycle_no + 1))
        $fatal(
            1,
            "tb_stc: stim.txt line %0d: access in cycle %0d overlaps another",
            stim_line_no[s],
            cycle_no
        );
      if (stim_addr[s] > 32'hFF)
        $fatal(
            1,
            "tb_stc: stim.txt line %0d: address %h is wider than paddr",
            stim_line_no[s],
            stim_addr[s]
        );
      apb_at[cycle_no] = s;
    end
  endtask

  task automatic read_expect();
    int fd;
    int line_no;
    int cycle_no;
    int last;
    int v[BITS];
    logic [31:0] start_word;
    logic [31:0] done_word;
    logic [31:0] pass_word;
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
              "%d %h %h %h %d %d %d %d %d %d %d %d",
              cycle_no,
              start_word,
              done_word,
              pass_word,
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7]
          ) != 12)
        bad_line("expect.txt", line_no, line);
      if (cycle_no <= last)
        $fatal(1, "tb_stc: expect.txt line %0d for cycle %0d out of order", line_no, cycle_no);
      if (exp_cycle.size() == 0 && cycle_no != 1)
        $fatal(1, "tb_stc: expect.txt starts at cycle %0d, not 1", cycle_no);
      last = cycle_no;
      for (int p = 0; p < BITS; p++) begin
        if (v[p] != 0 && v[p] != 1)
          $fatal(1, "tb_stc: expect.txt line %0d has pin value %0d", line_no, v[p]);
      end
      if ((start_word >> NE) != 0 || (done_word >> NE) != 0 || (pass_word >> NE) != 0)
        $fatal(1, "tb_stc: expect.txt line %0d has an engine bit at or above NE", line_no);
      exp_cycle.push_back(cycle_no);
      exp_start.push_back(start_word[15:0]);
      exp_done.push_back(done_word[15:0]);
      exp_pass.push_back(pass_word[15:0]);
      exp_bits.push_back({v[7][0], v[6][0], v[5][0], v[4][0], v[3][0], v[2][0], v[1][0], v[0][0]});
    end
    $fclose(fd);
    if (exp_cycle.size() == 0) $fatal(1, "tb_stc: expect.txt holds no line");
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  int edges = -1;
  int mismatches = 0;
  int compared_cycles = 0;
  int apb_checks = 0;
  int expect_next = 0;

  task automatic mismatch(string pin, string expected, string seen);
    mismatches++;
    $error("tb_stc: cycle %0d pin %s expected %s seen %s", cycle, pin, expected, seen);
    if (mismatches >= MISMATCH_LIMIT)
      $fatal(1, "TEST FAILED: run stopped after %0d mismatches", mismatches);
  endtask

  task automatic check_bit(string pin, logic expected, logic seen);
    if (seen !== expected) mismatch(pin, $sformatf("%b", expected), $sformatf("%b", seen));
  endtask

  task automatic check_vector(string pin, logic [15:0] expected, logic [NE-1:0] seen);
    if (seen !== expected[NE-1:0])
      mismatch(pin, $sformatf("%h", expected[NE-1:0]), $sformatf("%h", seen));
  endtask

  // eng_done and eng_pass come from the testbench's engines; a mismatch there
  // means that the engines and the model's engines took different programs.
  task automatic check_pins();
    int e;
    while (expect_next + 1 < exp_cycle.size() && exp_cycle[expect_next+1] <= cycle) expect_next++;
    e = expect_next;
    compared_cycles++;
    check_vector("eng_start", exp_start[e], eng_start);
    check_vector("eng_done (engines)", exp_done[e], eng_done);
    check_vector("eng_pass (engines)", exp_pass[e], eng_pass);
    check_bit("sys_release", exp_bits[e][0], sys_release);
    check_bit("sys_hold_req", exp_bits[e][1], sys_hold_req);
    check_bit("done", exp_bits[e][2], done);
    check_bit("pass", exp_bits[e][3], pass);
    check_bit("fault_crit", exp_bits[e][4], fault_crit);
    check_bit("fault_noncrit", exp_bits[e][5], fault_noncrit);
    check_bit("irq", exp_bits[e][6], irq);
    check_bit("pready", exp_bits[e][7], pready);
  endtask

  task automatic check_access(int s);
    apb_checks++;
    // prdata carries nothing in a write's access cycle, so it is not compared
    if (stim_op[s] == ST_APBW) begin
      check_bit($sformatf("pslverr (write 0x%02h)", stim_addr[s][7:0]), stim_c[s][0], pslverr);
    end else begin
      check_bit($sformatf("pslverr (read 0x%02h)", stim_addr[s][7:0]), stim_c[s][0], pslverr);
      if (prdata !== stim_data[s])
        mismatch($sformatf("prdata (0x%02h)", stim_addr[s][7:0]), $sformatf("%h", stim_data[s]),
                 $sformatf("%h", prdata));
    end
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
      paddr   = stim_addr[s][AST_STC_ADDR_W-1:0];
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
      ST_RST:  rst_n = stim_a[s] != 0;
      ST_ERST: eng_rst_n = stim_a[s] != 0;
      ST_POR:  por_go = stim_a[s] != 0;
      ST_ACK:  sys_hold_ack = stim_a[s] != 0;
      ST_OWN: begin
        own_run[stim_a[s]] = stim_b[s];
        own_pass[stim_a[s]] = stim_c[s] != 0;
        own_toggle[stim_a[s]] = !own_toggle[stim_a[s]];
      end
      default: ;
    endcase
  endtask

  // Inputs change at the falling edge inside each cycle. The outputs are
  // sampled one time unit later, after the asynchronous resets and the read
  // data have settled, and hold that value until the rising edge.
  task automatic play();
    int line;
    line = 0;
    for (int t = 1; t <= end_cycle; t++) begin
      @(negedge clk);
      cycle = t;
      if (edges != cycle - 1) $fatal(1, "tb_stc: cycle %0d lost its count of edges", cycle);
      while (line < stim_op.size() && stim_cycle[line] == cycle) begin
        apply(line);
        line++;
      end
      drive_apb();
      #1;
      check_pins();
      if (apb_at.exists(cycle)) check_access(apb_at[cycle]);
      else if (prdata !== 32'd0)
        mismatch("prdata (no access)", "00000000", $sformatf("%h", prdata));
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
          "tb_stc: watchdog, edge %0d passed the last stimulus cycle %0d by %0d",
          edges,
          end_cycle,
          WATCHDOG_MARGIN
      );
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    for (int j = 0; j < NE; j++) own_run[j] = 0;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "tb_stc: +case_dir= is missing");
    read_stim();
    read_expect();

    // start state, before the reset
    repeat (8) #0;
    if ($isunknown(
            {eng_start, sys_release, sys_hold_req, done, pass, fault_crit, fault_noncrit, irq}
        ))
      $display("tb_stc: design outputs at time 0 unknown (four-state start)");
    else $display("tb_stc: design outputs at time 0 known (random start)");
    for (int s = 0; s < stim_op.size() && stim_cycle[s] == 1; s++) begin
      if (stim_op[s] == ST_RST) rst_n = stim_a[s] != 0;
      if (stim_op[s] == ST_ERST) eng_rst_n = stim_a[s] != 0;
    end
    if (exp_cycle[exp_cycle.size()-1] > end_cycle)
      $fatal(
          1,
          "tb_stc: expect.txt has a line for cycle %0d after the end cycle %0d",
          exp_cycle[exp_cycle.size()-1],
          end_cycle
      );

    play();

    $display("tb_stc: configuration %0d, %0d engines, %0d cycles compared, %0d accesses", CONFIG,
             NE, compared_cycles, apb_checks);
    $display("tb_stc: %0d mismatches", mismatches);
    if (mismatches == 0 && compared_cycles == end_cycle) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d mismatches in %0d cycles", mismatches, compared_cycles);
    end
  end

endmodule
