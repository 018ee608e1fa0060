// ============================================================================
// tb_top_events.svh : fail event port monitor and event log check
// ============================================================================

  // --------------------------------------------------------------------------
  // Read history at the SRAM pins
  // --------------------------------------------------------------------------
  // Entry k holds what the SRAM sampled k + 1 edges before the current one.
  localparam integer EVENT_HISTORY = 8;

  typedef struct {
    int            port;
    int            addr;
    logic [DW-1:0] bits;
  } event_t;

  logic   [EVENT_HISTORY-1:0] event_pin_read  [NP];
  logic   [           AW-1:0] event_pin_addr  [NP] [EVENT_HISTORY];
  event_t                     seen_events     [ $];
  int                         event_count = 0;

  // --------------------------------------------------------------------------
  // Per-edge checks
  // --------------------------------------------------------------------------
  // An event sampled at edge E belongs to the read that the SRAM sampled at
  // E - Lg - 2, which is history entry Lg + 1.
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      logic          valid;
      logic [AW-1:0] addr;
      logic [DW-1:0] bits;
      valid = fail_event_valid[p];
      addr  = fail_event_addr[p*AW+:AW];
      bits  = fail_event_bits[p*DW+:DW];

      if (rst_n && reset_seen && p >= AST_NUM_PORTS) begin
        check({valid, addr, bits} === '0, $sformatf(
              "fail event pins of unused port %0d not low: valid %b addr %h bits %h",
              p,
              valid,
              addr,
              bits
              ));
      end else if (rst_n && reset_seen) begin
        check(!$isunknown(valid), $sformatf("fail_event_valid[%0d] unknown", p));
        if (valid === 1'b1) begin
          int depth;
          depth = group_lat(port_group(p)) + 1;
          check(bits != '0, $sformatf("fail event of port %0d without a failing bit", p));
          check((bits & ~width_ones(port_width(p))) == '0, $sformatf(
                "fail event of port %0d with bits %h above WIDTH %0d", p, bits, port_width(p)));
          check(event_pin_read[p][depth] === 1'b1 && event_pin_addr[p][depth] === addr, $sformatf(
                "fail event of port %0d at %h: the SRAM sampled %s at %h %0d edges before",
                p,
                addr,
                event_pin_read[p][depth] ? "a read" : "no read",
                event_pin_addr[p][depth],
                depth + 1
                ));
          seen_events.push_back('{port: p, addr: addr, bits: bits});
          event_count++;
        end else begin
          check(bits === '0, $sformatf("fail_event_bits of port %0d not 0 without valid: %h", p, bits
                ));
        end
      end

      event_pin_read[p] <= {
        event_pin_read[p][EVENT_HISTORY-2:0], mem_req[p] === 1'b1 && mem_we[p] === 1'b0
      };
      event_pin_addr[p][0] <= mem_addr[p*AW+:AW];
      for (int k = 1; k < EVENT_HISTORY; k++) event_pin_addr[p][k] <= event_pin_addr[p][k-1];
    end
  end

  function automatic void clear_events();
    seen_events.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Event log against the model
  // --------------------------------------------------------------------------
  // The model's log lists every failing read of every pass, port by port
  // within an op, so the events of one edge are taken in port order.
  task automatic check_case_events(input string path);
    int    fd;
    int    line_number;
    int    index;
    string line;
    string seen;
    string_queue_t tokens;

    fd = $fopen({path, ".evt"}, "r");
    if (fd == 0) $fatal(1, "case %s: no event file %s.evt", path, path);
    index = 0;
    line_number = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() > 0 && line.getc(line.len() - 1) == "\n") line = line.substr(0, line.len() - 2);
      tokens = tokenize(line);
      if (tokens.size() == 0) continue;
      if (tokens[0] != "event" || tokens.size() != 4)
        $fatal(1, "case %s.evt line %0d: unparsed line '%s'", path, line_number, line);
      if (index >= seen_events.size()) begin
        fail($sformatf(
             "case %s.evt line %0d: expected '%s', no more events seen", path, line_number, tokens[0]
             ));
        break;
      end
      seen = $sformatf(
          "event %0h %0h %018h",
          seen_events[index].port,
          seen_events[index].addr,
          seen_events[index].bits
      );
      if (!lines_match(line, seen)) begin
        fail($sformatf("case %s.evt line %0d: expected '%s', seen '%s'", path, line_number, line, seen
             ));
        break;
      end
      index++;
    end
    $fclose(fd);
    if (index < seen_events.size())
      fail($sformatf(
           "case %s: %0d events seen after the last expected one, first '%0h %0h %018h'",
           path,
           seen_events.size() - index,
           seen_events[index].port,
           seen_events[index].addr,
           seen_events[index].bits
           ));
    $display("case %s: %0d fail events compared with the model", path, index);
  endtask
