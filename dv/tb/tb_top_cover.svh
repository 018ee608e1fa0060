// ============================================================================
// tb_top_cover.svh : serial register ratios, ABORT cases and pop meets
// ============================================================================

  // --------------------------------------------------------------------------
  // Serial register commands at each tck period
  // --------------------------------------------------------------------------
  // The tck half period is a testbench setting (+tck_half), so this cover
  // point sits here and counts commands that reach the register bus.
  localparam integer TCK_RATIOS = 4;
  localparam int TCK_HALVES[TCK_RATIOS] = '{3, 7, 23, 61};

  int tck_ratio_hits[TCK_RATIOS];

  // A netlist has no tdr_grant, so gate-level runs leave this point out.
`ifndef AST_GATE_LEVEL
  for (genvar ratio = 0; ratio < TCK_RATIOS; ratio++) begin : g_tck_ratio
    cov_tdr_ratio :
    cover property (@(posedge clk) disable iff (!rst_n)
        u_dut.tdr_grant && tck_half == TCK_HALVES[ratio])
      tck_ratio_hits[ratio]++;
  end
`endif

  final begin
    for (int ratio = 0; ratio < TCK_RATIOS; ratio++)
      $display("cover cov_tdr_ratio[%0d] %0d", TCK_HALVES[ratio], tck_ratio_hits[ratio]);
  end

  // --------------------------------------------------------------------------
  // ABORT in each busy state
  // --------------------------------------------------------------------------
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_START_STOP = 32'h11;
  localparam logic [31:0] CTRL_START_RERUN = 32'h21;
  localparam int STOPPED_BIT = 3;
  localparam int WAIT_DRAIN_BIT = 4;
  localparam int ABORTED_BIT = 6;

  function automatic fault_t stuck_at(input int address, input int bit_index, input int value);
    fault_t fault;
    fault       = '{default: 0};
    fault.kind  = FAULT_SAF;
    fault.aaddr = address;
    fault.abit  = bit_index;
    fault.aval  = value;
    return fault;
  endfunction

  // waits for a STATUS bit while the run is busy
  task automatic wait_status_bit(input string label, input int bit_index);
    logic [31:0] status;
    forever begin
      apb_read(AST_REG_STATUS, status);
      if (status[bit_index]) break;
      if (!st_busy(status)) begin
        fail($sformatf("%s: run ended with STATUS %08h before bit %0d was set", label, status,
                       bit_index));
        break;
      end
    end
  endtask

  // STATUS, UNTESTED and the pins of a run ended by ABORT
  task automatic check_aborted(input string label);
    logic [31:0] status;
    logic [31:0] untested;
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    check(st_done(status) && !st_pass(status) && !st_busy(status) && status[ABORTED_BIT] &&
          !status[STOPPED_BIT] && !status[WAIT_DRAIN_BIT], $sformatf(
          "%s: STATUS %08h after ABORT", label, status));
    check(untested[7:0] == port_count_mask(), $sformatf("%s: UNTESTED %08h", label, untested));
    check(done === 1'b1 && pass === 1'b0, $sformatf("%s: done %b pass %b pins", label, done, pass));
  endtask

  // ABORT at edge x must release the group at x + Lg + 4 and end the run aborted
  task automatic abort_and_check(input string label);
    int x;
    int holds_before;
    int done_before;
    holds_before = holds.size();
    done_before  = done_rise_count;
    apb_write(AST_REG_CTRL, CTRL_ABORT);
    x = apb_edge;
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() == holds_before + 1, $sformatf("%s: %0d releases after ABORT", label,
                                                      holds.size() - holds_before));
    if (holds.size() > 0) begin
      $display("%s: ABORT at %0d, release at %0d, done at %0d", label, x, holds[$].r,
               done_rise_edge);
      check(holds[$].r == x + group_lat(0) + 4, $sformatf(
            "%s: release at %0d, expected ABORT edge %0d + Lg %0d + 4", label, holds[$].r, x,
            group_lat(0)));
      check(done_rise_edge == holds[$].r, $sformatf(
            "%s: DONE rose at %0d, release at %0d", label, done_rise_edge, holds[$].r));
    end
    check_aborted(label);
  endtask

  task automatic abort_setup(input int ack_mode_value);
    exp_active = 1'b0;
    abort_x    = -1;
    set_acks(ack_mode_value, 0);
    reset_block(1'b0, 1);
  endtask

  task automatic test_abort_states();
    logic [31:0] program_entries[16];
    int          ops_before;
    check(AST_NUM_PORTS == 1, $sformatf("abort_states is built for one port, cluster %0d", CLUSTER));

    // waiting for a grant that never comes
    for (int p = 0; p < NP; p++) case_faults[p].delete();
    abort_setup(ACK_NEVER);
    apb_write(AST_REG_GRANT_TIMEOUT, 32'd0);
    apb_write(AST_REG_CTRL, 32'h1);
    repeat (40) @(posedge clk);
    check(!grp_granted[0], "abort in wait: group granted with hold_ack low");
    abort_and_check("abort in wait");

    // STOPPED after the first failing read
    case_faults[0].push_back(stuck_at(5, 2, 1));
    abort_setup(ACK_ALWAYS);
    apb_write(AST_REG_CTRL, CTRL_START_STOP);
    wait_status_bit("abort when stopped", STOPPED_BIT);
    abort_and_check("abort when stopped");

    // WAIT_DRAIN after an overflow, the FIFO left full
    case_faults[0].delete();
    for (int address = 0; address < port_words(0); address++)
      case_faults[0].push_back(stuck_at(address, 3, 1));
    abort_setup(ACK_ALWAYS);
    apb_write(AST_REG_CTRL, CTRL_START_RERUN);
    wait_status_bit("abort in drain", WAIT_DRAIN_BIT);
    abort_and_check("abort in drain");

    // inside the longest pause
    case_faults[0].delete();
    abort_setup(ACK_ALWAYS);
    program_entries    = '{default: 32'hC000_0000};
    program_entries[0] = 32'h0000_0000;
    program_entries[1] = 32'h8000_0000;
    program_entries[2] = 32'h0000_0002;
    apb_write(AST_REG_PAUSE0, 32'hFFFF_FFFF);
    write_program(program_entries);
    mem_op_edges[0].delete();
    apb_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    wait_edge(grp_g[0] + port_words(0) + 200);
    ops_before = mem_op_edges[0].size();
    check(ops_before == port_words(0), $sformatf(
          "abort in pause: %0d memory ops before the pause ends, expected the %0d writes",
          ops_before, port_words(0)));
    abort_and_check("abort in pause");
    check(mem_op_edges[0].size() == ops_before, $sformatf(
          "abort in pause: %0d memory ops after ABORT", mem_op_edges[0].size() - ops_before));
  endtask

  // --------------------------------------------------------------------------
  // ABORT at each edge of a pause
  // --------------------------------------------------------------------------
  // The ABORT is written at each edge from the one that takes the pause to the
  // one where the next op loads stage I. That op still issues and no later one
  // does. A checked run of the same program follows each ABORT without reset.
  localparam int ABORT_PAUSE_MAX = 3;
  localparam int FOLLOW_PAUSES = 6;
  localparam int FOLLOW_PAUSE[FOLLOW_PAUSES] = '{1, 300, 2, 64, 3, 255};

  // ABORT with its access edge at x
  task automatic abort_at_edge(input string label, input int x, input int ops_expected);
    int holds_before;
    int done_before;
    int release_edge;
    holds_before = holds.size();
    done_before  = done_rise_count;
    release_edge = x + group_lat(0) + 4;
    wait_edge(x - 2);
    apb_write(AST_REG_CTRL, CTRL_ABORT);
    abort_x = apb_edge;
    check(apb_edge == x, $sformatf("%s: ABORT at %0d, expected at %0d", label, apb_edge, x));
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() == holds_before + 1, $sformatf("%s: %0d releases after ABORT", label,
                                                      holds.size() - holds_before));
    if (holds.size() == holds_before + 1)
      check(holds[$].r == release_edge, $sformatf(
            "%s: release at %0d, expected ABORT edge %0d + Lg %0d + 4 = %0d", label, holds[$].r,
            x, group_lat(0), release_edge));
    check(done_rise_edge == release_edge, $sformatf(
          "%s: DONE rose at %0d, expected %0d", label, done_rise_edge, release_edge));
    check(mem_op_edges[0].size() == ops_expected, $sformatf(
          "%s: %0d memory ops, expected %0d", label, mem_op_edges[0].size(), ops_expected));
    if (mem_op_edges[0].size() > 0)
      check(mem_op_edges[0][$] <= x + 2, $sformatf(
            "%s: memory op at %0d, after the op of the ABORT edge %0d", label, mem_op_edges[0][$],
            x));
    check_aborted(label);
  endtask

  // checked run after an ABORT
  task automatic follow_run(input string label, input logic [31:0] entries[16], input bit lead,
                            input int pause_cycles);
    int words;
    int ops;
    int last_release;
    words = port_words(0);
    abort_x = -1;
    apb_write(AST_REG_PAUSE0, pause_cycles);
    model_program(entries, pause_cycles, 1);
    ops = program_ops(0);
    check(ops == 2 * words, $sformatf(
          "%s: model has %0d ops, expected %0d", label, ops, 2 * words));
    exp_active = 1'b1;
    mem_op_edges[0].delete();
    run_and_check(label, 0, last_release);
    check(last_release == holds[$].g + ops + pause_cycles + group_lat(0) + 4, $sformatf(
          "%s: release at %0d, grant at %0d, expected g + K %0d + P %0d + Lg %0d + 4", label,
          last_release, holds[$].g, ops, pause_cycles, group_lat(0)));
    check(mem_op_edges[0].size() == ops, $sformatf(
          "%s: %0d memory ops, expected %0d", label, mem_op_edges[0].size(), ops));
    if (mem_op_edges[0].size() == ops) begin
      if (lead) begin
        check(mem_op_edges[0][0] == holds[$].g + 3 + pause_cycles, $sformatf(
              "%s: first op at %0d, expected grant %0d + 3 + P %0d", label, mem_op_edges[0][0],
              holds[$].g, pause_cycles));
      end else begin
        check(mem_op_edges[0][0] == holds[$].g + 3, $sformatf(
              "%s: first op at %0d, expected grant %0d + 3", label, mem_op_edges[0][0],
              holds[$].g));
        check(mem_op_edges[0][words] - mem_op_edges[0][words-1] == pause_cycles + 1, $sformatf(
              "%s: ops around the pause %0d edges apart, expected %0d", label,
              mem_op_edges[0][words] - mem_op_edges[0][words-1], pause_cycles + 1));
      end
    end
  endtask

  task automatic test_abort_pause_edges();
    logic [31:0] entries[16];
    string       label;
    int          words;
    int          runs;
    int          s;
    int          g;
    int          x;
    int          ops_expected;
    check(AST_NUM_PORTS == 1, $sformatf(
          "abort_pause_edges is built for one port, cluster %0d", CLUSTER));
    words = port_words(0);
    runs  = 0;
    abort_setup(ACK_ALWAYS);
    apb_write(AST_REG_PORT_EN, 32'h1);
    for (int lead = 0; lead < 2; lead++) begin
      entries = '{default: 32'hC000_0000};
      if (lead) begin
        entries[0] = 32'h8000_0000;
        entries[1] = 32'h0000_0000;
        entries[2] = 32'h0000_0002;
      end else begin
        entries[0] = 32'h0000_0000;
        entries[1] = 32'h8000_0000;
        entries[2] = 32'h0000_0002;
      end
      write_program(entries);
      for (int p = 1; p <= ABORT_PAUSE_MAX; p++) begin
        for (int k = 0; k <= p; k++) begin
          label = $sformatf("%s pause %0d, ABORT at pause edge %0d", lead ? "leading" : "inner",
                            p, k);
          abort_x = -1;
          apb_write(AST_REG_PAUSE0, p);
          model_program(entries, p, 1);
          exp_active = 1'b1;
          mem_op_edges[0].delete();
          @(posedge clk);
          apb_write(AST_REG_CTRL, 32'h1);
          // grant one edge after hold_req, as hold_ack is already high
          s = start_edge_after(apb_edge);
          g = s + 1;
          x = lead ? g + 1 + k : g + words + 1 + k;
          ops_expected = (lead ? 0 : words) + ((k == p) ? 1 : 0);
          abort_at_edge(label, x, ops_expected);
          if (holds.size() > 0) begin
            $display("%s: hold %0d grant %0d ABORT %0d release %0d", label, holds[$].h,
                     holds[$].g, x, holds[$].r);
            check(holds[$].h == s && holds[$].g == g, $sformatf(
                  "%s: hold at %0d and grant at %0d, expected %0d and %0d", label, holds[$].h,
                  holds[$].g, s, g));
          end
          follow_run($sformatf("%s, next run with pause %0d", label,
                               FOLLOW_PAUSE[runs%FOLLOW_PAUSES]), entries, lead[0],
                     FOLLOW_PAUSE[runs%FOLLOW_PAUSES]);
          runs++;
        end
      end
    end
    $display("abort_pause_edges: %0d ABORTs, each followed by a checked run", runs);
  endtask

  // --------------------------------------------------------------------------
  // FAIL_POP at the edge of a push
  // --------------------------------------------------------------------------
  // Every read of the case fails, one record a read. The first pop meets the
  // push of read 2, the second meets the push of read 18 with the FIFO full,
  // where the pop must free no slot, so read 18 is dropped and no later record
  // is stored in normal mode. Expected records come from the case's model log.
  localparam int POP_FIRST_READ = 2;
  localparam int POP_FULL_READ = 18;

  bit pop_track = 1'b0;
  int pop_read_edges[$];

  always @(posedge clk) begin
    if (pop_track && mem_req[0] === 1'b1 && mem_we[0] === 1'b0) pop_read_edges.push_back(edge_n);
  end

  // pops so that the access completes at the stage F edge of the given read
  task automatic pop_at_read(input string label, input int read_number);
    int record_edge;
    while (pop_read_edges.size() < read_number) @(posedge clk);
    record_edge = pop_read_edges[read_number-1] + 2 + group_lat(0);
    wait_edge(record_edge - 2);
    apb_write(AST_REG_FAIL_POP, 32'h1);
    check(apb_edge == record_edge, $sformatf(
          "%s: pop at edge %0d, the record of read %0d is stored at %0d", label, apb_edge,
          read_number, record_edge));
  endtask

  task automatic test_pop_meet(input string path);
    logic [31:0] status;
    logic [31:0] resume_lo;
    logic [31:0] resume_hi;
    logic [42:0] resume;
    int          done_before;
    rc_load_expected(path);
    rc_load_stimulus(path);
    rc_seen.delete();
    check(AST_NUM_PORTS == 1 && rc_expected.size() > POP_FULL_READ, $sformatf(
          "pop_meet: %0d expected records on cluster %0d", rc_expected.size(), CLUSTER));
    exp_active = 1'b0;
    reset_block(1'b0, 1);
    foreach (rc_reg_offset[i]) apb_write(rc_reg_offset[i], rc_reg_value[i]);
    pop_read_edges.delete();
    pop_track   = 1'b1;
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h1);
    pop_at_read("pop_meet first pop", POP_FIRST_READ);
    pop_at_read("pop_meet full pop", POP_FULL_READ);
    wait_done_rise(done_before);
    pop_track = 1'b0;

    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_RESUME_LO, resume_lo);
    apb_read(AST_REG_RESUME_HI, resume_hi);
    resume = {resume_hi[7:0], resume_lo, resume_hi[10:8]};
    $display("pop_meet: STATUS %08h RESUME %0h:%0d valid %0d", status, {resume_hi[7:0], resume_lo},
             resume_hi[10:8], resume_hi[16]);
    check(status[20:16] == POP_FULL_READ - 3, $sformatf(
          "pop_meet: FIFO_COUNT %0d, expected %0d", status[20:16], POP_FULL_READ - 3));
    check(status[5], $sformatf("pop_meet: STATUS %08h without OVERFLOW", status));
    check(resume_hi[16] && resume == record_position(rc_expected[POP_FULL_READ-1]), $sformatf(
          "pop_meet: RESUME %0h, expected the dropped record '%s'", resume,
          record_text(rc_expected[POP_FULL_READ-1])));

    // the two popped records are skipped, the rest must follow in order
    rc_seen.push_back(rc_expected[0]);
    rc_seen.push_back(rc_expected[1]);
    rc_drain("pop_meet");
    check(rc_seen.size() == POP_FULL_READ - 1, $sformatf(
          "pop_meet: %0d records in the log, expected %0d", rc_seen.size(), POP_FULL_READ - 1));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  function automatic bit is_cover_test(input string name);
    return name == "abort_states" || name == "abort_pause_edges" || name == "pop_meet";
  endfunction

  task automatic run_cover_test(input string name);
    if (name == "abort_states") test_abort_states();
    else if (name == "abort_pause_edges") test_abort_pause_edges();
    else if (name == "pop_meet") test_pop_meet("dv/tests/cases/a4_allreads_stop");
    else $fatal(1, "unknown test %s", name);
  endtask
