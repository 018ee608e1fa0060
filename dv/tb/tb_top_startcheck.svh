// ============================================================================
// tb_top_startcheck.svh : start edge rule and start-check tests
// ============================================================================

  // --------------------------------------------------------------------------
  // Configuration writes and the start edge
  // --------------------------------------------------------------------------
  // Edges of the configuration writes that took effect since reset, newest
  // last. An APB write is known to the edge. A TDR write is kept as the window
  // its Update-DR allows: two to three edges after the first clk edge after
  // the issue edge, plus one edge of APB priority.
  int config_edge_lo[$];
  int config_edge_hi[$];

  always @(negedge rst_n) begin
    config_edge_lo.delete();
    config_edge_hi.delete();
  end

  function automatic bit is_config_register(input logic [11:0] address);
    logic [11:0] word;
    word = {address[11:2], 2'b00};
    if (word >= AST_REG_ORDER0 && word < AST_REG_ORDER0 + 12'h040) return 1'b1;
    return word == AST_REG_PORT_EN || word == AST_REG_GRANT_TIMEOUT || word == AST_REG_PAUSE0 ||
        word == AST_REG_PAUSE1 || word == AST_REG_LOOP0 || word == AST_REG_LOOP1 ||
        word == AST_REG_MASK0 || word == AST_REG_MASK1 || word == AST_REG_MASK2 ||
        word == AST_REG_SEED || word == AST_REG_IO_SELECT || word == AST_REG_TR_CTRL ||
        word == AST_REG_TR_BASE;
  endfunction

  // A TDR write is noted only when its result is read, after later APB writes,
  // so the queues are kept in edge order.
  function automatic void note_config_write(input int edge_lo, input int edge_hi);
    int position;
    position = config_edge_lo.size();
    while (position > 0 && config_edge_lo[position-1] > edge_lo) position--;
    config_edge_lo.insert(position, edge_lo);
    config_edge_hi.insert(position, edge_hi);
    if (config_edge_lo.size() > 8) begin
      void'(config_edge_lo.pop_front());
      void'(config_edge_hi.pop_front());
    end
  endfunction

  // APB access completed at access_edge
  function automatic void note_apb_access(input bit write, input logic [11:0] address,
                                          input logic [3:0] strobe, input logic error,
                                          input int access_edge);
    if (write && error === 1'b0 && strobe != 4'h0 && is_config_register(address))
      note_config_write(access_edge, access_edge);
  endfunction

  // TDR command taken at Update-DR time update_time and completed without error
  function automatic void note_tdr_access(input bit write, input logic [11:0] address,
                                          input logic error, input longint update_time);
    int first;
    first = first_edge_after_issue(update_time);
    if (write && error === 1'b0 && is_config_register(address))
      note_config_write(first + 2, first + 4);
  endfunction

  // s = max(a, w + 3) with the newest write at or before a; hi takes the late bound
  function automatic int start_edge_bound(input int request, input bit late);
    int start;
    start = request;
    for (int i = config_edge_lo.size() - 1; i >= 0; i--) begin
      if (config_edge_lo[i] <= request) begin
        int written;
        written = late ? config_edge_hi[i] : config_edge_lo[i];
        if (written + 3 > start) start = written + 3;
        break;
      end
    end
    return start;
  endfunction

  function automatic int start_edge_after(input int request);
    return start_edge_bound(request, 1'b0);
  endfunction

  // --------------------------------------------------------------------------
  // Run start monitor
  // --------------------------------------------------------------------------
  // A run never starts within two edges after a configuration write that took
  // effect, whoever made the request. A hold_req rising from all low is a run
  // start.
  bit hold_seen_before = 1'b0;
  int done_fall_edge = -1;
  bit done_seen_before = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_seen_before = 1'b0;
      done_seen_before = 1'b0;
    end else begin
      int n;
      n = edge_n;
      if (done_seen_before && done !== 1'b1) done_fall_edge = n - 1;
      done_seen_before = (done === 1'b1);
      if (hold_req !== '0 && !hold_seen_before) begin
        for (int i = config_edge_lo.size() - 1; i >= 0; i--) begin
          if (config_edge_lo[i] <= n - 1) begin
            check(n - 1 >= config_edge_lo[i] + 3, $sformatf(
                  "run started at edge %0d, %0d edges after a configuration write at %0d",
                  n - 1,
                  n - 1 - config_edge_lo[i],
                  config_edge_lo[i]
                  ));
            break;
          end
        end
      end
      hold_seen_before = (hold_req !== '0);
    end
  end

  // --------------------------------------------------------------------------
  // Scenarios from the model
  // --------------------------------------------------------------------------
  typedef struct {
    string       name;
    logic [31:0] ctrl;
    int          setup_first;
    int          setup_count;
    bit          refuses;
    logic [11:0] refuse_offset;
    logic [31:0] refuse_value;
    int          refuse_code;
    logic [11:0] accept_offset;
    logic [31:0] accept_value;
    int          accept_pass;
    int          cycles_first;
    int          cycles_count;
  } scenario_t;

  scenario_t        scenario_list        [$];
  logic      [11:0] scenario_setup_offset[$];
  logic      [31:0] scenario_setup_value [$];
  int               scenario_cycle_group [$];
  int               scenario_cycle_count [$];

  task automatic scenario_load(input string path);
    int            fd;
    int            line_number;
    string         line;
    string_queue_t tokens;
    scenario_t     item;
    bit            open;
    bit            ok;
    bit            ok_all;
    scenario_list.delete();
    open = 1'b0;
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "startcheck: no scenario file %s", path);
    line_number = 0;
    while (!$feof(
        fd
    )) begin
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
      end else if (tokens[0] == "scenario" && tokens.size() == 3 && !open) begin
        item.name = tokens[1];
        item.refuses = 1'b0;
        item.refuse_code = 0;
        item.setup_count = 0;
        item.cycles_count = 0;
        item.ctrl = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok && item.ctrl[0];
        item.setup_first = scenario_setup_offset.size();
        item.cycles_first = scenario_cycle_group.size();
        open = 1'b1;
      end else if (tokens[0] == "setup" && tokens.size() == 3 && open) begin
        scenario_setup_offset.push_back(parse_number(tokens[1], 1'b1, ok));
        ok_all &= ok;
        scenario_setup_value.push_back(parse_number(tokens[2], 1'b1, ok));
        ok_all &= ok;
        item.setup_count++;
      end else if (tokens[0] == "refuse" && tokens.size() == 4 && open) begin
        item.refuses = 1'b1;
        item.refuse_offset = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok;
        item.refuse_value = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok;
        item.refuse_code = parse_number(tokens[3], 1'b0, ok);
        ok_all &= ok && item.refuse_code != 0;
      end else if (tokens[0] == "accept" && tokens.size() == 4 && open) begin
        item.accept_offset = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok;
        item.accept_value = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok;
        item.accept_pass = parse_number(tokens[3], 1'b0, ok);
        ok_all &= ok;
      end else if (tokens[0] == "cycles" && tokens.size() == 3 && open) begin
        scenario_cycle_group.push_back(parse_number(tokens[1], 1'b0, ok));
        ok_all &= ok;
        scenario_cycle_count.push_back(parse_number(tokens[2], 1'b0, ok));
        ok_all &= ok;
        item.cycles_count++;
      end else if (tokens[0] == "done" && tokens.size() == 1 && open) begin
        ok_all &= item.cycles_count > 0;
        scenario_list.push_back(item);
        open = 1'b0;
      end else begin
        ok_all = 1'b0;
      end
      if (!ok_all) $fatal(1, "%s line %0d: unparsed line '%s'", path, line_number, line);
    end
    $fclose(fd);
    if (open || scenario_list.size() == 0) $fatal(1, "%s: no complete scenario", path);
  endtask

  function automatic int scenario_find(input string name);
    foreach (scenario_list[i]) if (scenario_list[i].name == name) return i;
    $fatal(1, "startcheck: no scenario %s", name);
    return -1;
  endfunction

  task automatic scenario_setup(input scenario_t item);
    for (int i = 0; i < item.setup_count; i++)
      apb_write(scenario_setup_offset[item.setup_first+i],
                scenario_setup_value[item.setup_first+i]);
  endtask

  // --------------------------------------------------------------------------
  // Outcome of one start request
  // --------------------------------------------------------------------------
  // A start that is refused instead leaves DONE high, so the wait is bounded.
  task automatic wait_done_rise_until(input string label, input int count_before,
                                      input int last_edge, output bit seen);
    while (done_rise_count == count_before && edge_n < last_edge) @(posedge clk);
    seen = (done_rise_count != count_before);
    check(seen, $sformatf("%s: no end of run by edge %0d", label, last_edge));
  endtask

  // A refused start raises no hold_req, sets DONE at s and writes the code.
  task automatic expect_refused_start(input string label, input int code, input int start_lo,
                                      input int start_hi, input int done_before,
                                      input bit done_was);
    logic [31:0] status;
    wait_edge(start_hi + 8);
    if (!done_was)
      check(
          done_rise_count == done_before + 1 && done_rise_edge >= start_lo &&
            done_rise_edge <= start_hi,
          $sformatf(
          "%s: DONE rose %0d times, last at %0d, expected once at %0d..%0d",
          label,
          done_rise_count - done_before,
          done_rise_edge,
          start_lo,
          start_hi
          ));
    check(!any_hold_seen, $sformatf("%s: hold_req rose for a refused start", label));
    apb_read(AST_REG_STATUS, status);
    $display("%s: refused, DONE at %0d, expected %0d..%0d, STATUS %08h", label, done_rise_edge,
             start_lo, start_hi, status);
    check(st_err(status) == code && st_done(status) && !st_pass(status) && !st_busy(status),
          $sformatf("%s: STATUS %08h, expected DONE with ERR %0d", label, status, code));
  endtask

  // An accepted start raises hold_req of the first group at s; the run is
  // checked group by group against the model's release-minus-grant counts.
  task automatic expect_run_start(input string label, input scenario_t item, input int start_lo,
                                  input int start_hi, input int first_hold, input int done_before,
                                  input bit done_was);
    logic [31:0] status;
    bit          seen;
    wait_done_rise_until(label, done_before, start_hi + 100_000, seen);
    if (!seen) return;
    @(posedge clk);
    check(holds.size() - first_hold == item.cycles_count, $sformatf(
          "%s: %0d holds, the model has %0d groups",
          label,
          holds.size() - first_hold,
          item.cycles_count
          ));
    if (holds.size() - first_hold != item.cycles_count) return;
    $display("%s: hold_req at %0d, expected %0d..%0d", label, holds[first_hold].h, start_lo,
             start_hi);
    check(holds[first_hold].h >= start_lo && holds[first_hold].h <= start_hi, $sformatf(
          "%s: hold_req rose at %0d, start edge %0d..%0d",
          label,
          holds[first_hold].h,
          start_lo,
          start_hi
          ));
    if (done_was)
      check(done_fall_edge == holds[first_hold].h, $sformatf(
            "%s: DONE fell at %0d, hold_req rose at %0d", label, done_fall_edge, holds[first_hold].h
            ));
    for (int i = 0; i < item.cycles_count; i++) begin
      hold_t record;
      record = holds[first_hold+i];
      check(record.granted && record.group == scenario_cycle_group[item.cycles_first+i], $sformatf(
            "%s: hold %0d of group %0d (granted %0d), expected group %0d",
            label,
            i,
            record.group,
            record.granted,
            scenario_cycle_group[item.cycles_first+i]
            ));
      check(record.r - record.g == scenario_cycle_count[item.cycles_first+i], $sformatf(
            "%s: group %0d release minus grant %0d, model %0d",
            label,
            record.group,
            record.r - record.g,
            scenario_cycle_count[item.cycles_first+i]
            ));
      if (i > 0)
        check(record.h == holds[first_hold+i-1].r, $sformatf(
              "%s: group %0d hold at %0d, previous release %0d",
              label,
              record.group,
              record.h,
              holds[first_hold+i-1].r
              ));
    end
    check(done_rise_edge == holds[$].r, $sformatf(
          "%s: DONE rose at %0d, last release %0d", label, done_rise_edge, holds[$].r));
    apb_read(AST_REG_STATUS, status);
    check(st_done(status) && !st_busy(status) && st_err(status) == 0 && st_pass(status
          ) == item.accept_pass, $sformatf(
          "%s: STATUS %08h, expected DONE, ERR 0 and PASS %0d", label, status, item.accept_pass));
  endtask

  // --------------------------------------------------------------------------
  // One register flip followed by START in the next bus transfer
  // --------------------------------------------------------------------------
  task automatic flip_and_start(input string label, input scenario_t item, input bit refuse);
    logic [11:0] offset;
    logic [31:0] value;
    int          write_lo;
    int          write_hi;
    int          request_lo;
    int          request_hi;
    int          start_lo;
    int          start_hi;
    int          first_hold;
    int          done_before;
    bit          done_was;
    offset        = refuse ? item.refuse_offset : item.accept_offset;
    value         = refuse ? item.refuse_value : item.accept_value;
    first_hold    = holds.size();
    done_before   = done_rise_count;
    done_was      = (done === 1'b1);
    any_hold_seen = 1'b0;

    apb_write(offset, value);
    if (bus_via_tdr) begin
      write_lo = first_edge_after_issue(tdr_command_time) + 2;
      write_hi = write_lo + 1;
    end else begin
      write_lo = apb_edge;
      write_hi = apb_edge;
    end
    apb_write(AST_REG_CTRL, item.ctrl);
    if (bus_via_tdr) begin
      request_lo = first_edge_after_issue(tdr_command_time) + 2;
      request_hi = request_lo + 1;
    end else begin
      request_lo = apb_edge;
      request_hi = apb_edge;
      check(request_lo == write_lo + 2, $sformatf(
            "%s: START at %0d, not in the transfer after the write at %0d",
            label,
            request_lo,
            write_lo
            ));
    end
    start_lo = start_edge_bound(request_lo, 1'b0);
    start_hi = start_edge_bound(request_hi, 1'b1);
    if (!bus_via_tdr)
      check(start_lo == write_lo + 3, $sformatf(
            "%s: testbench start edge %0d, w + 3 is %0d", label, start_lo, write_lo + 3));
    $display("%s: %03h = %08h at %0d..%0d, START %02h at %0d..%0d, start edge %0d..%0d", label,
             offset, value, write_lo, write_hi, item.ctrl, request_lo, request_hi, start_lo,
             start_hi);
    if (refuse)
      expect_refused_start(label, item.refuse_code, start_lo, start_hi, done_before, done_was);
    else expect_run_start(label, item, start_lo, start_hi, first_hold, done_before, done_was);
  endtask

  task automatic test_startcheck_flips();
    scenario_load($sformatf("dv/tests/cases/startcheck_%s.steps", startcheck_geometry()));
    set_acks(ACK_ALWAYS, 0);
    exp_active = 1'b0;
    foreach (scenario_list[i]) begin
      scenario_t item;
      item = scenario_list[i];
      reset_block(1'b0, 1);
      scenario_setup(item);
      if (item.refuses) flip_and_start({item.name, " refused"}, item, 1'b1);
      flip_and_start({item.name, " accepted"}, item, 1'b0);
    end
  endtask

  function automatic string startcheck_geometry();
    case (CLUSTER)
      0: return "a4";
      default: $fatal(1, "startcheck: no scenario file for cluster %0d", CLUSTER);
    endcase
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Start requests while a start is pending
  // --------------------------------------------------------------------------
  // por_start first sampled high at edge target; called before that edge
  task automatic por_rise_at(input int target);
    por_start = 1'b0;
    while (edge_n < target - 1) @(posedge clk);
    @(negedge clk);
    por_start = 1'b1;
  endtask

  // power-on program with its op stream checked
  task automatic pending_setup();
    set_acks(ACK_ALWAYS, 0);
    por_start = 1'b0;
    reset_block(1'b0, 1);
    model_program(power_on_program, 1, 1);
    exp_active = 1'b1;
  endtask

  task automatic pending_run_check(input string label, input int start_edge, input int first_hold,
                                   input int done_before);
    logic [31:0] status;
    bit          seen;
    wait_done_rise_until(label, done_before, start_edge + 100_000, seen);
    if (!seen) return;
    @(posedge clk);
    repeat (20) @(posedge clk);
    check(done_rise_count == done_before + 1 && holds.size() - first_hold == count_groups(),
          $sformatf(
          "%s: %0d DONE rises and %0d holds, expected one run",
          label,
          done_rise_count - done_before,
          holds.size() - first_hold
          ));
    if (holds.size() > first_hold) begin
      $display("%s: hold_req at %0d, expected %0d, release %0d", label, holds[first_hold].h,
               start_edge, holds[$].r);
      check(holds[first_hold].h == start_edge, $sformatf(
            "%s: hold_req rose at %0d, expected the start edge %0d",
            label,
            holds[first_hold].h,
            start_edge
            ));
    end
    check(hold_req === '0 && done === 1'b1, $sformatf(
          "%s: hold_req %b done %b 20 edges after the run, a second run started",
          label,
          hold_req,
          done
          ));
    apb_read(AST_REG_STATUS, status);
    check(st_done(status) && st_pass(status) && !st_busy(status) && st_err(status
          ) == 0 && status[7:3] == 0, $sformatf("%s: STATUS %08h after the run", label, status));
  endtask

  // A configuration write at w, a por_start rise at w + 1, then one bus
  // transfer at w + 2 while the start is pending until w + 3.
  task automatic pending_transfer(input string label, input logic [11:0] address,
                                  input logic [31:0] data, input bit refused);
    logic [31:0] prior;
    logic [31:0] after;
    logic        error;
    int          written;
    int          first_hold;
    int          done_before;
    pending_setup();
    apb_read(address, prior);
    first_hold  = holds.size();
    done_before = done_rise_count;
    apb_write(AST_REG_PAUSE1, 32'h1);
    written = apb_edge;
    @(negedge clk);
    por_start = 1'b1;
    apb_write_error(address, data, error);
    check(apb_edge == written + 2, $sformatf(
          "%s: transfer at %0d, write at %0d", label, apb_edge, written));
    check(error === refused, $sformatf("%s: pslverr %b, expected %b", label, error, refused));
    check(start_edge_after(written + 1) == written + 3, "pending: testbench start edge rule");
    pending_run_check(label, written + 3, first_hold, done_before);
    por_start = 1'b0;
    if (address != AST_REG_CTRL) begin
      apb_read(address, after);
      check(after == prior, $sformatf(
            "%s: %03h reads %08h, %08h before the refused write", label, address, after, prior));
    end else begin
      apb_read(AST_REG_CTRL, after);
      check(after[6:4] == data[6:4], $sformatf(
            "%s: CTRL %08h, MODE and TRANSPARENT written as %0h while pending",
            label,
            after,
            data[6:4]
            ));
    end
  endtask

  // A CTRL write at w + 2 + delay, while pending up to s = w + 3, whose MODE
  // or TRANSPARENT makes the start refused at s
  task automatic pending_mode_refused(input string label, input logic [31:0] data, input int code,
                                      input int delay);
    logic [31:0] after;
    logic        error;
    int          written;
    int          done_before;
    pending_setup();
    exp_active    = 1'b0;
    done_before   = done_rise_count;
    any_hold_seen = 1'b0;
    apb_write(AST_REG_PAUSE1, 32'h1);
    written = apb_edge;
    @(negedge clk);
    por_start = 1'b1;
    if (delay > 0) @(posedge clk);
    apb_write_error(AST_REG_CTRL, data, error);
    check(apb_edge == written + 2 + delay && error === 1'b0, $sformatf(
          "%s: CTRL write at %0d with pslverr %b, write at %0d", label, apb_edge, error, written));
    expect_refused_start(label, code, written + 3, written + 3, done_before, 1'b0);
    por_start = 1'b0;
    apb_read(AST_REG_CTRL, after);
    check(
        after[6:4] == data[6:4], $sformatf(
        "%s: CTRL %08h, MODE and TRANSPARENT written as %0h while pending", label, after, data[6:4]
        ));
  endtask

  // MODE and TRANSPARENT set while idle and cleared while pending: the start
  // runs as a normal march run
  task automatic pending_mode_cleared(input string label, input logic [31:0] preset);
    logic [31:0] after;
    logic        error;
    int          written;
    int          first_hold;
    int          done_before;
    pending_setup();
    apb_write(AST_REG_CTRL, preset);
    apb_read(AST_REG_CTRL, after);
    check(after[6:4] == preset[6:4], $sformatf("%s: CTRL %08h while idle", label, after));
    first_hold  = holds.size();
    done_before = done_rise_count;
    apb_write(AST_REG_PAUSE1, 32'h1);
    written = apb_edge;
    @(negedge clk);
    por_start = 1'b1;
    apb_write_error(AST_REG_CTRL, 32'h0, error);
    check(apb_edge == written + 2 && error === 1'b0, $sformatf(
          "%s: CTRL write at %0d with pslverr %b, write at %0d", label, apb_edge, error, written));
    pending_run_check(label, written + 3, first_hold, done_before);
    por_start = 1'b0;
    apb_read(AST_REG_CTRL, after);
    check(after[6:4] == 3'd0, $sformatf("%s: CTRL %08h after the run", label, after));
  endtask

  // A configuration write at w, a por_start rise at w + 1 and an ABORT at
  // w + 2 + delay, which is still in the pending window up to s = w + 3. The
  // ABORT acts at x = s + 1, the grant edge, so no op issues.
  task automatic pending_abort(input string label, input int delay);
    logic [31:0] status;
    logic [31:0] untested;
    int          written;
    int          start_edge;
    int          first_hold;
    int          first_op;
    int          done_before;
    int          lg;
    bit          seen;
    pending_setup();
    first_hold  = holds.size();
    first_op    = mem_op_edges[0].size();
    done_before = done_rise_count;
    apb_write(AST_REG_PAUSE1, 32'h1);
    written    = apb_edge;
    start_edge = written + 3;
    abort_x    = start_edge + 1;
    @(negedge clk);
    por_start = 1'b1;
    if (delay > 0) @(posedge clk);
    apb_write(AST_REG_CTRL, 32'h2);
    check(apb_edge == written + 2 + delay, $sformatf(
          "%s: ABORT at %0d, intended %0d", label, apb_edge, written + 2 + delay));
    wait_done_rise_until(label, done_before, start_edge + 1000, seen);
    por_start = 1'b0;
    if (!seen) begin
      abort_x = -1;
      return;
    end
    @(posedge clk);
    repeat (20) @(posedge clk);
    check(done_rise_count == done_before + 1 && holds.size() - first_hold == 1, $sformatf(
          "%s: %0d DONE rises and %0d holds, expected one aborted hold",
          label,
          done_rise_count - done_before,
          holds.size() - first_hold
          ));
    if (holds.size() > first_hold) begin
      lg = group_lat(holds[first_hold].group);
      $display("%s: ABORT at %0d, hold_req at %0d, grant %0d, release %0d, expected %0d and %0d",
               label, written + 2 + delay, holds[first_hold].h, holds[first_hold].g,
               holds[first_hold].r, start_edge, abort_x + lg + 4);
      check(holds[first_hold].h == start_edge, $sformatf(
            "%s: hold_req rose at %0d, expected the start edge %0d",
            label,
            holds[first_hold].h,
            start_edge
            ));
      check(holds[first_hold].r == abort_x + lg + 4 && done_rise_edge == holds[first_hold].r,
            $sformatf(
            "%s: release at %0d and DONE at %0d, expected x + Lg + 4 = %0d",
            label,
            holds[first_hold].r,
            done_rise_edge,
            abort_x + lg + 4
            ));
    end
    check(mem_op_edges[0].size() == first_op, $sformatf(
          "%s: %0d memory ops after an ABORT that acts at the grant edge",
          label,
          mem_op_edges[0].size() - first_op
          ));
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    check(st_done(status) && status[6] && !st_pass(status) && !st_busy(status) && st_err(status
          ) == 0, $sformatf("%s: STATUS %08h, expected DONE and ABORTED", label, status));
    check(untested == port_count_mask(), $sformatf("%s: UNTESTED %08h", label, untested));
    check(done === 1'b1 && pass === 1'b0, $sformatf("%s: done %b pass %b pins", label, done, pass));
    abort_x = -1;
  endtask

  // A held ABORT has no effect when the start it waits for is refused, and a
  // later start runs to its end.
  task automatic pending_abort_refused(input string label, input logic [11:0] address,
                                       input logic [31:0] data, input int code,
                                       input logic [31:0] restore);
    logic [31:0] status;
    int          written;
    int          first_hold;
    int          done_before;
    pending_setup();
    exp_active    = 1'b0;
    done_before   = done_rise_count;
    any_hold_seen = 1'b0;
    apb_write(address, data);
    written = apb_edge;
    @(negedge clk);
    por_start = 1'b1;
    apb_write(AST_REG_CTRL, 32'h2);
    check(apb_edge == written + 2, $sformatf(
          "%s: ABORT at %0d, write at %0d", label, apb_edge, written));
    expect_refused_start(label, code, written + 3, written + 3, done_before, 1'b0);
    por_start = 1'b0;
    apb_read(AST_REG_STATUS, status);
    check(!status[6], $sformatf("%s: STATUS %08h, ABORTED set by a held ABORT", label, status));

    apb_write(address, restore);
    exp_active  = 1'b1;
    first_hold  = holds.size();
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h1);
    pending_run_check({label, ", then START"}, start_edge_after(apb_edge), first_hold, done_before);
  endtask

  // a por_start rise at the edge of a configuration write
  task automatic por_with_write(input string label, input logic [11:0] address,
                                input logic [31:0] data, input int code);
    logic [31:0] value;
    int          written;
    int          first_hold;
    int          done_before;
    bit          done_was;
    first_hold  = holds.size();
    done_before = done_rise_count;
    done_was    = (done === 1'b1);
    any_hold_seen = 1'b0;
    por_start = 1'b0;
    @(posedge clk);
    fork
      apb_write(address, data);
      begin
        @(posedge clk);
        @(negedge clk);
        por_start = 1'b1;
      end
    join
    written = apb_edge;
    check(start_edge_after(written) == written + 3, "por_with_write: testbench start edge rule");
    if (code != 0) begin
      expect_refused_start(label, code, written + 3, written + 3, done_before, done_was);
    end else begin
      pending_run_check(label, written + 3, first_hold, done_before);
    end
    apb_read(address, value);
    check(value == data, $sformatf(
          "%s: %03h reads %08h, the write at the por_start edge was lost", label, address, value));
    por_start = 1'b0;
  endtask

  task automatic test_startcheck_pending();
    scenario_t        item;
    logic      [31:0] prior;
    logic      [31:0] status;
    int               written;
    int               first_hold;
    int               done_before;
    scenario_load($sformatf("dv/tests/cases/startcheck_%s.steps", startcheck_geometry()));
    item = scenario_list[scenario_find("port_en")];

    pending_transfer("ORDER1 write while pending", AST_REG_ORDER0 + 12'h4, 32'h0000_0015, 1'b1);
    pending_transfer("PORT_EN write while pending", AST_REG_PORT_EN, 32'h0, 1'b1);
    pending_transfer("START while pending", AST_REG_CTRL, 32'h1, 1'b0);
    pending_transfer("CONTINUE while pending", AST_REG_CTRL, 32'h4, 1'b0);

    // MODE and TRANSPARENT are taken while pending and checked at s
    pending_transfer("MODE 1 while pending", AST_REG_CTRL, 32'h10, 1'b0);
    pending_mode_refused("MODE 3 while pending", 32'h30, 7, 0);
    pending_mode_refused("MODE 3 at the start edge", 32'h30, 7, 1);
    pending_mode_refused("TRANSPARENT while pending", 32'h40, 8, 0);
    pending_mode_cleared("MODE 3 cleared while pending", 32'h30);
    pending_mode_cleared("TRANSPARENT cleared while pending", 32'h40);

    // ABORT is held and acts at s + 1 unless the start is refused
    pending_abort("ABORT one edge after the request", 0);
    pending_abort("ABORT at the start edge", 1);
    pending_abort_refused("ABORT while pending a refused start", item.refuse_offset,
                          item.refuse_value, item.refuse_code, item.accept_value);

    // por_start rise and a configuration write at one edge
    pending_setup();
    por_with_write("PORT_EN cleared at the por_start edge", item.refuse_offset, item.refuse_value,
                   item.refuse_code);
    por_with_write("PORT_EN set at the por_start edge", item.accept_offset,
                   item.accept_value & 32'h1, 0);

    // a pending start changes no STATUS bit
    apb_read(AST_REG_STATUS, prior);
    first_hold  = holds.size();
    done_before = done_rise_count;
    apb_write(AST_REG_PAUSE1, 32'h1);
    written = apb_edge;
    @(negedge clk);
    por_start = 1'b1;
    apb_read(AST_REG_STATUS, status);
    check(apb_edge == written + 2 && status == prior, $sformatf(
          "STATUS read while pending: %08h at %0d, %08h before the request", status, apb_edge, prior
          ));
    pending_run_check("STATUS read while pending", written + 3, first_hold, done_before);
    por_start = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Power-on start around reset
  // --------------------------------------------------------------------------
  task automatic por_reset_trial(input string label, input int delay);
    int first_hold;
    int done_before;
    set_acks(ACK_ALWAYS, 0);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    first_hold  = holds.size();
    done_before = done_rise_count;
    por_start   = (delay < 0);
    reset_block(1'b0, 1);
    // the first edge at which the clk domain acts is reset_exit_edge + 1
    if (delay >= 0) por_rise_at(reset_exit_edge + 1 + delay);
    pending_run_check(label, reset_exit_edge + 1 + ((delay < 0) ? 0 : delay), first_hold,
                      done_before);
    por_start = 1'b0;
  endtask

  task automatic test_startcheck_por();
    por_reset_trial("por_start held through reset", -1);
    por_reset_trial("por_start at the first edge out of reset", 0);
    por_reset_trial("por_start at the second edge out of reset", 1);
  endtask

  // A configuration write placed in the access phase during reset completes at
  // the first edge out of reset, where a por_start held high through reset is
  // also sampled. The start waits for the check of the new value.
  task automatic por_write_trial(input string label, input logic [11:0] address,
                                 input logic [31:0] data, input int code);
    logic [31:0] value;
    logic        error;
    int          written;
    int          first_hold;
    int          done_before;
    set_acks(ACK_ALWAYS, 0);
    model_program(power_on_program, 1, 1);
    exp_active    = (code == 0);
    first_hold    = holds.size();
    done_before   = done_rise_count;
    any_hold_seen = 1'b0;
    por_start     = 1'b1;
    fork
      reset_block(1'b0, 1);
      begin
        wait (rst_n === 1'b0);
        @(posedge clk);
        apb_write_error(address, data, error);
        written = apb_edge;
      end
    join
    $display("%s: reset left at %0d, write accepted at %0d", label, reset_exit_edge, written);
    if (written != reset_exit_edge + 1 || error !== 1'b0) begin
      fail($sformatf(
           "%s: write at %0d with pslverr %b, not placed at the first edge out of reset %0d",
           label,
           written,
           error,
           reset_exit_edge + 1
           ));
      por_start = 1'b0;
      return;
    end
    if (code != 0) expect_refused_start(label, code, written + 3, written + 3, done_before, 1'b0);
    else pending_run_check(label, written + 3, first_hold, done_before);
    por_start = 1'b0;
    apb_read(address, value);
    check(value == data, $sformatf(
          "%s: %03h reads %08h, the write at the first edge was lost", label, address, value));
  endtask

  task automatic test_startcheck_por_write();
    scenario_t item;
    scenario_load($sformatf("dv/tests/cases/startcheck_%s.steps", startcheck_geometry()));
    item = scenario_list[scenario_find("port_en")];
    por_write_trial("PORT_EN cleared at the first edge out of reset", item.refuse_offset,
                    item.refuse_value, item.refuse_code);
    por_write_trial("SEED written at the first edge out of reset", AST_REG_SEED, 32'h0000_1234, 0);
  endtask

  // --------------------------------------------------------------------------
  // TR_BASE over successive transparent runs
  // --------------------------------------------------------------------------
  localparam integer TR_WALK_RUNS = 5;

  // address range of port 0's memory ops since the last clear
  int tr_addr_lo;
  int tr_addr_hi;
  int tr_op_count;

  function automatic void tr_ops_clear();
    tr_addr_lo  = NEVER_EDGE;
    tr_addr_hi  = -1;
    tr_op_count = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && mem_req[0] === 1'b1) begin
      int address;
      address = mem_addr[AW-1:0];
      if (address < tr_addr_lo) tr_addr_lo = address;
      if (address > tr_addr_hi) tr_addr_hi = address;
      tr_op_count++;
    end
  end

  // one completed transparent run on the slice at base, then TR_BASE read back
  task automatic tr_base_run(input string label, input int size, input int base, input int next);
    logic [31:0] value;
    logic [31:0] status;
    int          done_before;
    int          lg;
    bit          seen;
    lg = group_lat(port_group(0));
    apb_read(AST_REG_TR_BASE, value);
    check(value == base, $sformatf(
          "%s: TR_BASE reads %0h before the run, expected %0h", label, value, base));
    tr_ops_clear();
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h41);
    wait_done_rise_until(label, done_before, apb_edge + 20 * size + 100, seen);
    if (!seen) return;
    @(posedge clk);
    apb_read(AST_REG_STATUS, status);
    check(st_done(status) && st_pass(status) && !st_busy(status) && st_err(status) == 0, $sformatf(
          "%s: STATUS %08h after the run", label, status));
    apb_read(AST_REG_TR_STATUS, value);
    check(value == 0, $sformatf("%s: TR_STATUS %08h", label, value));
    check(holds[$].granted && holds[$].r - holds[$].g == size + TR_K * size + lg + 4, $sformatf(
          "%s: release minus grant %0d, expected S + k*S + Lg + 4 = %0d",
          label,
          holds[$].r - holds[$].g,
          size + TR_K * size + lg + 4
          ));
    check(tr_op_count == (TR_K + 1) * size && tr_addr_lo == base && tr_addr_hi == base + size - 1,
          $sformatf(
          "%s: %0d ops on %0h..%0h, expected %0d on %0h..%0h",
          label,
          tr_op_count,
          tr_addr_lo,
          tr_addr_hi,
          (TR_K + 1) * size,
          base,
          base + size - 1
          ));
    apb_read(AST_REG_TR_BASE, value);
    $display("%s: slice %0h..%0h, TR_BASE %0h after the run, expected %0h", label, tr_addr_lo,
             tr_addr_hi, value, next);
    check(value == next, $sformatf("%s: TR_BASE %0h after the run, expected %0h", label, value, next
          ));
  endtask

  // a transparent start on the slice at base that ends without a grant
  task automatic tr_base_ungranted(input string label, input int base, input bit abort);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] untested;
    int          done_before;
    int          lg;
    int          x;
    bit          seen;
    lg = group_lat(port_group(0));
    tr_ops_clear();
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h41);
    x = -1;
    if (abort) begin
      apb_write(AST_REG_CTRL, 32'h2);
      x       = apb_edge;
      abort_x = x;
    end
    wait_done_rise_until(label, done_before, apb_edge + 1000, seen);
    abort_x = -1;
    if (!seen) return;
    @(posedge clk);
    check(!holds[$].granted && tr_op_count == 0, $sformatf(
          "%s: hold granted %0d, %0d memory ops", label, holds[$].granted, tr_op_count));
    if (abort)
      check(holds[$].r == x + lg + 4, $sformatf(
            "%s: release at %0d, ABORT at %0d, expected %0d", label, holds[$].r, x, x + lg + 4));
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    $display("%s: hold %0d release %0d, STATUS %08h UNTESTED %08h", label, holds[$].h, holds[$].r,
             status, untested);
    check(st_done(status) && !st_pass(status) && !st_busy(status) && st_err(status
          ) == 0 && (abort ? status[6] : status[15]), $sformatf(
          "%s: STATUS %08h, expected DONE with %s", label, status, abort ? "ABORTED" : "TIMEOUT"));
    apb_read(AST_REG_TR_BASE, value);
    check(value == base, $sformatf(
          "%s: TR_BASE %0h, expected it unchanged at %0h", label, value, base));
  endtask

  // A TR_BASE write at w, a por_start rise at w + 1 with TRANSPARENT set and
  // an ABORT held from w + 2. It acts at x = s + 1. With hold_ack already high
  // x is also the grant edge, and the ABORT counts as before the grant. A
  // grant_delay below 0 keeps hold_ack high.
  task automatic tr_base_pending_abort(input string label, input int base, input int grant_delay);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] untested;
    int          written;
    int          done_before;
    int          lg;
    int          x;
    bit          seen;
    bit          grant_at_x;
    lg = group_lat(port_group(0));
    if (grant_delay < 0) begin
      ack_mode[0] = ACK_ALWAYS;
    end else begin
      ack_mode[0]  = ACK_DELAY;
      ack_delay[0] = grant_delay;
    end
    apb_write(AST_REG_CTRL, 32'h40);
    tr_ops_clear();
    done_before = done_rise_count;
    apb_write(AST_REG_TR_BASE, base);
    written = apb_edge;
    x       = written + 4;
    abort_x = x;
    @(negedge clk);
    por_start = 1'b1;
    // TRANSPARENT is written again with the ABORT, so the start stays transparent
    apb_write(AST_REG_CTRL, 32'h42);
    wait_done_rise_until(label, done_before, x + 1000, seen);
    por_start = 1'b0;
    abort_x   = -1;
    if (!seen) return;
    @(posedge clk);
    // the pins show a grant at x only when hold_ack was already high
    grant_at_x = holds[$].granted && holds[$].g == x;
    $display("%s: write at %0d, hold %0d grant %0d release %0d, expected %0d, %s and %0d", label,
             written, holds[$].h, holds[$].g, holds[$].r, written + 3,
             grant_delay < 0 ? "x" : "none", x + lg + 4);
    check(
        holds[$].h == written + 3 && holds[$].r == x + lg + 4 && tr_op_count == 0 &&
            (grant_delay < 0 ? grant_at_x : !holds[$].granted),
        $sformatf(
        "%s: hold %0d, granted %0d at %0d, release %0d and %0d memory ops, expected hold %0d, %s, release %0d",
        label,
        holds[$].h,
        holds[$].granted,
        holds[$].g,
        holds[$].r,
        tr_op_count,
        written + 3,
        grant_delay < 0 ? "grant at x" : "no grant",
        x + lg + 4
        ));
    apb_read(AST_REG_STATUS, status);
    check(st_done(status) && status[6] && !st_pass(status) && !st_busy(status) && st_err(status
          ) == 0, $sformatf("%s: STATUS %08h, expected DONE and ABORTED", label, status));
    check(done === 1'b1 && pass === 1'b0, $sformatf("%s: done %b pass %b pins", label, done, pass));
    apb_read(AST_REG_TR_STATUS, value);
    check(value == 32'h0, $sformatf(
          "%s: TR_STATUS %08h, expected ABORT_HELD and MISMATCH 0 for an ABORT before the grant",
          label, value));
    apb_read(AST_REG_UNTESTED, untested);
    $display("%s: STATUS %08h TR_STATUS %08h UNTESTED %08h", label, status, value, untested);
    apb_read(AST_REG_TR_BASE, value);
    check(value == base, $sformatf(
          "%s: TR_BASE %0h, expected it unchanged at %0h", label, value, base));
  endtask

  // 48 words: S 16 walks 0, 16, 32 and wraps to 0; S 32 stays at 0
  task automatic test_startcheck_tr_base();
    int            walk16   [TR_WALK_RUNS+1] = '{0, 16, 32, 0, 16, 32};
    logic [  31:0] entries  [            16];
    logic [  31:0] value;
    logic [DW-1:0] old_words[             $];
    logic [DW-1:0] new_words[             $];
    if (port_words(0) != 48) begin
      fail($sformatf(
           "startcheck_tr_base: needs 48 words on port 0, cluster %0d has %0d",
           CLUSTER,
           port_words(
               0
           )
           ));
      return;
    end
    set_acks(ACK_ALWAYS, 0);
    for (int q = 0; q < NP; q++) case_faults[q].delete();
    exp_active = 1'b0;
    reset_block(1'b1, 23);
    tr_program(0, entries);
    write_program(entries);
    snapshot(0, old_words);

    apb_write(AST_REG_TR_CTRL, 32'h00);
    apb_write(AST_REG_TR_BASE, 32'h0);
    for (int i = 0; i < TR_WALK_RUNS; i++)
      tr_base_run($sformatf("S 16 run %0d", i), 16, walk16[i], walk16[i+1]);

    // low bits of TR_BASE are ignored
    apb_write(AST_REG_TR_CTRL, 32'h10);
    apb_write(AST_REG_TR_BASE, 32'h10);
    tr_base_run("S 32 run 0", 32, 0, 0);
    tr_base_run("S 32 run 1", 32, 0, 0);

    // a slice past WORDS is refused and TR_BASE is kept
    apb_write(AST_REG_TR_BASE, 32'h20);
    apb_read(AST_REG_TR_BASE, value);
    check(value == 32'h20, $sformatf("S 32 at 32: TR_BASE reads %0h", value));
    expect_refusal("S 32 at TR_BASE 32", 32'h41, 8);
    apb_read(AST_REG_TR_BASE, value);
    check(value == 32'h20, $sformatf("S 32 at 32: TR_BASE %0h after the refusal", value));

    // no grant: TR_BASE unchanged, then a completed run takes the same slice
    apb_write(AST_REG_TR_CTRL, 32'h00);
    apb_write(AST_REG_TR_BASE, 32'h10);
    ack_mode[0]  = ACK_DELAY;
    ack_delay[0] = 40;
    tr_base_ungranted("ABORT before the grant", 16, 1'b1);
    ack_mode[0] = ACK_NEVER;
    apb_write(AST_REG_GRANT_TIMEOUT, 32'd30);
    exp_timeout = 30;
    tr_base_ungranted("grant timeout", 16, 1'b0);
    exp_timeout = 0;
    tr_base_pending_abort("ABORT held by a pending start, late grant", 16, 20);
    tr_base_pending_abort("ABORT held by a pending start, hold_ack already high", 16, -1);
    set_acks(ACK_ALWAYS, 0);
    repeat (2) @(posedge clk);
    tr_base_run("S 16 after the ungranted runs", 16, 16, 32);

    snapshot(0, new_words);
    for (int a = 0; a < port_words(0); a++)
      check(new_words[a] === old_words[a], $sformatf(
            "port 0 address %0h holds %018h after the runs, %018h before",
            a,
            new_words[a],
            old_words[a]
            ));
  endtask

  // --------------------------------------------------------------------------
  // APB and TDR requests a fixed number of edges apart
  // --------------------------------------------------------------------------
  // With a tck period of two clk periods every Update-DR has the same phase to
  // clk, so the edges from Update-DR to the register bus access are the same
  // for every command. One TDR START right after reset measures them.
  int tdr_bus_delay = -1;

  task automatic mixed_calibrate();
    logic [TDR_LEN-1:0] result;
    int                 first_hold;
    int                 done_before;
    int                 first;
    bit                 seen;
    pending_setup();
    tdr_wait_ready(result);
    first_hold  = holds.size();
    done_before = done_rise_count;
    tdr_scan(tdr_command(1'b1, AST_REG_CTRL, 32'h1), result);
    first = first_edge_after_issue(tdr_update_time);
    tdr_wait_valid(result);
    wait_done_rise_until("mixed: TDR START after reset", done_before, first + 100_000, seen);
    @(posedge clk);
    if (holds.size() > first_hold) tdr_bus_delay = holds[first_hold].h - first;
    $display("mixed: TDR START Update-DR at %0d, first clk edge %0d, hold_req at %0d, delay %0d",
             tdr_update_time, first, (holds.size() > first_hold) ? holds[first_hold].h : -1,
             tdr_bus_delay);
    check(tdr_bus_delay == 2 || tdr_bus_delay == 3, $sformatf(
          "mixed: TDR access %0d edges after the first clk edge, not 2 or 3", tdr_bus_delay));
  endtask

  // A TDR command and an APB transfer whose access edge is offset from the
  // TDR's register bus access. The optional second APB transfer follows the
  // first one at once.
  task automatic mixed_pair(input logic [TDR_LEN-1:0] command, input logic [11:0] apb_address,
                            input logic [31:0] apb_data, input int offset, input bit second,
                            input logic [11:0] second_address, input logic [31:0] second_data,
                            output int tdr_edge, output int apb_access_edge, output logic apb_error,
                            output logic second_error, output logic [TDR_LEN-1:0] result);
    logic [TDR_LEN-1:0] captured;
    logic [       31:0] unused;
    if (!tdr_ready_known) tdr_wait_ready(captured);
    fork
      tdr_scan(command, captured);
      begin
        int target;
        wait (tdr_update === 1'b1);
        tdr_edge = first_edge_after_issue($time + tck_half) + tdr_bus_delay;
        target   = tdr_edge + offset;
        if (target > first_edge_after($time) + 1) begin
          do @(posedge clk); while (edge_n < target - 2);
        end
        apb_access(1'b1, apb_address, apb_data, 4'hF, unused, apb_error);
        apb_access_edge = apb_edge;
        if (second) apb_access(1'b1, second_address, second_data, 4'hF, unused, second_error);
        check(apb_access_edge == target, $sformatf(
              "mixed: APB access at %0d, intended %0d", apb_access_edge, target));
      end
    join
    tdr_wait_valid(result);
    note_tdr_access(command[TDR_CMD-1], {command[41:32], 2'b00}, result[TDR_ERROR],
                    tdr_update_time);
  endtask

  task automatic test_startcheck_mixed();
    scenario_t               item;
    logic      [TDR_LEN-1:0] result;
    logic      [       31:0] value;
    logic      [       31:0] prior;
    logic                    error;
    logic                    second_error;
    int                      tdr_edge;
    int                      access_edge;
    int                      first_hold;
    int                      done_before;
    bit                      done_was;
    if (tck_half != 10) begin
      fail($sformatf("startcheck_mixed: run with a tck half period of 10, not %0d", tck_half));
      return;
    end
    scenario_load($sformatf("dv/tests/cases/startcheck_%s.steps", startcheck_geometry()));
    item = scenario_list[scenario_find("pause0")];
    mixed_calibrate();
    if (tdr_bus_delay < 0) return;

    // APB write at w, TDR START at w + 1: refused at w + 3
    pending_setup();
    exp_active = 1'b0;
    scenario_setup(item);
    done_before   = done_rise_count;
    any_hold_seen = 1'b0;
    mixed_pair(tdr_command(1'b1, AST_REG_CTRL, item.ctrl), item.refuse_offset, item.refuse_value,
               -1, 1'b0, 12'h0, 32'h0, tdr_edge, access_edge, error, second_error, result);
    $display("mixed: APB refusing write at %0d, TDR START at %0d", access_edge, tdr_edge);
    check(error === 1'b0 && !result[TDR_ERROR], "mixed: APB write or TDR START got an error");
    expect_refused_start("APB write, TDR START one edge later", item.refuse_code, access_edge + 3,
                         access_edge + 3, done_before, 1'b0);

    // APB write at w, TDR START at w + 2: accepted at w + 3
    first_hold  = holds.size();
    done_before = done_rise_count;
    mixed_pair(tdr_command(1'b1, AST_REG_CTRL, item.ctrl), item.accept_offset, item.accept_value,
               -2, 1'b0, 12'h0, 32'h0, tdr_edge, access_edge, error, second_error, result);
    $display("mixed: APB accepting write at %0d, TDR START at %0d", access_edge, tdr_edge);
    check(error === 1'b0 && !result[TDR_ERROR], "mixed: APB write or TDR START got an error");
    expect_run_start("APB write, TDR START two edges later", item, access_edge + 3, access_edge + 3,
                     first_hold, done_before, 1'b1);

    // TDR write at w, APB START at w + 1: refused at w + 3
    pending_setup();
    exp_active = 1'b0;
    scenario_setup(item);
    done_before   = done_rise_count;
    any_hold_seen = 1'b0;
    mixed_pair(tdr_command(1'b1, item.refuse_offset, item.refuse_value), AST_REG_CTRL, item.ctrl, 1,
               1'b0, 12'h0, 32'h0, tdr_edge, access_edge, error, second_error, result);
    $display("mixed: TDR refusing write at %0d, APB START at %0d", tdr_edge, access_edge);
    check(error === 1'b0 && !result[TDR_ERROR], "mixed: TDR write or APB START got an error");
    expect_refused_start("TDR write, APB START one edge later", item.refuse_code, tdr_edge + 3,
                         tdr_edge + 3, done_before, 1'b0);

    // TDR write at w, APB START at w + 1, APB write at the start edge w + 3
    first_hold  = holds.size();
    done_before = done_rise_count;
    mixed_pair(tdr_command(1'b1, item.accept_offset, item.accept_value), AST_REG_CTRL, item.ctrl, 1,
               1'b1, item.refuse_offset, item.refuse_value, tdr_edge, access_edge, error,
               second_error, result);
    $display("mixed: TDR accepting write at %0d, APB START at %0d, APB write at %0d", tdr_edge,
             access_edge, apb_edge);
    check(error === 1'b0 && !result[TDR_ERROR], "mixed: TDR write or APB START got an error");
    check(apb_edge == tdr_edge + 3, $sformatf(
          "mixed: second APB write at %0d, start edge %0d", apb_edge, tdr_edge + 3));
    check(second_error === 1'b1, "mixed: configuration write at the start edge not refused");
    expect_run_start("TDR write, APB START one edge later", item, tdr_edge + 3, tdr_edge + 3,
                     first_hold, done_before, 1'b1);
    apb_read(item.accept_offset, value);
    check(
        value == item.accept_value, $sformatf(
        "mixed: %03h reads %08h, the write at the start edge took effect", item.accept_offset, value
        ));

    // APB write at w and START at w + 2; a TDR write meeting the START moves to w + 3
    pending_setup();
    exp_active = 1'b0;
    scenario_setup(item);
    first_hold  = holds.size();
    done_before = done_rise_count;
    mixed_pair(tdr_command(1'b1, item.refuse_offset, item.refuse_value), item.accept_offset,
               item.accept_value, -2, 1'b1, AST_REG_CTRL, item.ctrl, tdr_edge, access_edge, error,
               second_error, result);
    $display("mixed: APB write at %0d, APB START at %0d, TDR write meeting it, TDR result %011h",
             access_edge, apb_edge, result);
    check(apb_edge == tdr_edge, $sformatf(
          "mixed: APB START at %0d, TDR access planned at %0d", apb_edge, tdr_edge));
    check(error === 1'b0 && second_error === 1'b0, "mixed: APB write or START got pslverr");
    check(result[TDR_ERROR], "mixed: TDR write moved to the start edge not refused");
    expect_run_start("APB START meeting a TDR write", item, access_edge + 3, access_edge + 3,
                     first_hold, done_before, 1'b0);
    apb_read(item.accept_offset, value);
    check(value == item.accept_value, $sformatf(
          "mixed: %03h reads %08h, the TDR write at the start edge took effect",
          item.accept_offset,
          value
          ));

    // TDR write landing while a por_start request is pending
    pending_setup();
    apb_read(item.refuse_offset, prior);
    first_hold  = holds.size();
    done_before = done_rise_count;
    fork
      mixed_pair(tdr_command(1'b1, item.refuse_offset, item.refuse_value), AST_REG_PAUSE1, 32'h1,
                 -2, 1'b0, 12'h0, 32'h0, tdr_edge, access_edge, error, second_error, result);
      begin
        wait (tdr_update === 1'b1);
        wait (psel === 1'b1 && penable === 1'b1);
        @(negedge clk);
        @(negedge clk);
        por_start = 1'b1;
      end
    join
    $display("mixed: APB write at %0d, por_start at %0d, TDR write at %0d, TDR result %011h",
             access_edge, access_edge + 1, tdr_edge, result);
    check(error === 1'b0, "mixed: APB write before the por_start rise got pslverr");
    check(result[TDR_ERROR], "mixed: TDR configuration write while a start is pending not refused");
    pending_run_check("TDR write while pending", access_edge + 3, first_hold, done_before);
    por_start = 1'b0;
    apb_read(item.refuse_offset, value);
    check(value == prior, $sformatf(
          "mixed: %03h reads %08h, the refused TDR write took effect", item.refuse_offset, value));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  function automatic bit is_startcheck_test(input string name);
    return name.len() > 11 && name.substr(0, 10) == "startcheck_";
  endfunction

  task automatic run_startcheck_test(input string name);
    if (name == "startcheck_flips") test_startcheck_flips();
    else if (name == "startcheck_pending") test_startcheck_pending();
    else if (name == "startcheck_por") test_startcheck_por();
    else if (name == "startcheck_mixed") test_startcheck_mixed();
    else if (name == "startcheck_por_write") test_startcheck_por_write();
    else if (name == "startcheck_tr_base") test_startcheck_tr_base();
    else $fatal(1, "unknown test %s", name);
  endtask
