// ============================================================================
// tb_top_features.svh : transparent, counter and serial register tests
// ============================================================================
// Included inside tb_top after the case runner.

  // --------------------------------------------------------------------------
  // Signature register
  // --------------------------------------------------------------------------
  localparam logic [DW-1:0] MISR_POLY = (72'd1 << 66) | (72'd1 << 25) | (72'd1 << 19) | 72'd1;

  function automatic logic [DW-1:0] misr_forward(input logic [DW-1:0] state,
                                                 input logic [DW-1:0] word);
    return {state[DW-2:0], 1'b0} ^ (state[DW-1] ? MISR_POLY : '0) ^ word;
  endfunction

  function automatic logic [DW-1:0] misr_inverse(input logic [DW-1:0] state,
                                                 input logic [DW-1:0] word);
    logic [DW-1:0] shifted;
    logic [DW-1:0] unfolded;
    shifted  = state ^ word;
    unfolded = shifted ^ (shifted[0] ? MISR_POLY : '0);
    return {shifted[0], unfolded[DW-1:1]};
  endfunction

  // --------------------------------------------------------------------------
  // Transparent March C- and its expected result
  // --------------------------------------------------------------------------
  localparam integer TR_ELEMENTS = 5;
  localparam integer TR_K = 9;
  localparam integer TR_LAG = 8;
  int tr_rom [TR_ELEMENTS] = '{4, 5, 4, 5, 2};
  bit tr_down[TR_ELEMENTS] = '{0, 0, 1, 1, 0};
  bit tr_pol [TR_ELEMENTS] = '{0, 1, 0, 1, 0};
  bit tr_wr  [TR_ELEMENTS] = '{1, 1, 1, 1, 0};

  typedef struct {
    int            entry;
    logic [DW-1:0] bits;
    int            op_number;
  } tr_record_t;

  tr_record_t    tr_exp_records[$];
  logic [DW-1:0] tr_exp_misr;

  // up visit offset; -1 where the order is not computed here
  function automatic int slice_offset(input int order, input int size, input int i);
    case (order)
      0: return i;
      2: return (i % 2 == 0) ? i / 2 : size - 1 - (i - 1) / 2;
      4: return i ^ (i >> 1);
      default: return -1;
    endcase
  endfunction

  function automatic void tr_program(input int order, output logic [31:0] entries[16]);
    entries = '{default: 32'hC000_0000};
    for (int e = 0; e < TR_ELEMENTS; e++)
    entries[e] = 32'(tr_rom[e]) | (32'(tr_down[e]) << 5) | (32'(order) << 8);
  endfunction

  // content[] holds the slice before the run; a stuck cell forces its bit on every read
  function automatic void tr_expect(input logic [DW-1:0] content[$], input int order, input int size,
                                    input int width, input int stuck_offset, input int stuck_bit,
                                    input bit stuck_value);
    logic [DW-1:0] ones;
    logic [DW-1:0] predicted[2];
    logic [DW-1:0] state;
    int            start;
    // The testbench has no automaton order. A fault-free slice gives equal
    // signatures in any order, so no record is expected here. Faults in that
    // order are predicted by the reference model in the case tests.
    if (slice_offset(order, size, 0) < 0) begin
      if (stuck_offset >= 0) fail("tr_expect: a planted fault with the automaton order");
      tr_exp_records.delete();
      tr_exp_misr = '0;
      return;
    end
    ones = width_ones(width);
    predicted[0] = '0;
    predicted[1] = '0;
    for (int i = 0; i < size; i++) begin
      int offset;
      offset = slice_offset(order, size, i);
      predicted[0] = misr_forward(predicted[0], content[offset]);
      predicted[1] = misr_forward(predicted[1], content[offset] ^ ones);
    end
    tr_exp_records.delete();
    start = size;
    for (int e = 0; e < TR_ELEMENTS; e++) begin
      int last_read;
      state = tr_down[e] ? predicted[tr_pol[e]] : '0;
      for (int j = 0; j < size; j++) begin
        int i;
        int offset;
        logic [DW-1:0] word;
        i = tr_down[e] ? size - 1 - j : j;
        offset = slice_offset(order, size, i);
        word = content[offset] ^ (tr_pol[e] ? ones : '0);
        if (offset == stuck_offset) word[stuck_bit] = stuck_value;
        state = tr_down[e] ? misr_inverse(state, word) : misr_forward(state, word);
      end
      last_read = tr_wr[e] ? start + 2 * size - TR_LAG - 1 : start + size - 1;
      if (state != (tr_down[e] ? '0 : predicted[tr_pol[e]])) begin
        tr_record_t record;
        record.entry = e;
        record.bits = state ^ (tr_down[e] ? '0 : predicted[tr_pol[e]]);
        record.op_number = last_read;
        tr_exp_records.push_back(record);
      end
      start += tr_wr[e] ? 2 * size : size;
    end
    tr_exp_misr = state;
  endfunction

  // --------------------------------------------------------------------------
  // Memory content snapshots
  // --------------------------------------------------------------------------
  task automatic snapshot(input int p, output logic [DW-1:0] words[$]);
    content_port = p;
    content_req++;
    wait (content_ack == content_req);
    words = content_words;
  endtask

  // content of every port around a case run
  logic [DW-1:0] case_content_before[NP][$];

  task automatic take_case_content();
    logic [DW-1:0] words[$];
    for (int p = 0; p < AST_NUM_PORTS; p++) begin
      snapshot(p, words);
      case_content_before[p] = words;
    end
  endtask

  task automatic check_case_content(input string path);
    logic [DW-1:0] words[$];
    int            changed;
    int            compared;
    changed  = 0;
    compared = 0;
    for (int p = 0; p < AST_NUM_PORTS; p++) begin
      snapshot(p, words);
      check(words.size() == case_content_before[p].size(), $sformatf(
            "case %s: port %0d content of %0d words, %0d before the run", path, p, words.size(),
            case_content_before[p].size()));
      for (int a = 0; a < words.size() && a < case_content_before[p].size(); a++) begin
        compared++;
        if (words[a] !== case_content_before[p][a]) begin
          changed++;
          if (changed <= 4)
            fail($sformatf("case %s: port %0d address %0h holds %018h, before the run %018h", path, p,
                           a, words[a], case_content_before[p][a]));
        end
      end
    end
    check(compared > 0, $sformatf("case %s: no content compared", path));
    $display("case %s: %0d words compared after the run, %0d changed", path, compared, changed);
  endtask

  task automatic read_misr(output logic [DW-1:0] value);
    logic [31:0] word[3];
    apb_read(AST_REG_MISR0, word[0]);
    apb_read(AST_REG_MISR1, word[1]);
    apb_read(AST_REG_MISR2, word[2]);
    value = {word[2][7:0], word[1], word[0]};
  endtask

  task automatic read_record(output logic [31:0] info, output logic [31:0] address,
                             output logic [DW-1:0] bits, output logic [39:0] number);
    logic [31:0] word[5];
    apb_read(AST_REG_FAIL_INFO, info);
    apb_read(AST_REG_FAIL_ADDR, address);
    apb_read(AST_REG_FAIL_BITS0, word[0]);
    apb_read(AST_REG_FAIL_BITS1, word[1]);
    apb_read(AST_REG_FAIL_BITS2, word[2]);
    apb_read(AST_REG_FAIL_POS_LO, word[3]);
    apb_read(AST_REG_FAIL_POS_HI, word[4]);
    bits   = {word[2][7:0], word[1], word[0]};
    number = {word[4][7:0], word[3]};
  endtask

  // --------------------------------------------------------------------------
  // One transparent run on random content, checked against the expectation
  // --------------------------------------------------------------------------
  typedef struct {
    int  port;
    int  code;
    int  order;
    int  seed;
    int  stuck_offset;
    int  stuck_bit;
    bit  stuck_value;
    int  abort_after;
    int  func_after;
    int  grant_delay;
  } tr_setup_t;

  function automatic tr_setup_t tr_default(input int port, input int code, input int order);
    tr_setup_t setup;
    setup.port = port;
    setup.code = code;
    setup.order = order;
    setup.seed = 1000 + 17 * code + order;
    setup.stuck_offset = -1;
    setup.stuck_bit = 0;
    setup.stuck_value = 0;
    setup.abort_after = -1;
    setup.func_after = -1;
    setup.grant_delay = -1;
    return setup;
  endfunction

  task automatic tr_run(input string label, input tr_setup_t setup);
    logic [  31:0] entries      [16];
    logic [DW-1:0] old_words       [$];
    logic [DW-1:0] new_words        [$];
    logic [DW-1:0] slice        [$];
    logic [DW-1:0] misr;
    logic [  31:0] value;
    logic [  31:0] status;
    logic [  31:0] info;
    logic [  31:0] address;
    logic [DW-1:0] bits;
    logic [  39:0] number;
    int            p;
    int            size;
    int            words;
    int            base;
    int            next_base;
    int            lg;
    int            done_before;
    int            first_op;
    int            window;
    int            changed;
    int            outside;
    int            records;
    bit            stuck;

    p     = setup.port;
    size  = 16 << setup.code;
    words = port_words(p);
    lg    = group_lat(port_group(p));
    base  = (2 * size <= words) ? size : 0;
    stuck = setup.stuck_offset >= 0;
    if (size > words) begin
      fail($sformatf("%s: S %0d needs a port of at least %0d words, port %0d of cluster %0d has %0d",
                     label, size, size, p, CLUSTER, words));
      return;
    end

    for (int q = 0; q < NP; q++) begin
      case_faults[q].delete();
      case_word_addr[q].delete();
      case_word_value[q].delete();
    end
    if (stuck) begin
      fault_t fault;
      fault = '{default: 0};
      fault.kind = FAULT_SAF;
      fault.aaddr = base + setup.stuck_offset;
      fault.abit = setup.stuck_bit;
      fault.aval = setup.stuck_value;
      case_faults[p].push_back(fault);
    end
    set_acks(ACK_ALWAYS, 0);
    if (setup.grant_delay >= 0) begin
      ack_mode[p]  = ACK_DELAY;
      ack_delay[p] = setup.grant_delay;
    end
    exp_active = 1'b0;
    reset_block(1'b1, setup.seed);
    tr_program(setup.order, entries);
    write_program(entries);
    apb_write(AST_REG_TR_CTRL, (setup.code << 4) | p);
    // low bits of TR_BASE are ignored
    apb_write(AST_REG_TR_BASE, base | (size / 2 + 1));
    apb_read(AST_REG_TR_BASE, value);
    check(value == base, $sformatf("%s: TR_BASE reads %0h, expected %0h", label, value, base));
    snapshot(p, old_words);
    for (int i = 0; i < size; i++) slice.push_back(old_words[base+i]);
    tr_expect(slice, setup.order, size, port_width(p), setup.stuck_offset, setup.stuck_bit,
              setup.stuck_value);

    first_op = mem_op_edges[p].size();
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h41);
    if (setup.abort_after >= 0) begin
      if (setup.grant_delay >= 0) wait_edge(apb_edge + setup.abort_after);
      else begin
        wait_grant(port_group(p));
        wait_edge(grp_g[port_group(p)] + setup.abort_after);
      end
      apb_write(AST_REG_CTRL, 32'h2);
      abort_x = apb_edge;
    end
    if (setup.func_after >= 0) begin
      wait_grant(port_group(p));
      wait_edge(grp_g[port_group(p)] + setup.func_after);
      func_write(p, base + 1, {DW{1'b1}}, {DW{1'b1}});
    end
    wait_done_rise(done_before);
    @(posedge clk);

    // hold window
    check(holds.size() > 0 && holds[$].granted || setup.grant_delay >= 0,
          $sformatf("%s: no granted hold", label));
    window = holds[$].r - holds[$].g;
    apb_read(AST_REG_TR_WINDOW, value);
    $display("%s: S %0d order %0d Lg %0d: hold %0d grant %0d release %0d, r - g %0d, TR_WINDOW %0d, bound (k+1)*S+16 = %0d",
             label, size, setup.order, lg, holds[$].h, holds[$].g, holds[$].r, window, value,
             (TR_K + 1) * size + 16);
    if (setup.grant_delay >= 0 && setup.abort_after >= 0) begin
      check(!holds[$].granted, $sformatf("%s: hold was granted before the ABORT", label));
      check(holds[$].r == abort_x + lg + 4, $sformatf(
            "%s: release at %0d, ABORT before the grant at %0d", label, holds[$].r, abort_x));
      apb_read(AST_REG_STATUS, status);
      check(status[6] && st_done(status) && !st_pass(status), $sformatf(
            "%s: STATUS %08h after ABORT before the grant", label, status));
      abort_x = -1;
      return;
    end
    check(window == size + TR_K * size + lg + 4, $sformatf(
          "%s: r - g %0d, expected S + k*S + Lg + 4 = %0d", label, window,
          size + TR_K * size + lg + 4));
    check(value == window, $sformatf("%s: TR_WINDOW %0d, r - g %0d", label, value, window));
    check(value <= (TR_K + 1) * size + 16, $sformatf("%s: TR_WINDOW above the bound", label));
    for (int q = 0; q < AST_NUM_PORTS; q++)
    if (q != p) check(holds[$].group != port_group(q) || !tm_flag[q],
                      $sformatf("%s: port %0d held", label, q));

    // memory ops of the run
    outside = 0;
    for (int i = first_op; i < mem_op_edges[p].size(); i++)
    if (mem_op_edges[p][i] <= holds[$].g || mem_op_edges[p][i] > holds[$].r) outside++;
    check(mem_op_edges[p].size() - first_op - outside == (TR_K + 1) * size, $sformatf(
          "%s: %0d memory ops in the hold, expected %0d", label,
          mem_op_edges[p].size() - first_op - outside, (TR_K + 1) * size));

    // status and signature
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_TR_STATUS, value);
    check(st_done(status) && !st_busy(status) && st_err(status) == 0,
          $sformatf("%s: STATUS %08h", label, status));
    check(value[0] == (tr_exp_records.size() != 0), $sformatf(
          "%s: TR_STATUS %08h, expected MISMATCH %0d", label, value, tr_exp_records.size() != 0));
    check(value[1] == (setup.abort_after >= 0), $sformatf(
          "%s: TR_STATUS %08h, expected ABORT_HELD %0d", label, value, setup.abort_after >= 0));
    if (setup.abort_after < 0)
      check(st_pass(status) == (tr_exp_records.size() == 0) && status[7] == (tr_exp_records.size() != 0),
            $sformatf("%s: STATUS %08h, PASS or FAIL_SEEN wrong", label, status));
    else $display("%s: STATUS %08h after a held ABORT (ABORTED %0d PASS %0d)", label, status,
                  status[6], status[2]);
    apb_read(AST_REG_TR_BASE, value);
    next_base = (base + 2 * size <= words) ? base + size : 0;
    check(value == next_base, $sformatf(
          "%s: TR_BASE %0h after the run, expected %0h", label, value, next_base));
    read_misr(misr);
    if (slice_offset(setup.order, size, 0) >= 0)
      check(misr == tr_exp_misr, $sformatf("%s: MISR %018h, expected %018h", label, misr, tr_exp_misr));
    else $display("%s: MISR %018h (automaton order, not computed by the testbench)", label, misr);

    // fail records
    records = 0;
    forever begin
      apb_read(AST_REG_STATUS, status);
      if (status[20:16] == 0) break;
      read_record(info, address, bits, number);
      if (records < tr_exp_records.size() && slice_offset(setup.order, size, 0) >= 0) begin
        tr_record_t record;
        record = tr_exp_records[records];
        check(info[2:0] == p && address[15:0] == base && info[7:4] == record.entry &&
              info[10:8] == 0 && info[15:12] == 0 && info[20:16] == 0 && bits == record.bits &&
              number == record.op_number, $sformatf(
              "%s: record %0d port %0d addr %0h entry %0d op %0d loops %0d %0d bits %018h opnum %0h, expected port %0d addr %0h entry %0d bits %018h opnum %0h",
              label, records, info[2:0], address[15:0], info[7:4], info[10:8], info[15:12],
              info[20:16], bits, number, p, base, record.entry, record.bits, record.op_number));
      end
      records++;
      apb_write(AST_REG_FAIL_POP, 32'h1);
    end
    check(records == tr_exp_records.size(), $sformatf(
          "%s: %0d fail records, expected %0d", label, records, tr_exp_records.size()));

    // content afterwards
    snapshot(p, new_words);
    changed = 0;
    for (int a = 0; a < words; a++) begin
      logic [DW-1:0] expected;
      expected = old_words[a];
      if (new_words[a] !== expected) begin
        changed++;
        if (changed <= 4)
          fail($sformatf("%s: address %0h holds %018h, before the run %018h", label, a, new_words[a],
                         old_words[a]));
      end
    end
    $display("%s: %0d words changed by the run, %0d fail records, MISR %018h", label, changed,
             records, misr);
    abort_x = -1;
  endtask

  task automatic test_tr_keep(input int code, input int lat);
    int port;
    port = -1;
    for (int q = AST_NUM_PORTS - 1; q >= 0; q--)
    if (group_lat(port_group(q)) == lat && port_words(q) >= (16 << code)) port = q;
    if (port < 0) begin
      fail($sformatf("tr_keep: cluster %0d has no port of Lg %0d with %0d words", CLUSTER, lat,
                     16 << code));
      return;
    end
    for (int k = 0; k < 4; k++) begin
      int order;
      order = (k == 0) ? 0 : (k == 1) ? 2 : (k == 2) ? 4 : 5;
      tr_run($sformatf("tr_keep order %0d", order), tr_default(port, code, order));
    end
  endtask

  task automatic test_tr_saf();
    tr_setup_t setup;
    setup = tr_default(0, 1, 0);
    setup.stuck_offset = 11;
    setup.stuck_bit = 5;
    setup.stuck_value = 0;
    tr_run("tr_saf stuck-at-0", setup);
    setup = tr_default(0, 1, 4);
    setup.stuck_offset = 30;
    setup.stuck_bit = 2;
    setup.stuck_value = 1;
    setup.seed = 77;
    tr_run("tr_saf stuck-at-1 Gray", setup);
  endtask

  task automatic test_tr_func();
    tr_setup_t   setup;
    logic [31:0] value;
    setup = tr_default(0, 1, 0);
    setup.func_after = 2 * 32 + 5;
    tr_run("tr_func", setup);
    apb_read(AST_REG_BLOCKED, value);
    check(value == 32'h1, $sformatf("tr_func: BLOCKED %08h, expected 1", value));
    // the master repeats its access after the release
    func_write(0, 32 + 1, 72'hA5_5A5A_A5A5_0F0F_F0F0, {DW{1'b1}});
    func_check(0, 32 + 1, 72'hA5_5A5A_A5A5_0F0F_F0F0, "tr_func after release");
  endtask

  task automatic test_tr_abort();
    tr_setup_t setup;
    setup = tr_default(0, 1, 0);
    setup.abort_after = 32 + 40;
    tr_run("tr_abort mid-march", setup);
    setup = tr_default(0, 1, 2);
    setup.abort_after = 3;
    setup.grant_delay = 20;
    tr_run("tr_abort before grant", setup);
  endtask

  task automatic test_tr_reset();
    logic [  31:0] entries[16];
    logic [  31:0] value;
    logic [DW-1:0] data;
    set_acks(ACK_ALWAYS, 0);
    for (int q = 0; q < NP; q++) case_faults[q].delete();
    reset_block(1'b1, 5);
    tr_program(0, entries);
    write_program(entries);
    apb_write(AST_REG_TR_CTRL, 32'h10);
    apb_write(AST_REG_TR_BASE, 32'h20);
    apb_write(AST_REG_CTRL, 32'h41);
    wait_grant(0);
    wait_edge(grp_g[0] + 100);
    #2;
    rst_n = 1'b0;
    #1;
    check(hold_req === '0, "tr_reset: hold_req high during reset");
    check(pready === 1'b0, "tr_reset: pready high during reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    // first cycle out of reset: functional access and a register read
    fork
      func_write(0, 3, 72'h3C, {DW{1'b1}});
      apb_read(AST_REG_TR_STATUS, value);
    join
    check(value == 0, $sformatf("tr_reset: TR_STATUS %08h after reset", value));
    func_check(0, 3, 72'h3C, "tr_reset after reset");
    apb_read(AST_REG_TR_BASE, value);
    check(value == 0, $sformatf("tr_reset: TR_BASE %08h after reset", value));
    apb_read(AST_REG_TR_WINDOW, value);
    check(value == 0, $sformatf("tr_reset: TR_WINDOW %08h after reset", value));
    apb_read(AST_REG_STATUS, value);
    check(value == 0, $sformatf("tr_reset: STATUS %08h after reset", value));
    apb_read(AST_REG_ORDER0, value);
    check(value == power_on_program[0], $sformatf("tr_reset: ORDER0 %08h after reset", value));
    repeat (20) @(posedge clk);
    check(hold_req === '0, "tr_reset: hold_req after reset");
  endtask

  // --------------------------------------------------------------------------
  // Serial test data register driven as a TAP controller would
  // --------------------------------------------------------------------------
  localparam integer TDR_LEN = 44;
  localparam integer TDR_VALID = 32;
  localparam integer TDR_NOT_READY = 33;
  localparam integer TDR_OVERRUN = 34;
  localparam integer TDR_CORE_RESET = 35;
  localparam integer TDR_ERROR = 36;
  localparam integer TDR_CMD = 43;
  localparam integer CLK_PERIOD = 10;
  localparam integer CLK_FIRST_RISE = 5;

  logic [TDR_LEN-1:0] tdr_captured;
  int                 tdr_overruns = 0;
  int                 tdr_core_resets = 0;
  int                 tdr_poll_limit = 400;
  int                 tdr_reset_events = 0;
  bit                 tdr_ready_known = 1'b0;
  bit                 tdr_only = 1'b0;
  longint             tdr_update_time = 0;
  longint             tdr_command_time = 0;
  int                 hold_rise_edges[$];

  // a reset on either side sends the tester back to NOT_READY polling
  always @(negedge rst_n or negedge trst_n) begin
    tdr_reset_events++;
    tdr_ready_known = 1'b0;
  end

  always @(posedge clk) begin
    if (tdr_only && psel === 1'b1) fail("APB selected during a flow that must use only the TDR");
  end

  // Every hold_req rise of port 0 as the index of the edge that raised it. It is taken from the
  // pin itself, because an rst_n within the cycle drops hold_req before the next edge samples it.
  always @(posedge hold_req[0]) begin
    hold_rise_edges.push_back(int'(($time - CLK_FIRST_RISE) / CLK_PERIOD));
  end

  // clk rises at CLK_FIRST_RISE + CLK_PERIOD * index; an edge at time t itself is not after t
  function automatic int first_edge_after(input longint t);
    if (t < CLK_FIRST_RISE) return 0;
    return int'((t - CLK_FIRST_RISE) / CLK_PERIOD) + 1;
  endfunction

  function automatic longint edge_time(input int index);
    return CLK_FIRST_RISE + longint'(CLK_PERIOD) * index;
  endfunction

  // A command's request toggles at the tck edge after its Update-DR, and the
  // clk side's edges count from that issue edge.
  function automatic longint issue_time(input longint update_time);
    return update_time + 2 * tck_half;
  endfunction

  function automatic int first_edge_after_issue(input longint update_time);
    return first_edge_after(issue_time(update_time));
  endfunction

  task automatic tdr_scan(input logic [TDR_LEN-1:0] value, output logic [TDR_LEN-1:0] captured);
    int resets_before;
    @(negedge tck);
    tdr_sel     = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    resets_before = tdr_reset_events;
    tdr_capture = 1'b0;
    tdr_shift   = 1'b1;
    for (int i = 0; i < TDR_LEN; i++) begin
      tdi = value[i];
      captured[i] = tdo;
      @(negedge tck);
    end
    // Exit1-DR, Update-DR, Run-Test/Idle
    tdr_shift = 1'b0;
    @(negedge tck);
    tdr_update = 1'b1;
    @(posedge tck);
    tdr_update_time = $time;
    @(negedge tck);
    tdr_update = 1'b0;
    tdi = 1'b0;
    tdr_captured = captured;
    if (captured[TDR_OVERRUN]) tdr_overruns++;
    if (captured[TDR_CORE_RESET]) tdr_core_resets++;
    if (tdr_reset_events == resets_before)
      tdr_ready_known = !value[TDR_CMD] && !captured[TDR_NOT_READY];
  endtask

  function automatic logic [TDR_LEN-1:0] tdr_command(input bit write, input logic [11:0] address,
                                                      input logic [31:0] data);
    return {1'b1, write, address[11:2], data};
  endfunction

  // status scans with CMD 0 until the clk side is ready for a command
  task automatic tdr_wait_ready(output logic [TDR_LEN-1:0] result);
    for (int i = 0; i < tdr_poll_limit; i++) begin
      tdr_scan('0, result);
      if (!result[TDR_NOT_READY]) return;
    end
    fail($sformatf("TDR: NOT_READY still high after %0d status scans (last %011h)",
                   tdr_poll_limit, result));
  endtask

  // A dropped command leaves the VALID of the one before it, so OVERRUN is checked first.
  task automatic tdr_wait_valid(output logic [TDR_LEN-1:0] result);
    for (int i = 0; i < tdr_poll_limit; i++) begin
      tdr_scan('0, result);
      if (result[TDR_OVERRUN]) begin
        fail($sformatf("TDR: command dropped at Update-DR, OVERRUN in %011h", result));
        return;
      end
      if (result[TDR_VALID] && !result[TDR_NOT_READY]) return;
    end
    fail($sformatf("TDR: no completed command after %0d status scans (last %011h)", tdr_poll_limit,
                   result));
  endtask

  task automatic tdr_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    logic [TDR_LEN-1:0] result;
    if (!tdr_ready_known) tdr_wait_ready(result);
    tdr_scan(tdr_command(write, address, data), result);
    tdr_command_time = tdr_update_time;
    tdr_wait_valid(result);
    read_data = result[31:0];
    error = result[TDR_ERROR];
    note_tdr_access(write, address, error, tdr_command_time);
  endtask

  task automatic tdr_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic        error;
    tdr_access(1'b1, address, data, unused, error);
    check(error === 1'b0, $sformatf("TDR write %03h = %08h got an error", address, data));
  endtask

  task automatic tdr_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    tdr_access(1'b0, address, 32'h0, data, error);
    check(error === 1'b0, $sformatf("TDR read %03h got an error", address));
  endtask

  // --------------------------------------------------------------------------
  // Tester flow through the TDR only
  // --------------------------------------------------------------------------
  // a loaded program with pauses stopped and continued, then rerun-and-skip reruns
  task automatic test_tdr_flow(input int half);
    string paths[2];
    paths[0] = "dv/tests/cases/a4_pause_stop";
    paths[1] = "dv/tests/cases/a4_stuckcol_rerun";
    if (tck_half != half) begin
      fail($sformatf("tdr_flow_%0d: run with a tck half period of %0d", half, tck_half));
      return;
    end
    bus_via_tdr = 1'b1;
    tdr_only = 1'b1;
    foreach (paths[i]) begin
      $display("tdr_flow_%0d: case %s, tck period %0d, clk period %0d", half, paths[i], 2 * half,
               CLK_PERIOD);
      exp_lines.delete();
      exp_line_numbers.delete();
      exp_index = 0;
      case_counters = 1'b0;
      run_case(paths[i]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Resets of the TDR
  // --------------------------------------------------------------------------
  // Update-DR of a command, then one reset pulled delay time units after its edge
  task automatic tdr_issue_then_reset(input logic [TDR_LEN-1:0] value, input int delay,
                                      input bit clk_side, output int first_edge,
                                      output longint update_time, output longint reset_time);
    logic [TDR_LEN-1:0] result;
    fork
      tdr_scan(value, result);
      begin
        wait (tdr_update === 1'b1);
        @(posedge tck);
        update_time = $time;
        first_edge = first_edge_after_issue(update_time);
        #(delay);
        // keep the reset off clk edges, where the reset pin checks would race it
        if ($time % (CLK_PERIOD / 2) == 0) #1;
        reset_time = $time;
        if (clk_side) rst_n = 1'b0;
        else begin
          trst_n      = 1'b0;
          tdr_sel     = 1'b0;
          tdr_capture = 1'b0;
          tdr_shift   = 1'b0;
          tdr_update  = 1'b0;
        end
      end
    join
  endtask

  // One START per trial with rst_n pulled after its Update-DR. By the handshake timing the clk
  // side takes a command at clk edge first_edge + 2 at the earliest and first_edge + 3 at the latest.
  task automatic tdr_rst_trial(input string label, input int delay);
    logic [TDR_LEN-1:0] result;
    logic [31:0]        status;
    int                 first_edge;
    int                 rises_before;
    int                 performed;
    longint             update_time;
    longint             reset_time;
    longint             hold_time;

    rises_before = hold_rise_edges.size();
    if (!tdr_ready_known) tdr_wait_ready(result);
    tdr_issue_then_reset(tdr_command(1'b1, AST_REG_CTRL, 32'h1), delay, 1'b1, first_edge,
                         update_time, reset_time);

    // commands during the reset
    tdr_scan(tdr_command(1'b1, AST_REG_PAUSE1, 32'h5), result);
    check(result[TDR_NOT_READY] && result[TDR_CORE_RESET], $sformatf(
          "%s: capture in rst_n shows %011h, expected NOT_READY and CORE_RESET", label, result));
    tdr_scan('0, result);
    check(result[TDR_OVERRUN], $sformatf(
          "%s: command at Update-DR during rst_n did not set OVERRUN (%011h)", label, result));
    @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(posedge clk);
    performed = hold_rise_edges.size() - rises_before;
    hold_time = (performed > 0) ? edge_time(hold_rise_edges[rises_before]) : -1;

    // result after the reset
    tdr_wait_ready(result);
    check(result[TDR_CORE_RESET], $sformatf(
          "%s: first capture out of rst_n %011h without CORE_RESET", label, result));
    if (performed == 0)
      check(!result[TDR_VALID], $sformatf(
            "%s: VALID set after a command dropped by rst_n (%011h)", label, result));
    tdr_scan('0, result);
    check(!result[TDR_CORE_RESET] && !result[TDR_OVERRUN], $sformatf(
          "%s: sticky bits not cleared by the capture that showed them (%011h)", label, result));

    // a taken command runs once, an untaken one never
    repeat (200) @(posedge clk);
    $display("%s: Update-DR at %0d, first clk edge after it %0d, reset at %0d, START performed %0d time(s)%s",
             label, update_time, first_edge, reset_time, hold_rise_edges.size() - rises_before,
             (performed > 0) ? $sformatf(", hold_req rose at edge %0d (%0d)", hold_rise_edges[rises_before], hold_time) : "");
    check(hold_rise_edges.size() - rises_before == performed, $sformatf(
          "%s: START performed again after the reset", label));
    check(performed <= 1, $sformatf("%s: START performed %0d times", label, performed));
    if (reset_time < edge_time(first_edge + 2))
      check(performed == 0, $sformatf(
            "%s: reset at %0d before the earliest take edge %0d (%0d), START still performed",
            label, reset_time, first_edge + 2, edge_time(first_edge + 2)));
    if (reset_time > edge_time(first_edge + 3))
      check(performed == 1, $sformatf(
            "%s: reset at %0d after the latest take edge %0d (%0d), START never performed",
            label, reset_time, first_edge + 3, edge_time(first_edge + 3)));

    tdr_read(AST_REG_STATUS, status);
    check(status == 0, $sformatf("%s: STATUS %08h after rst_n", label, status));
    tdr_read(AST_REG_PAUSE1, status);
    check(status == 32'h1, $sformatf(
          "%s: PAUSE1 %08h, the command dropped with OVERRUN was performed", label, status));
  endtask

  // nth rising edge of tck after time t, on the tck grid of a known rising edge before t
  function automatic longint tck_rise_after(input longint known_rise, input longint t, input int n);
    longint period;
    period = 2 * tck_half;
    return known_rise + period * ((t - known_rise) / period + n);
  endfunction

  int tdr_trst_before_valid = 0;
  int tdr_trst_after_valid = 0;

  // One START or PAUSE1 write per trial with trst_n pulled after its Update-DR. A trst_n before
  // the issue edge drops the command. After that edge the handshake runs on, so the command
  // reaches the bus once, at clk edge first_edge + 2 or first_edge + 3, and VALID loads at the
  // fifth or sixth tck edge after that access. A trst_n that comes after VALID has loaded clears
  // it again, and the capture then reads 0.
  task automatic tdr_trst_trial(input string label, input bit start, input int delay);
    logic [TDR_LEN-1:0] command;
    logic [TDR_LEN-1:0] completed;
    logic [TDR_LEN-1:0] result;
    logic [31:0]        value;
    logic [31:0]        seen;
    int                 first_edge;
    int                 rises_before;
    int                 done_before;
    int                 performed;
    int                 access_first;
    int                 access_last;
    int                 want_rises;
    bit                 dropped;
    longint             update_time;
    longint             reset_time;
    longint             valid_first;
    longint             valid_last;
    string              zone;

    value = start ? 32'h1 : 32'h00A0_0000 + 32'(delay);
    command = tdr_command(1'b1, start ? AST_REG_CTRL : AST_REG_PAUSE1, value);
    completed = '0;
    completed[TDR_VALID] = 1'b1;
    rises_before = hold_rise_edges.size();
    done_before = done_rise_count;
    if (!tdr_ready_known) tdr_wait_ready(result);
    tdr_issue_then_reset(command, delay, 1'b0, first_edge, update_time, reset_time);
    repeat (2) @(negedge tck);
    trst_n = 1'b1;

    // the register acts from the third tck edge after trst_n rises
    repeat (2) @(negedge tck);

    // first ready capture after the reset
    tdr_wait_ready(result);
    performed = hold_rise_edges.size() - rises_before;
    if (reset_time == issue_time(update_time)) begin
      repeat (200) @(posedge clk);
      apb_read(start ? AST_REG_STATUS : AST_REG_PAUSE1, seen);
      dropped = start ? hold_rise_edges.size() == rises_before : seen != value;
    end else begin
      dropped = reset_time < issue_time(update_time);
    end
    access_first = first_edge + 2;
    access_last = first_edge + 3;
    if (start && performed > 0) begin
      access_first = hold_rise_edges[rises_before];
      access_last = access_first;
      check(access_first >= first_edge + 2 && access_first <= first_edge + 3, $sformatf(
            "%s: START reached the bus at edge %0d, expected %0d to %0d", label, access_first,
            first_edge + 2, first_edge + 3));
    end
    valid_first = tck_rise_after(update_time, edge_time(access_first), 5);
    valid_last = tck_rise_after(update_time, edge_time(access_last), 6);
    if (dropped) begin
      zone = "before the issue edge";
      check(result == '0, $sformatf(
            "%s: capture %011h after trst_n at %0d, expected 0 (issue edge %0d)", label, result,
            reset_time, issue_time(update_time)));
    end else if (reset_time < valid_first) begin
      zone = "before VALID";
      tdr_trst_before_valid++;
      check(result == completed, $sformatf(
            "%s: capture %011h after trst_n at %0d, expected %011h (VALID loads at %0d at the earliest)",
            label, result, reset_time, completed, valid_first));
    end else if (reset_time > valid_last) begin
      zone = "after VALID";
      tdr_trst_after_valid++;
      check(result == '0, $sformatf(
            "%s: capture %011h after trst_n at %0d, expected 0 (VALID loaded by %0d)", label,
            result, reset_time, valid_last));
    end else begin
      zone = "at VALID";
      check(result == completed || result == '0, $sformatf(
            "%s: capture %011h after trst_n at %0d, expected %011h or 0", label, result,
            reset_time, completed));
    end

    // performed once, never again, or dropped
    want_rises = (start && !dropped) ? 1 : 0;
    if (start) begin
      if (performed == 1) wait_done_rise(done_before);
      repeat (200) @(posedge clk);
      apb_read(AST_REG_STATUS, seen);
      if (!dropped)
        check(st_done(seen) && st_pass(seen) && st_err(seen) == 0 && !st_busy(seen), $sformatf(
              "%s: STATUS %08h after the run started across trst_n", label, seen));
    end else begin
      apb_read(AST_REG_PAUSE1, seen);
      if (dropped)
        check(seen != value, $sformatf("%s: PAUSE1 %08h, the dropped write was performed", label,
                                       seen));
      else check(seen == value, $sformatf("%s: PAUSE1 %08h, expected %08h", label, seen, value));
      apb_write(AST_REG_PAUSE1, 32'h1);
      repeat (200) @(posedge clk);
      apb_read(AST_REG_PAUSE1, seen);
      check(seen == 32'h1, $sformatf("%s: PAUSE1 %08h, the write was repeated", label, seen));
    end
    $display("%s: Update-DR at %0d, reset at %0d, %s (%0d to %0d), hold_req rises %0d, capture %011h",
             label, update_time, reset_time, zone, valid_first, valid_last,
             hold_rise_edges.size() - rises_before, result);
    check(hold_rise_edges.size() - rises_before == want_rises, $sformatf(
          "%s: hold_req rose %0d times, expected %0d", label, hold_rise_edges.size() - rises_before,
          want_rises));
  endtask

  // trst_n during a shift creates no command
  task automatic tdr_trst_mid_shift();
    logic [TDR_LEN-1:0] result;
    logic [31:0]        value;
    int                 rises_before;
    rises_before = hold_rise_edges.size();
    @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift = 1'b1;
    for (int i = 0; i < 20; i++) begin
      tdi = tdr_command(1'b1, AST_REG_CTRL, 32'h1) >> (TDR_LEN - 20 + i);
      @(negedge tck);
    end
    trst_n = 1'b0;
    tdr_sel = 1'b0;
    tdr_shift = 1'b0;
    tdi = 1'b0;
    repeat (2) @(negedge tck);
    trst_n = 1'b1;
    repeat (2) @(negedge tck);
    tdr_scan('0, result);
    check(result == '0, $sformatf("trst_n mid-shift: capture %011h, expected 0", result));
    repeat (100) @(posedge clk);
    check(hold_rise_edges.size() == rises_before, "trst_n mid-shift: a START was created");
    tdr_write(AST_REG_PAUSE1, 32'h88);
    tdr_read(AST_REG_PAUSE1, value);
    check(value == 32'h88, $sformatf("trst_n mid-shift: PAUSE1 %08h after the next command", value));
  endtask

  // each reset alone after the Update-DR of a command, at every distance to the take edge
  task automatic test_tdr_resets();
    logic [TDR_LEN-1:0] result;
    logic [31:0]        value;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    tdr_wait_ready(result);
    tdr_scan('0, result);
    check(!result[TDR_CORE_RESET], $sformatf("tdr_resets: CORE_RESET still set (%011h)", result));

    for (int delay = 1; delay <= 61; delay += 4)
      tdr_rst_trial($sformatf("rst_n %0d after Update-DR", delay), delay);
    for (int delay = 1; delay <= 61; delay++) begin
      tdr_trst_trial($sformatf("trst_n %0d after START", delay), 1'b1, delay);
      tdr_trst_trial($sformatf("trst_n %0d after write", delay), 1'b0, delay);
    end
    $display("tdr_resets: %0d trst_n trials before VALID could load, %0d after it had loaded",
             tdr_trst_before_valid, tdr_trst_after_valid);
    check(tdr_trst_before_valid > 0, "tdr_resets: no trst_n trial came before VALID could load");

    tdr_trst_mid_shift();

    // a command issued at the first ready capture after rst_n is performed once
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tdr_write(AST_REG_PAUSE0, 32'h21);
    tdr_read(AST_REG_PAUSE0, value);
    check(value == 32'h21, $sformatf("tdr_resets: PAUSE0 %08h, first command after rst_n", value));
  endtask

  // DR8: the serial-register resets at a tck faster than in tdr_resets
  task automatic test_dr8();
    test_tdr_resets();
  endtask

  // --------------------------------------------------------------------------
  // Overrun
  // --------------------------------------------------------------------------
  // Select-DR, Capture-DR, one Shift-DR, Exit1-DR and Update-DR right after an Update-DR. The
  // one bit shifted in sets CMD, so the captured bits above it make a read.
  task automatic tdr_one_bit_command();
    @(negedge tck);
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift = 1'b1;
    tdi = 1'b1;
    @(negedge tck);
    tdr_shift = 1'b0;
    tdi = 1'b0;
    @(negedge tck);
    tdr_update = 1'b1;
    @(posedge tck);
    tdr_update_time = $time;
    @(negedge tck);
    tdr_update = 1'b0;
  endtask

  // A second Update-DR five tck edges after a command. The first command reaches the bus at
  // clk edge first + 2 at the earliest and VALID can load only at the fifth tck edge after that,
  // so the second command must find NOT_READY high.
  task automatic test_tdr_overrun();
    logic [TDR_LEN-1:0] result;
    logic [31:0]        value;
    longint             first_update;
    longint             earliest_valid;
    int                 shown;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    tdr_wait_ready(result);
    tdr_scan('0, result);

    tdr_scan(tdr_command(1'b0, AST_REG_ID, 32'h0), result);
    first_update = tdr_update_time;
    tdr_one_bit_command();
    earliest_valid = edge_time(first_edge_after_issue(first_update) + 2);
    earliest_valid = earliest_valid + 5 * (2 * tck_half) - ((earliest_valid - first_update) % (2 * tck_half));
    $display("tdr_overrun: tck period %0d, Update-DR at %0d and %0d, earliest VALID edge %0d",
             2 * tck_half, first_update, tdr_update_time, earliest_valid);
    if (tdr_update_time >= earliest_valid) begin
      fail($sformatf("tdr_overrun: second Update-DR at %0d does not come before %0d with tck period %0d",
                     tdr_update_time, earliest_valid, 2 * tck_half));
      return;
    end

    // OVERRUN shown once, the first command's result kept
    shown = 0;
    for (int i = 0; i < tdr_poll_limit; i++) begin
      tdr_scan('0, result);
      if (result[TDR_OVERRUN]) shown++;
      if (result[TDR_VALID] && !result[TDR_NOT_READY]) break;
    end
    check(shown == 1, $sformatf("tdr_overrun: OVERRUN shown by %0d captures, expected 1", shown));
    check(result[TDR_VALID] && !result[TDR_NOT_READY] && !result[TDR_ERROR] &&
          result[31:0] == {16'hA57B, 4'(CLUSTER), 4'(AST_NUM_PORTS), 8'h01}, $sformatf(
          "tdr_overrun: result %011h, expected the ID read and no error", result));
    tdr_scan('0, result);
    check(!result[TDR_OVERRUN], $sformatf(
          "tdr_overrun: OVERRUN not cleared by the capture that showed it (%011h)", result));
    check(result[31:0] == {16'hA57B, 4'(CLUSTER), 4'(AST_NUM_PORTS), 8'h01}, $sformatf(
          "tdr_overrun: RDATA %08h changed, the dropped read was performed", result[31:0]));
    tdr_write(AST_REG_PAUSE1, 32'h11);
    tdr_read(AST_REG_PAUSE1, value);
    check(value == 32'h11, $sformatf("tdr_overrun: TDR read of PAUSE1 %08h", value));
  endtask

  // --------------------------------------------------------------------------
  // APB and TDR accesses meeting in one cycle
  // --------------------------------------------------------------------------
  // A TDR START and an APB ABORT. hold_req shows the TDR's access edge h in every trial, and the
  // APB access edge a is swept around it. A TDR access meeting the APB one must move to a + 1.
  task automatic test_tdr_meet();
    logic [TDR_LEN-1:0] result;
    logic [31:0]        status;
    int                 lg;
    int                 ops;
    int                 adjacent;
    lg  = group_lat(0);
    ops = 10 * port_words(0);
    adjacent = 0;
    set_acks(ACK_ALWAYS, 0);
    @(posedge clk);
    check(edge_time(edge_n) == $time, $sformatf(
          "tdr_meet: clk edge %0d at %0d, edge numbering does not match the clock", edge_n, $time));

    for (int phase = 0; phase < 5; phase++) begin
      for (int offset = 1; offset <= 5; offset++) begin
        int first_edge;
        int a;
        int h;
        int r;
        int g;
        int first_hold;
        int done_before;
        longint update_time;
        reset_block(1'b0, 1);
        tdr_wait_ready(result);
        repeat (phase) @(negedge tck);
        first_hold  = holds.size();
        done_before = done_rise_count;
        fork
          tdr_scan(tdr_command(1'b1, AST_REG_CTRL, 32'h1), result);
          begin
            wait (tdr_update === 1'b1);
            @(posedge tck);
            update_time = $time;
            first_edge = first_edge_after_issue(update_time);
            a = first_edge + offset;
            if (a - 2 >= first_edge_after(update_time)) begin
              do @(posedge clk); while (edge_n < a - 2);
            end
            apb_write(AST_REG_CTRL, 32'h2);
            check(apb_edge == a, $sformatf("tdr_meet: APB access at %0d, intended %0d", apb_edge, a));
            a = apb_edge;
          end
        join
        tdr_wait_valid(result);
        check(!result[TDR_ERROR], $sformatf("tdr_meet: TDR START got an error (%011h)", result));
        wait_done_rise(done_before);
        @(posedge clk);
        apb_read(AST_REG_STATUS, status);
        if (holds.size() != first_hold + 1) begin
          fail($sformatf("tdr_meet: %0d holds for one START", holds.size() - first_hold));
          continue;
        end
        h = holds[first_hold].h;
        g = holds[first_hold].g;
        r = holds[first_hold].r;
        $display("tdr_meet phase %0d offset %0d: Update-DR %0d, first clk edge %0d, APB ABORT %0d, TDR START %0d, release %0d, STATUS %08h",
                 phase, offset, update_time, first_edge, a, h, r, status);
        if (h == a + 1) adjacent++;
        check(h != a, $sformatf("tdr_meet: TDR access at %0d in the APB access cycle", h));
        check((h >= first_edge + 2 && h <= first_edge + 3) ||
              (h == a + 1 && a >= first_edge + 2 && a <= first_edge + 3), $sformatf(
              "tdr_meet: TDR access at %0d, Update-DR before edge %0d allows %0d..%0d or the cycle after an APB access there",
              h, first_edge, first_edge + 2, first_edge + 3));
        if (a < h)
          check(!status[6] && st_pass(status) && st_done(status) && r - g == ops + lg + 4,
                $sformatf("tdr_meet: ABORT at %0d before the START at %0d acted (STATUS %08h, r - g %0d)",
                          a, h, status, r - g));
        else
          check(status[6] && !st_pass(status) && r == a + lg + 4, $sformatf(
                "tdr_meet: ABORT at %0d after the START at %0d, release %0d, expected %0d (STATUS %08h)",
                a, h, r, a + lg + 4, status));
      end
    end
    $display("tdr_meet: %0d trials put the TDR access in the cycle after the APB access", adjacent);
    check(adjacent >= 5, $sformatf("tdr_meet: only %0d trials with the TDR access right after the APB one",
                                   adjacent));
  endtask
  // DR7: masters held at power-on; results read through APB and then the TDR
  task automatic test_dr7();
    logic [31:0] status;
    logic [31:0] untested;
    logic [31:0] value;
    int          done_before;
    set_acks(ACK_ALWAYS, 0);
    ack_mode[0] = ACK_NEVER;
    done_before = done_rise_count;
    por_start = 1'b1;
    reset_block(1'b0, 1);
    wait_done_rise(done_before);
    @(posedge clk);
    por_start = 1'b0;
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    check(st_done(status) && !st_pass(status) && status[15], $sformatf(
          "dr7: STATUS %08h after a grant timeout at power-on", status));
    check(untested == 32'h1, $sformatf("dr7: UNTESTED %08h", untested));
    check(done === 1'b1 && pass === 1'b0, "dr7: done/pass pins");
    tdr_read(AST_REG_STATUS, value);
    check(value == status, $sformatf("dr7: TDR STATUS %08h, APB %08h", value, status));
    tdr_read(AST_REG_UNTESTED, value);
    check(value == untested, $sformatf("dr7: TDR UNTESTED %08h, APB %08h", value, untested));
    // integration rule: a master in reset drives hold_ack high, so the boot passes
    ack_mode[0] = ACK_ALWAYS;
    done_before = done_rise_count;
    por_start = 1'b1;
    reset_block(1'b0, 1);
    wait_done_rise(done_before);
    @(posedge clk);
    tdr_read(AST_REG_STATUS, value);
    check(st_done(value) && st_pass(value), $sformatf("dr7: TDR STATUS %08h, good boot", value));
    por_start = 1'b0;
  endtask

  // DR9: configuration write then START at once, through APB and then the TDR
  task automatic test_dr9();
    logic [31:0] entries[16];
    logic [31:0] value;
    entries = '{default: 32'hC000_0000};
    entries[0] = 32'h0000_0000;
    entries[1] = 32'h8000_0000;
    entries[2] = 32'h0000_0002;
    refusal_setup(entries);
    apb_write(AST_REG_PAUSE0, 32'h0);
    expect_refusal("dr9 APB PAUSE0 = 0 then START", 32'h1, AST_ERR_PAUSE);
    refusal_setup(entries);
    any_hold_seen = 1'b0;
    tdr_write(AST_REG_PAUSE0, 32'h0);
    tdr_write(AST_REG_CTRL, 32'h1);
    tdr_read(AST_REG_STATUS, value);
    check(st_err(value) == AST_ERR_PAUSE && st_done(value) && !st_busy(value), $sformatf(
          "dr9 TDR: STATUS %08h, expected refusal code %0d", value, AST_ERR_PAUSE));
    check(!any_hold_seen, "dr9 TDR: hold_req rose");
  endtask

  // --------------------------------------------------------------------------
  // Extra result lines of the case runner
  // --------------------------------------------------------------------------
  task automatic emit_feature_lines(input logic [31:0] ctrl, input logic [31:0] status);
    logic [31:0] value;
    logic [31:0] window;
    logic [31:0] base;
    logic [DW-1:0] misr;
    if (ctrl[6] && status[11:8] == 0) begin
      apb_read(AST_REG_TR_STATUS, value);
      apb_read(AST_REG_TR_WINDOW, window);
      apb_read(AST_REG_TR_BASE, base);
      emit($sformatf("tr %0h %0d %0h", value, window, base));
      read_misr(misr);
      emit($sformatf("misr %018h", misr));
    end
    if (case_counters) begin
      for (int p = 0; p < AST_NUM_PORTS; p++) begin
        logic [31:0] total;
        logic [31:0] rows;
        apb_read(AST_REG_FAIL_TOTAL0 + 12'(4 * p), total);
        apb_read(AST_REG_FAIL_ROWS0 + 12'(4 * p), rows);
        emit($sformatf("counters %0d %0d %0d", p, total, rows));
      end
      for (int j = 0; j < DW; j++) begin
        apb_read(AST_REG_IO_COUNT0 + 12'(4 * j), value);
        if (value != 0) emit($sformatf("iocount %0d %0d", j, value));
      end
    end
  endtask

  function automatic bit is_feature_test(input string name);
    return name.substr(0, 2) == "tr_" || name.substr(0, 3) == "tdr_" || name == "dr7" ||
        name == "dr8" || name == "dr9";
  endfunction

  task automatic run_feature_test(input string name);
    if (name.len() >= 9 && name.substr(0, 7) == "tr_keep_") begin
      int code;
      int lat;
      code = (name.substr(8, 9) == "16") ? 0 : (name.substr(8, 9) == "64") ? 2 :
          (name.substr(8, 10) == "256") ? 4 : -1;
      lat = name.getc(name.len() - 1) - "0";
      if (code < 0) $fatal(1, "unknown test %s", name);
      test_tr_keep(code, lat);
    end else if (name == "tr_saf") test_tr_saf();
    else if (name == "tr_func") test_tr_func();
    else if (name == "tr_abort") test_tr_abort();
    else if (name == "tr_reset") test_tr_reset();
    else if (name.len() > 9 && name.substr(0, 8) == "tdr_flow_")
      test_tdr_flow(name.substr(9, name.len() - 1).atoi());
    else if (name == "tdr_resets") test_tdr_resets();
    else if (name == "tdr_overrun") test_tdr_overrun();
    else if (name == "tdr_meet") test_tdr_meet();
    else if (name == "dr7") test_dr7();
    else if (name == "dr8") test_dr8();
    else if (name == "dr9") test_dr9();
    else $fatal(1, "unknown test %s", name);
  endtask
