// ============================================================================
// tb_top_runctl.svh : run-control tests and random start state
// ============================================================================

  // --------------------------------------------------------------------------
  // Random start state
  // --------------------------------------------------------------------------
  // Register outputs of the block are unknown before the first reset in a
  // four-state run. With +random_start they must be known at time 0, which
  // shows that the simulator really gave the design a random start state.
  initial begin
    if ($test$plusargs("random_start")) begin
      repeat (8) #0;
      $display("random start: hold_req %b done %b pass %b pready %b", hold_req, done, pass, pready);
      check(!$isunknown({hold_req, done, pass, pready}), $sformatf(
            "random start: outputs %b %b %b %b unknown at time 0, no random start state",
            hold_req, done, pass, pready));
    end
  end

  // --------------------------------------------------------------------------
  // Case stimulus for run-control tests
  // --------------------------------------------------------------------------
  typedef struct {
    int          port;
    int          address;
    logic [71:0] bits;
    int          entry;
    int          op_index;
    int          loop0;
    int          loop1;
    logic [39:0] op_number;
  } record_t;

  record_t     rc_expected  [$];
  record_t     rc_seen      [$];
  int          rc_end_fields[4];
  logic [11:0] rc_reg_offset[$];
  logic [31:0] rc_reg_value [$];
  logic [31:0] rc_ctrl;

  function automatic string record_text(input record_t record);
    return $sformatf("rec %0h %0h %018h %0d %0d %0d %0d %0h", record.port, record.address,
                     record.bits, record.entry, record.op_index, record.loop0, record.loop1,
                     record.op_number);
  endfunction

  // position (op number, port) as one ordered number
  function automatic logic [42:0] record_position(input record_t record);
    return {record.op_number, 3'(record.port)};
  endfunction

  task automatic rc_load_expected(input string path);
    int            fd;
    int            line_number;
    string         line;
    string_queue_t tokens;
    bit            ok;
    bit            ok_all;
    bit            end_seen;
    rc_expected.delete();
    end_seen = 1'b0;
    fd = $fopen({path, ".exp"}, "r");
    if (fd == 0) $fatal(1, "%s: no expected file %s.exp", path, path);
    line_number = 0;
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      tokens = tokenize(line);
      if (tokens.size() == 0 || tokens[0] == "stop") continue;
      ok_all = 1'b1;
      if (tokens[0] == "rec" && tokens.size() == 9) begin
        record_t record;
        record.port      = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok;
        record.address   = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok;
        record.bits      = parse_number(tokens[3], 1'b1, ok);
        ok_all &= ok;
        record.entry     = parse_number(tokens[4], 1'b0, ok);
        ok_all &= ok;
        record.op_index  = parse_number(tokens[5], 1'b0, ok);
        ok_all &= ok;
        record.loop0     = parse_number(tokens[6], 1'b0, ok);
        ok_all &= ok;
        record.loop1     = parse_number(tokens[7], 1'b0, ok);
        ok_all &= ok;
        record.op_number = parse_number(tokens[8], 1'b1, ok);
        ok_all &= ok;
        if (ok_all) rc_expected.push_back(record);
      end else if (tokens[0] == "end" && tokens.size() == 5 && !end_seen) begin
        rc_end_fields[0] = parse_number(tokens[1], 1'b0, ok);
        ok_all &= ok;
        rc_end_fields[1] = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok;
        rc_end_fields[2] = parse_number(tokens[3], 1'b0, ok);
        ok_all &= ok;
        rc_end_fields[3] = parse_number(tokens[4], 1'b0, ok);
        ok_all &= ok;
        end_seen = 1'b1;
      end else begin
        ok_all = 1'b0;
      end
      if (!ok_all) $fatal(1, "%s.exp line %0d: unparsed line '%s'", path, line_number, line);
    end
    $fclose(fd);
    if (!end_seen) $fatal(1, "%s.exp: no end line", path);
  endtask

  // the directives of march stop-on-fail cases; anything else is refused
  task automatic rc_load_stimulus(input string path);
    int            fd;
    int            line_number;
    int            starts;
    string         line;
    string_queue_t tokens;
    bit            ok;
    bit            ok_all;
    rc_reg_offset.delete();
    rc_reg_value.delete();
    for (int p = 0; p < NP; p++) case_faults[p].delete();
    set_acks(ACK_ALWAYS, 0);
    starts = 0;
    fd = $fopen({path, ".case"}, "r");
    if (fd == 0) $fatal(1, "%s: no stimulus file %s.case", path, path);
    line_number = 0;
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      tokens = tokenize(line);
      if (tokens.size() == 0) continue;
      ok_all = 1'b1;
      if (tokens[0] == "cluster" && tokens.size() == 2) begin
        if (parse_number(tokens[1], 1'b0, ok) != CLUSTER)
          $fatal(1, "%s: geometry %s, testbench built for cluster %0d", path, tokens[1], CLUSTER);
        ok_all &= ok;
      end else if (tokens[0] == "reg" && tokens.size() == 3) begin
        rc_reg_offset.push_back(parse_number(tokens[1], 1'b1, ok));
        ok_all &= ok;
        rc_reg_value.push_back(parse_number(tokens[2], 1'b1, ok));
        ok_all &= ok;
      end else if (tokens[0] == "fault" && tokens.size() == 6 && tokens[2] == "saf") begin
        fault_t fault;
        int     port;
        fault = '{default: 0};
        fault.kind = FAULT_SAF;
        port = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && port < AST_NUM_PORTS;
        fault.aaddr = parse_number(tokens[3], 1'b1, ok);
        ok_all &= ok;
        fault.abit = parse_number(tokens[4], 1'b1, ok);
        ok_all &= ok;
        fault.aval = parse_number(tokens[5], 1'b1, ok);
        ok_all &= ok && fault.aval <= 1;
        if (ok_all) case_faults[port].push_back(fault);
      end else if (tokens[0] == "start" && tokens.size() == 2) begin
        rc_ctrl = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && rc_ctrl[0] && rc_ctrl[5:4] == AST_MODE_STOP && !rc_ctrl[6];
        starts++;
      end else begin
        ok_all = 1'b0;
      end
      if (!ok_all)
        $fatal(1, "%s.case line %0d: line '%s' not taken by this test", path, line_number, line);
    end
    $fclose(fd);
    if (starts != 1) $fatal(1, "%s: %0d start lines, expected one", path, starts);
  endtask

  // pops every record and checks each against the next expected one
  task automatic rc_drain(input string label);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] address;
    logic [31:0] bits[3];
    logic [31:0] pos_lo;
    logic [31:0] pos_hi;
    forever begin
      record_t record;
      apb_read(AST_REG_STATUS, status);
      if (status[20:16] == 0) break;
      apb_read(AST_REG_FAIL_INFO, info);
      apb_read(AST_REG_FAIL_ADDR, address);
      apb_read(AST_REG_FAIL_BITS0, bits[0]);
      apb_read(AST_REG_FAIL_BITS1, bits[1]);
      apb_read(AST_REG_FAIL_BITS2, bits[2]);
      apb_read(AST_REG_FAIL_POS_LO, pos_lo);
      apb_read(AST_REG_FAIL_POS_HI, pos_hi);
      check(info[31], $sformatf("%s: FAIL_INFO %08h without VALID", label, info));
      record.port      = info[2:0];
      record.address   = address[15:0];
      record.bits      = {bits[2][7:0], bits[1], bits[0]};
      record.entry     = info[7:4];
      record.op_index  = info[10:8];
      record.loop0     = info[15:12];
      record.loop1     = info[20:16];
      record.op_number = {pos_hi[7:0], pos_lo};
      $display("%s: %s", label, record_text(record));
      if (rc_seen.size() >= rc_expected.size())
        fail($sformatf("%s: record %0d '%s' beyond the %0d expected", label, rc_seen.size(),
                       record_text(record), rc_expected.size()));
      else if (record_text(record) != record_text(rc_expected[rc_seen.size()]))
        fail($sformatf("%s: record %0d expected '%s', seen '%s'", label, rc_seen.size(),
                       record_text(rc_expected[rc_seen.size()]), record_text(record)));
      rc_seen.push_back(record);
      apb_write(AST_REG_FAIL_POP, 32'h1);
    end
  endtask

  // --------------------------------------------------------------------------
  // CONTINUE with the fail FIFO full
  // --------------------------------------------------------------------------
  // Software leaves the FIFO unread and writes CONTINUE, first while records
  // still fit, then up to full_limit times with the FIFO full. A full-FIFO
  // rerun must stop again at the record at SKIP without storing it. The
  // records read in the end must be those of the case's expected file.
  task automatic test_continue_full(input string path, input int full_limit);
    logic [31:0] status;
    logic [31:0] resume_lo;
    logic [31:0] resume_hi;
    logic [31:0] skip_lo;
    logic [31:0] skip_hi;
    logic [31:0] untested;
    logic [42:0] resume;
    logic [42:0] last_resume;
    int          stored;
    int          count;
    int          group;
    int          stops;
    int          full_continues;
    int          restops_checked;
    bit          after_full;
    bit          ever_full;
    string       label;

    rc_load_expected(path);
    rc_load_stimulus(path);
    rc_seen.delete();
    $display("continue_full: %s, %0d expected records", path, rc_expected.size());
    exp_active = 1'b0;
    reset_block(1'b0, 1);
    foreach (rc_reg_offset[i]) apb_write(rc_reg_offset[i], rc_reg_value[i]);
    apb_write(AST_REG_CTRL, rc_ctrl);

    stops           = 0;
    full_continues  = 0;
    restops_checked = 0;
    after_full      = 1'b0;
    ever_full       = 1'b0;
    last_resume     = '0;
    forever begin
      apb_read(AST_REG_STATUS, status);
      if (st_done(status) && !st_busy(status)) break;
      if (!status[3]) continue;

      // stopped: what is stored so far must be a prefix of the expected log
      stops++;
      label  = $sformatf("continue_full stop %0d", stops);
      count  = status[20:16];
      group  = status[14:12];
      stored = rc_seen.size() + count;
      apb_read(AST_REG_RESUME_LO, resume_lo);
      apb_read(AST_REG_RESUME_HI, resume_hi);
      apb_read(AST_REG_SKIP_LO, skip_lo);
      apb_read(AST_REG_SKIP_HI, skip_hi);
      resume = {resume_hi[7:0], resume_lo, resume_hi[10:8]};
      $display("%s: group %0d, FIFO_COUNT %0d, %0d read, SKIP %0h:%0d, RESUME %0h:%0d valid %0d",
               label, group, count, rc_seen.size(), {skip_hi[7:0], skip_lo}, skip_hi[10:8],
               {resume_hi[7:0], resume_lo}, resume_hi[10:8], resume_hi[16]);
      check(resume_hi[16], $sformatf("%s: RESUME not valid while STOPPED", label));
      check(stored <= rc_expected.size(), $sformatf(
            "%s: %0d records held, only %0d expected", label, stored, rc_expected.size()));
      if (stored > 0 && stored <= rc_expected.size() &&
          port_group(rc_expected[stored-1].port) == group)
        check(resume > record_position(rc_expected[stored-1]), $sformatf(
              "%s: RESUME %0h not above the last stored record '%s'", label, resume,
              record_text(rc_expected[stored-1])));
      if (stored < rc_expected.size() && port_group(rc_expected[stored].port) == group)
        check(resume <= record_position(rc_expected[stored]), $sformatf(
              "%s: RESUME %0h beyond the next record '%s', which would be lost", label, resume,
              record_text(rc_expected[stored])));

      // the rerun after a full-FIFO CONTINUE stores nothing and stops at SKIP
      if (after_full) begin
        restops_checked++;
        check(count == AST_FIFO_DEPTH, $sformatf(
              "%s: FIFO_COUNT %0d after a rerun with the FIFO full", label, count));
        check({skip_hi[7:0], skip_lo, skip_hi[10:8]} == last_resume, $sformatf(
              "%s: SKIP %0h, expected the RESUME %0h written by CONTINUE", label,
              {skip_hi[7:0], skip_lo, skip_hi[10:8]}, last_resume));
        if (stored < rc_expected.size())
          check(resume == record_position(rc_expected[stored]), $sformatf(
                "%s: RESUME %0h, expected %0h of the first record that found no slot '%s'",
                label, resume, record_position(rc_expected[stored]),
                record_text(rc_expected[stored])));
        check(status[5], $sformatf("%s: STATUS %08h without OVERFLOW after a lost slot", label,
                                   status));
      end
      if (count == AST_FIFO_DEPTH) ever_full = 1'b1;
      last_resume = resume;

      // CONTINUE without popping until the FIFO has been full full_limit times
      after_full = 1'b0;
      if (count == AST_FIFO_DEPTH && full_continues < full_limit && stored < rc_expected.size() &&
          port_group(rc_expected[stored].port) == group) begin
        full_continues++;
        after_full = 1'b1;
        $display("%s: CONTINUE %0d with the FIFO full", label, full_continues);
      end else if (count == AST_FIFO_DEPTH || full_continues >= full_limit) begin
        rc_drain(label);
      end
      apb_write(AST_REG_CTRL, (rc_ctrl & 32'h70) | 32'h4);
    end

    // end of run
    check(!after_full, "continue_full: run ended after a full-FIFO CONTINUE instead of stopping");
    rc_drain("continue_full end");
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    $display("continue_full: STATUS %08h UNTESTED %08h, %0d stops, %0d full-FIFO CONTINUEs",
             status, untested, stops, full_continues);
    check(rc_seen.size() == rc_expected.size(), $sformatf(
          "continue_full: %0d records read, %0d expected", rc_seen.size(), rc_expected.size()));
    check(full_continues == full_limit && restops_checked == full_limit, $sformatf(
          "continue_full: %0d full-FIFO CONTINUEs and %0d stops after them, %0d wanted",
          full_continues, restops_checked, full_limit));
    check(status[2] == rc_end_fields[0] && untested[7:0] == rc_end_fields[1] &&
          status[11:8] == rc_end_fields[3], $sformatf(
          "continue_full: PASS %0d UNTESTED %0h ERR %0d, expected %0d %0h %0d", status[2],
          untested[7:0], status[11:8], rc_end_fields[0], rc_end_fields[1], rc_end_fields[3]));
    check(status[5] == (rc_end_fields[2] || full_continues > 0), $sformatf(
          "continue_full: OVERFLOW %0d, expected %0d", status[5],
          rc_end_fields[2] || full_continues > 0));
    check(ever_full, "continue_full: the FIFO was never full at a stop");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  function automatic bit is_runctl_test(input string name);
    return name == "continue_full";
  endfunction

  task automatic run_runctl_test(input string name);
    string path;
    int    full_limit;
    path       = "dv/tests/cases/a4_stuckcol_stop";
    full_limit = 2;
    void'($value$plusargs("runctl_case=%s", path));
    void'($value$plusargs("full_continues=%d", full_limit));
    if (name == "continue_full") test_continue_full(path, full_limit);
    else $fatal(1, "unknown test %s", name);
  endtask
