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

    for (int q = 0; q < NP; q++) case_faults[q].delete();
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
    check(value == (base + size) % words, $sformatf(
          "%s: TR_BASE %0h after the run, expected %0h", label, value, (base + size) % words));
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
  logic [TDR_LEN-1:0] tdr_captured;
  int                 tdr_overruns = 0;
  int                 tdr_core_resets = 0;
  int                 tdr_poll_limit = 400;

  task automatic tdr_scan(input logic [TDR_LEN-1:0] value, output logic [TDR_LEN-1:0] captured);
    @(negedge tck);
    tdr_sel     = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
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
    @(negedge tck);
    tdr_update = 1'b0;
    tdi = 1'b0;
    tdr_captured = captured;
    if (captured[34]) tdr_overruns++;
    if (captured[35]) tdr_core_resets++;
  endtask

  function automatic logic [TDR_LEN-1:0] tdr_command(input bit write, input logic [11:0] address,
                                                      input logic [31:0] data);
    return {1'b1, write, address[11:2], data};
  endfunction

  task automatic tdr_wait_valid(output logic [TDR_LEN-1:0] result);
    for (int i = 0; i < tdr_poll_limit; i++) begin
      tdr_scan('0, result);
      if (result[32] && !result[33]) return;
    end
    fail($sformatf("TDR: no completed command after %0d status scans (last %011h)", tdr_poll_limit,
                   result));
  endtask

  task automatic tdr_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    logic [TDR_LEN-1:0] result;
    tdr_scan(tdr_command(write, address, data), result);
    tdr_wait_valid(result);
    read_data = result[31:0];
    error = result[36];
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

  task automatic tdr_trst();
    @(negedge tck);
    trst_n = 1'b0;
    tdr_sel = 1'b0;
    tdr_capture = 1'b0;
    tdr_shift = 1'b0;
    tdr_update = 1'b0;
    repeat (2) @(negedge tck);
    trst_n = 1'b1;
  endtask

  // each reset alone in the middle of serial traffic
  task automatic test_tdr_resets();
    logic [TDR_LEN-1:0] result;
    logic [31:0] value;
    int          done_before;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    tdr_scan('0, result);

    // rst_n while a command is pending: it is dropped, never replayed
    fork
      tdr_scan(tdr_command(1'b1, AST_REG_PAUSE1, 32'h55), result);
      begin
        wait (tdr_update === 1'b1);
        @(posedge tck);
        #2 rst_n = 1'b0;
      end
    join
    tdr_scan('0, result);
    check(result[33], $sformatf("tdr_resets: NOT_READY low while the clk side is in reset (%011h)",
                               result));
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h1, $sformatf("tdr_resets: PAUSE1 %08h, a dropped command was replayed", value));
    tdr_scan('0, result);
    check(result[35], "tdr_resets: CORE_RESET not set after rst_n");
    tdr_scan('0, result);
    check(!result[35], "tdr_resets: CORE_RESET not cleared by the capture that showed it");
    tdr_write(AST_REG_PAUSE1, 32'h66);
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h66, $sformatf("tdr_resets: PAUSE1 %08h after the next command", value));

    // rst_n after a completed START: no replay starts a second run
    tdr_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    any_hold_seen = 1'b0;
    @(posedge clk);
    @(posedge clk);
    apb_read(AST_REG_STATUS, value);
    repeat (200) @(posedge clk);
    check(!any_hold_seen, "tdr_resets: a TDR START was replayed after rst_n");
    check(value == 0, $sformatf("tdr_resets: STATUS %08h right after reset", value));
    tdr_read(AST_REG_STATUS, value);
    check(value == 0, $sformatf("tdr_resets: TDR STATUS read %08h after reset", value));

    // rst_n after a completed FAIL_POP, then a command in the first cycle out of reset
    tdr_write(AST_REG_FAIL_POP, 32'h1);
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    apb_read(AST_REG_ID, value);
    check(value[31:16] == AST_ID_TAG, $sformatf("tdr_resets: ID %08h in the first access", value));
    tdr_read(AST_REG_STATUS, value);
    check(value == 0, $sformatf("tdr_resets: STATUS %08h after reset", value));

    // trst_n mid-shift: no command is created
    @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift = 1'b1;
    for (int i = 0; i < 20; i++) begin
      tdi = tdr_command(1'b1, AST_REG_PAUSE1, 32'h77) >> i;
      @(negedge tck);
    end
    tdr_trst();
    repeat (10) @(negedge tck);
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h1, $sformatf("tdr_resets: PAUSE1 %08h after trst_n mid-shift", value));
    tdr_scan('0, result);
    check(!result[34] && !result[32] || result[32], "tdr_resets: status after trst_n");
    tdr_write(AST_REG_PAUSE1, 32'h88);
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h88, $sformatf("tdr_resets: PAUSE1 %08h after trst_n then a command", value));

    // trst_n mid-handshake: the command completes on the clk side once
    tdr_scan(tdr_command(1'b1, AST_REG_PAUSE1, 32'h99), result);
    tdr_trst();
    repeat (20) @(negedge tck);
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h99, $sformatf("tdr_resets: PAUSE1 %08h, a passed command was lost", value));
    tdr_write(AST_REG_PAUSE0, 32'h21);
    apb_read(AST_REG_PAUSE0, value);
    check(value == 32'h21, $sformatf("tdr_resets: PAUSE0 %08h, first command after trst_n", value));
    tdr_scan('0, result);
    check(!result[34], "tdr_resets: OVERRUN after trst_n mid-handshake");
    done_before = done_rise_count;
    check(!any_hold_seen, "tdr_resets: a hold was raised by a replayed command");
  endtask

  // read command in a short scan: only CMD, WRITE and ADDR are shifted in
  task automatic tdr_short_read(input logic [11:0] address);
    logic [11:0] head;
    head = {1'b1, 1'b0, address[11:2]};
    @(negedge tck);
    tdr_sel     = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift   = 1'b1;
    for (int i = 0; i < 12; i++) begin
      tdi = head[i];
      @(negedge tck);
    end
    tdr_shift = 1'b0;
    @(negedge tck);
    tdr_update = 1'b1;
    @(negedge tck);
    tdr_update = 1'b0;
  endtask

  // a command issued while one is pending is dropped and sets OVERRUN
  task automatic test_tdr_overrun();
    logic [TDR_LEN-1:0] result;
    logic [31:0] value;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    tdr_scan('0, result);
    check(tck_half <= 2, "tdr_overrun: needs a tck at least five times faster than clk");
    tdr_scan(tdr_command(1'b1, AST_REG_PAUSE1, 32'h11), result);
    tdr_overruns = 0;
    tdr_short_read(AST_REG_ID);
    tdr_wait_valid(result);
    check(tdr_overruns == 1, $sformatf(
          "tdr_overrun: OVERRUN shown by %0d captures after a command issued while one was pending, expected 1",
          tdr_overruns));
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h11, $sformatf("tdr_overrun: PAUSE1 %08h, the first command was lost", value));
    tdr_scan('0, result);
    check(!result[34], "tdr_overrun: OVERRUN not cleared by the capture that showed it");
    tdr_read(AST_REG_PAUSE1, value);
    check(value == 32'h11, $sformatf("tdr_overrun: TDR read of PAUSE1 %08h", value));
  endtask

  // APB and TDR accesses meeting in one cycle on CTRL
  task automatic test_tdr_meet();
    logic [TDR_LEN-1:0] result;
    logic [31:0] value;
    int          calibration;
    int          update_edge;
    int          lg;
    int          done_before;
    lg = group_lat(0);
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    tdr_scan('0, result);

    // latency from the Update-DR edge to the TDR's register bus access
    done_before = done_rise_count;
    fork
      tdr_scan(tdr_command(1'b1, AST_REG_CTRL, 32'h1), result);
      begin
        wait (tdr_update === 1'b1);
        @(posedge tck);
        update_edge = edge_n;
      end
    join
    wait (grp_held[0]);
    calibration = grp_h[0] - update_edge;
    $display("tdr_meet: TDR START reached the bus %0d clk edges after Update-DR", calibration);
    apb_write(AST_REG_CTRL, 32'h2);
    wait_done_rise(done_before);
    @(posedge clk);

    // same phase again: APB START at the edge of the TDR ABORT
    for (int offset = -2; offset <= 2; offset++) begin
      int apb_start;
      int h;
      reset_block(1'b0, 1);
      tdr_scan('0, result);
      done_before = done_rise_count;
      abort_x = -1;
      fork
        tdr_scan(tdr_command(1'b1, AST_REG_CTRL, 32'h2), result);
        begin
          wait (tdr_update === 1'b1);
          @(posedge tck);
          update_edge = edge_n;
          wait_edge(update_edge + calibration + offset - 2);
          apb_write(AST_REG_CTRL, 32'h1);
          apb_start = apb_edge;
        end
      join
      wait_done_rise(done_before);
      @(posedge clk);
      apb_read(AST_REG_STATUS, value);
      h = holds[$].h;
      $display("tdr_meet offset %0d: APB START at %0d, TDR at %0d, hold %0d release %0d STATUS %08h",
               offset, apb_start, update_edge + calibration, h, holds[$].r, value);
      check(h == apb_start, $sformatf("tdr_meet: hold at %0d, APB START at %0d", h, apb_start));
      if (apb_start == update_edge + calibration) begin
        check(value[6] && holds[$].r == apb_start + 1 + lg + 4, $sformatf(
              "tdr_meet: ABORT met START in one cycle, release %0d, expected %0d (TDR one cycle after APB)",
              holds[$].r, apb_start + 1 + lg + 4));
      end else if (apb_start < update_edge + calibration) begin
        check(value[6] && holds[$].r == update_edge + calibration + lg + 4, $sformatf(
              "tdr_meet: ABORT after START, release %0d", holds[$].r));
      end else begin
        check(!value[6] && st_pass(value), $sformatf(
              "tdr_meet: ABORT before START acted, STATUS %08h", value));
      end
    end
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

  // DR8: a TDR START and a TDR FAIL_POP are not replayed after rst_n alone
  task automatic test_dr8();
    test_tdr_resets();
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
    else if (name == "tdr_resets") test_tdr_resets();
    else if (name == "tdr_overrun") test_tdr_overrun();
    else if (name == "tdr_meet") test_tdr_meet();
    else if (name == "dr7") test_dr7();
    else if (name == "dr8") test_dr8();
    else if (name == "dr9") test_dr9();
    else $fatal(1, "unknown test %s", name);
  endtask
