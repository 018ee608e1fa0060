// ============================================================================
// tb_psn.sv : scan network top-level testbench against the model
// ============================================================================

module tb_psn #(
    parameter integer CONFIG = 1
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  localparam integer W = AST_PSN_W;
  localparam integer N = AST_PSN_NUM_NODES;
  localparam integer NS = AST_PSN_NUM_SCAN;
  localparam integer NR = AST_PSN_NUM_REPAIR;
  localparam integer SP = AST_PSN_SCAN_PINS;
  localparam integer RP = AST_PSN_REP_PINS;
  localparam integer LATENCY = N + 3;
  localparam integer MAX_SEGMENTS = 64;
  localparam integer MAX_LOADS = 64;
  localparam integer REPORT_LIMIT = 20;

  // stimulus codes
  localparam integer ST_WORD = 1;
  localparam integer ST_RESET = 2;
  localparam integer ST_FAIL = 3;
  localparam integer ST_WAIT = 4;
  localparam integer ST_END = 5;

  // scan event codes
  localparam integer EV_SHIFT = 0;
  localparam integer EV_CAPTURE = 1;
  localparam integer EV_SCAN_EN = 2;

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic                                            clk = 1'b1;
  logic                                            rst_n;
  logic                                            in_valid;
  logic [                                   W-1:0] in_data;
  logic                                            out_valid;
  logic [                                   W-1:0] out_data;
  logic                                            repair_done;
  logic [                                  SP-1:0] scan_en;
  logic [                                  SP-1:0] scan_shift;
  logic [                                  SP-1:0] capture_en;
  logic [                  SP*AST_PSN_CHAIN_W-1:0] scan_in;
  logic [                  SP*AST_PSN_CHAIN_W-1:0] scan_out;
  logic [                                  RP-1:0] fail_valid;
  logic [                   RP*AST_PSN_ADDR_W-1:0] fail_addr;
  logic [                   RP*AST_PSN_DATA_W-1:0] fail_bits;
  logic [                   RP*AST_PSN_SPARES-1:0] rep_row_en;
  logic [RP*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  logic [                   RP*AST_PSN_SPARES-1:0] rep_col_en;
  logic [  RP*AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;
  logic                                            fuse_rd_en;
  logic [                     AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  logic [                                    31:0] fuse_rd_data;
  logic                                            fuse_pgm_en;
  logic [                     AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  always #5 clk = ~clk;

  // ==========================================================================
  // Design, fuse array and cores
  // ==========================================================================
  ast_psn #(
      .CONFIG(CONFIG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .repair_done  (repair_done),
      .scan_en      (scan_en),
      .scan_shift   (scan_shift),
      .capture_en   (capture_en),
      .scan_in      (scan_in),
      .scan_out     (scan_out),
      .fail_valid   (fail_valid),
      .fail_addr    (fail_addr),
      .fail_bits    (fail_bits),
      .rep_row_en   (rep_row_en),
      .rep_row_addr (rep_row_addr),
      .rep_col_en   (rep_col_en),
      .rep_col_io   (rep_col_io),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

  psn_fuse_array #(
      .BITS (AST_PSN_FUSE_BITS),
      .RDLAT(AST_PSN_FUSE_RDLAT),
      .WA   (AST_PSN_FUSE_WA),
      .BA   (AST_PSN_FUSE_BA)
  ) u_fuse (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   (fuse_rd_en),
      .rd_addr (fuse_rd_addr),
      .rd_data (fuse_rd_data),
      .pgm_en  (fuse_pgm_en),
      .pgm_addr(fuse_pgm_addr)
  );

  logic final_check;
  int   core_errors [SP];
  int   core_checks [SP];

  for (genvar h = 0; h < SP; h++) begin : g_core
    psn_core_model #(
        .HOST(h)
    ) u_core (
        .clk        (clk),
        .scan_en    (scan_en[h]),
        .scan_shift (scan_shift[h]),
        .capture_en (capture_en[h]),
        .scan_in    (scan_in[h*AST_PSN_CHAIN_W+:AST_PSN_CHAIN_W]),
        .scan_out   (scan_out[h*AST_PSN_CHAIN_W+:AST_PSN_CHAIN_W]),
        .final_check(final_check),
        .errors     (core_errors[h]),
        .checks     (core_checks[h])
    );
  end

  // ==========================================================================
  // Case files
  // ==========================================================================
  string        dir;
  int           info            [12];
  int           case_watchdog;
  int           case_loads;
  int           case_egress;
  int           case_pulse;
  int           case_fuse_words;

  int           stim_op         [ $];
  int           stim_cycle      [ $];
  int           stim_a          [ $];
  int           stim_b          [ $];
  int           stim_c          [ $];
  logic  [71:0] stim_x          [ $];

  int           egress_segment  [ $];
  int           egress_cycle    [ $];
  int           egress_index    [ $];
  int           egress_last     [ $];
  int           egress_load     [ $];
  logic  [31:0] egress_data     [ $];

  int           pin_host        [ $];
  int           pin_segment     [ $];
  int           pin_cycle       [ $];
  int           pin_value       [ $] [8];

  int           event_host      [ $];
  int           event_kind      [ $];
  int           event_segment   [ $];
  int           event_cycle     [ $];
  int           event_value     [ $];

  logic  [31:0] fuse_exp        [ $];

  int           errors = 0;
  int           checks = 0;

  function automatic int open_case(string name, string mode);
    int fd;
    fd = $fopen({dir, "/", name}, mode);
    if (fd == 0) $fatal(1, "tb_psn: cannot open %s/%s", dir, name);
    return fd;
  endfunction

  task automatic fail_check(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $error("tb_psn: %s", text);
  endtask

  task automatic read_case();
    int fd;
    int code;
    int v[8];
    int a, b, c, d, e;
    logic [71:0] x;
    logic [31:0] word;
    string line;

    fd = open_case("info.txt", "r");
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d\n",
        info[0],
        info[1],
        info[2],
        info[3],
        info[4],
        info[5],
        info[6],
        info[7],
        info[8],
        info[9],
        info[10],
        info[11]
    );
    $fclose(fd);
    if (code != 12) $fatal(1, "tb_psn: info.txt holds %0d fields, not 12", code);
    case_watchdog   = info[6];
    case_loads      = info[7];
    case_egress     = info[8];
    case_pulse      = info[10];
    case_fuse_words = info[11];
    if (info[0] != CONFIG || info[1] != N || info[2] != W || info[3] != NS || info[4] != NR)
      $fatal(
          1,
          "tb_psn: case written for configuration %0d (N %0d, W %0d), built for %0d",
          info[0],
          info[1],
          info[2],
          CONFIG
      );

    fd = open_case("stim.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d %d %h\n", a, b, c, d, e, x);
      if (code != 6) break;
      stim_op.push_back(a);
      stim_cycle.push_back(b);
      stim_a.push_back(c);
      stim_b.push_back(d);
      stim_c.push_back(e);
      stim_x.push_back(x);
    end
    $fclose(fd);

    fd = open_case("egress.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d %d %h\n", a, b, c, d, e, word);
      if (code != 6) break;
      egress_segment.push_back(a);
      egress_cycle.push_back(b);
      egress_index.push_back(c);
      egress_last.push_back(d);
      egress_load.push_back(e);
      egress_data.push_back(word);
    end
    $fclose(fd);
    if (egress_data.size() != case_egress)
      $fatal(1, "tb_psn: egress.txt holds %0d words, info %0d", egress_data.size(), case_egress);

    fd = open_case("pins.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          a,
          b,
          c,
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7]
      );
      if (code != 11) break;
      pin_host.push_back(a);
      pin_segment.push_back(b);
      pin_cycle.push_back(c);
      pin_value.push_back(v);
    end
    $fclose(fd);

    fd = open_case("scanev.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d %d\n", a, b, c, d, e);
      if (code != 5) break;
      event_host.push_back(a);
      event_kind.push_back(b);
      event_segment.push_back(c);
      event_cycle.push_back(d);
      event_value.push_back(e);
    end
    $fclose(fd);

    fd = open_case("fuse_exp.hex", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      fuse_exp.push_back(word);
    end
    $fclose(fd);
  endtask

  task automatic load_fuses();
    int fd;
    int code;
    int index;
    int bit_addr;
    int first;
    int count;
    logic [31:0] word;
    fd = open_case("fuse_image.hex", "r");
    index = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      u_fuse.set_word(index, word);
      index++;
    end
    $fclose(fd);
    if (index != case_fuse_words)
      $fatal(1, "tb_psn: fuse image of %0d words, not %0d", index, case_fuse_words);
    fd = open_case("fuse_stuck.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d\n", bit_addr);
      if (code != 1) break;
      u_fuse.set_stuck(bit_addr);
    end
    $fclose(fd);
    fd = open_case("fuse_dead.txt", "r");
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d\n", first, count);
      if (code != 2) break;
      u_fuse.set_dead(first, count);
    end
    $fclose(fd);
    u_fuse.set_pulse_width(case_pulse);
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // cycle is the number of the next rising edge, so values sampled at an edge
  // belong to cycle cycle, and inputs driven at the falling edge before it too.
  int            cycle = 0;
  int            segment = 0;
  int            skew                 [MAX_SEGMENTS];
  bit            skew_known           [MAX_SEGMENTS];
  int            ingress_cycle        [           $];
  int            egress_next = 0;
  int            latency_checked = 0;
  int            egress_checked = 0;
  int            rise_cycle           [   MAX_LOADS];
  int            rise_count = 0;
  int            fall_cycle = -1;
  int            last_word_cycle      [   MAX_LOADS];
  logic          done_prev = 1'b0;
  logic          stim_done = 1'b0;
  logic          drop_optional = 1'b0;
  int            optional_seen = 0;

  int            seen_event_host      [           $];
  int            seen_event_kind      [           $];
  int            seen_event_cycle     [           $];
  int            seen_event_value     [           $];
  logic [SP-1:0] scan_en_prev = '0;

  int            seen_pin_host        [           $];
  int            seen_pin_cycle       [           $];
  int            seen_pin_value       [           $] [8];
  int            pins_prev            [          RP] [8];

  function automatic void repair_pins(int m, output int v[8]);
    for (int i = 0; i < AST_PSN_SPARES; i++) begin
      v[i]   = int'(rep_row_en[m*AST_PSN_SPARES+i]);
      v[2+i] = int'(rep_row_addr[(m*AST_PSN_SPARES+i)*AST_PSN_ROW_ADDR_W+:AST_PSN_ROW_ADDR_W]);
      v[4+i] = int'(rep_col_en[m*AST_PSN_SPARES+i]);
      v[6+i] = int'(rep_col_io[(m*AST_PSN_SPARES+i)*AST_PSN_IO_IDX_W+:AST_PSN_IO_IDX_W]);
    end
  endfunction

  function automatic void skip_optional();
    while (egress_next < egress_data.size() && egress_last[egress_next] == 2) egress_next++;
    drop_optional = 1'b0;
  endfunction

  always @(posedge clk) begin
    int expected;
    int v[8];
    bit changed;

    // egress words in order, with their cycle and latency
    if ($isunknown(out_valid)) begin
      fail_check($sformatf("out_valid unknown in cycle %0d", cycle));
    end else if (out_valid) begin
      // words of a load cut by a reset: any prefix of them, in order
      if (drop_optional) skip_optional();
      if (egress_next >= egress_data.size()) begin
        fail_check($sformatf(
                   "egress word %h in cycle %0d beyond the %0d words of the model",
                   out_data,
                   cycle,
                   egress_data.size()
                   ));
      end else begin
        checks++;
        egress_checked++;
        if (out_data !== egress_data[egress_next][W-1:0])
          fail_check($sformatf(
                     "egress word %0d in cycle %0d is %h, model %h",
                     egress_next,
                     cycle,
                     out_data,
                     egress_data[egress_next][W-1:0]
                     ));
        if (egress_cycle[egress_next] >= 0) begin
          if (!skew_known[egress_segment[egress_next]]) begin
            fail_check($sformatf(
                       "egress word %0d in cycle %0d before its segment started", egress_next, cycle
                       ));
          end else begin
            expected = egress_cycle[egress_next] + skew[egress_segment[egress_next]];
            if (cycle != expected)
              fail_check($sformatf(
                         "egress word %0d (%h) in cycle %0d, model cycle %0d",
                         egress_next,
                         out_data,
                         cycle,
                         expected
                         ));
          end
        end
        if (egress_index[egress_next] >= 0) begin
          if (egress_index[egress_next] >= ingress_cycle.size()) begin
            fail_check($sformatf(
                       "egress word %0d left before ingress word %0d entered",
                       egress_next,
                       egress_index[egress_next]
                       ));
          end else begin
            latency_checked++;
            if (cycle - ingress_cycle[egress_index[egress_next]] != LATENCY)
              fail_check($sformatf(
                         "ingress word %0d took %0d cycles, not %0d",
                         egress_index[egress_next],
                         cycle - ingress_cycle[egress_index[egress_next]],
                         LATENCY
                         ));
          end
        end
        if (egress_last[egress_next] == 1) last_word_cycle[egress_load[egress_next]] = cycle;
        if (egress_last[egress_next] == 2) optional_seen++;
      end
      egress_next++;
    end

    // repair_done
    if (repair_done === 1'b1 && done_prev !== 1'b1) begin
      if (rise_count < MAX_LOADS) rise_cycle[rise_count] = cycle;
      rise_count++;
    end
    if (repair_done === 1'b0 && done_prev === 1'b1) fall_cycle = cycle;
    if ($isunknown(repair_done) && rst_n === 1'b1)
      fail_check($sformatf("repair_done unknown in cycle %0d", cycle));
    done_prev = repair_done;

    // scan pins
    for (int h = 0; h < NS; h++) begin
      if (scan_shift[h] !== 1'b0) begin
        seen_event_host.push_back(h);
        seen_event_kind.push_back(EV_SHIFT);
        seen_event_cycle.push_back(cycle);
        seen_event_value.push_back(scan_shift[h] === 1'b1 ? 1 : -1);
      end
      if (capture_en[h] !== 1'b0) begin
        seen_event_host.push_back(h);
        seen_event_kind.push_back(EV_CAPTURE);
        seen_event_cycle.push_back(cycle);
        seen_event_value.push_back(capture_en[h] === 1'b1 ? 1 : -1);
      end
      if (scan_en[h] !== scan_en_prev[h]) begin
        seen_event_host.push_back(h);
        seen_event_kind.push_back(EV_SCAN_EN);
        seen_event_cycle.push_back(cycle);
        seen_event_value.push_back(scan_en[h] === 1'b1 ? 1 : scan_en[h] === 1'b0 ? 0 : -1);
        scan_en_prev[h] = scan_en[h];
      end
    end

    // repair pins
    for (int m = 0; m < NR; m++) begin
      repair_pins(m, v);
      changed = 1'b0;
      for (int k = 0; k < 8; k++) if (v[k] != pins_prev[m][k]) changed = 1'b1;
      if (changed) begin
        seen_pin_host.push_back(m);
        seen_pin_cycle.push_back(cycle);
        seen_pin_value.push_back(v);
        pins_prev[m] = v;
      end
    end

    // placeholder repair pins of a row without repair hosts
    if (NR == 0) begin
      checks++;
      if (rep_row_en !== '0 || rep_row_addr !== '0 || rep_col_en !== '0 || rep_col_io !== '0)
        fail_check($sformatf(
                   "placeholder repair pins %h %h %h %h in cycle %0d, not 0",
                   rep_row_en,
                   rep_row_addr,
                   rep_col_en,
                   rep_col_io,
                   cycle
                   ));
    end

    cycle++;
    if (cycle > case_watchdog)
      $fatal(1, "tb_psn: watchdog, cycle %0d without the end of the case", cycle);
  end

  // ==========================================================================
  // Known control outputs
  // ==========================================================================
  // A netlist starts with every cell unknown, so from the first edge that
  // samples rst_n high no control output may be unknown.
  int known_edge = 0;
  int known_cycles = 0;
  bit known_watch = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) known_watch = 1'b1;
    if (known_watch) begin
      known_cycles++;
      checks++;
      if ($isunknown(
              {out_valid, out_data, repair_done, scan_en, scan_shift, capture_en, scan_in}
          ) || $isunknown(
              {rep_row_en, rep_row_addr, rep_col_en, rep_col_io}
          ) || $isunknown(
              {fuse_rd_en, fuse_rd_addr, fuse_pgm_en, fuse_pgm_addr}
          ))
        fail_check($sformatf(
                   {
                     "unknown control output in cycle %0d: out_valid %b out_data %h ",
                     "repair_done %b scan_en %b scan_shift %b capture_en %b scan_in %h ",
                     "rep_row_en %b rep_row_addr %h rep_col_en %b rep_col_io %h ",
                     "fuse_rd_en %b fuse_rd_addr %h fuse_pgm_en %b fuse_pgm_addr %h"
                   },
                   known_edge,
                   out_valid,
                   out_data,
                   repair_done,
                   scan_en,
                   scan_shift,
                   capture_en,
                   scan_in,
                   rep_row_en,
                   rep_row_addr,
                   rep_col_en,
                   rep_col_io,
                   fuse_rd_en,
                   fuse_rd_addr,
                   fuse_pgm_en,
                   fuse_pgm_addr
                   ));
    end
    known_edge++;
  end

  final begin
    $display("tb_psn: control outputs known on %0d cycles from the first reset release",
             known_cycles);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic drive_idle();
    in_valid   = 1'b0;
    in_data    = '0;
    fail_valid = '0;
    fail_addr  = '0;
    fail_bits  = '0;
  endtask

  task automatic play();
    int line;
    int mc;
    bit waiting;
    int wait_load;
    int wait_model;
    int wait_deadline;
    int wait_start;
    line = 0;
    waiting = 1'b0;
    wait_load = 0;
    wait_model = 0;
    wait_deadline = 0;
    wait_start = -1;
    while (!stim_done) begin
      @(negedge clk);
      drive_idle();
      if (waiting) begin
        if (rise_count > wait_load) begin
          if (segment + 1 >= MAX_SEGMENTS)
            $fatal(1, "tb_psn: more than %0d segments", MAX_SEGMENTS);
          segment++;
          skew[segment] = rise_cycle[wait_load] - wait_model;
          skew_known[segment] = 1'b1;
          waiting = 1'b0;
          if (rise_cycle[wait_load] > wait_deadline)
            fail_check($sformatf(
                       "load %0d ended in cycle %0d, after its bound (cycle %0d)",
                       wait_load,
                       rise_cycle[wait_load],
                       wait_deadline
                       ));
          else checks++;
          if (wait_start >= 0)
            $display("tb_psn: load %0d took %0d cycles from its first cycle to repair_done, bound %0d",
                     wait_load, rise_cycle[wait_load] - wait_start, wait_deadline - wait_start);
        end else begin
          if (cycle > wait_deadline + 1000)
            $fatal(1, "tb_psn: watchdog, repair_done %0d never rose", wait_load);
          continue;
        end
      end
      mc = cycle - skew[segment];
      while (line < stim_op.size() && stim_cycle[line] <= mc && !waiting) begin
        if (stim_cycle[line] < mc)
          $fatal(
              1,
              "tb_psn: stimulus line %0d for model cycle %0d missed at %0d",
              line,
              stim_cycle[line],
              mc
          );
        case (stim_op[line])
          ST_WORD: begin
            in_valid = 1'b1;
            in_data  = stim_x[line][W-1:0];
            if (stim_a[line] != ingress_cycle.size())
              $fatal(1, "tb_psn: ingress word %0d out of order", stim_a[line]);
            ingress_cycle.push_back(cycle);
          end
          ST_RESET: begin
            rst_n = stim_a[line] != 0;
            if (!rst_n) drop_optional = 1'b1;
          end
          ST_FAIL: begin
            fail_valid[stim_a[line]] = 1'b1;
            fail_addr[stim_a[line]*AST_PSN_ADDR_W+:AST_PSN_ADDR_W] = stim_b[line][15:0];
            fail_bits[stim_a[line]*AST_PSN_DATA_W+:AST_PSN_DATA_W] = stim_x[line];
          end
          ST_WAIT: begin
            waiting = 1'b1;
            wait_load = stim_a[line];
            wait_model = stim_b[line];
            if (stim_c[line] >= 0) begin
              wait_start    = stim_c[line] + skew[segment];
              wait_deadline = wait_start + int'(stim_x[line]);
            end else begin
              wait_start    = -1;
              wait_deadline = cycle + int'(stim_x[line]) + 2 * LATENCY;
            end
          end
          ST_END:  stim_done = 1'b1;
          default: $fatal(1, "tb_psn: bad stimulus code %0d", stim_op[line]);
        endcase
        line++;
      end
    end
  endtask

  // ==========================================================================
  // Final comparison
  // ==========================================================================
  function automatic string event_name(int kind);
    return kind == EV_SHIFT ? "scan_shift" : kind == EV_CAPTURE ? "capture_en" : "scan_en";
  endfunction

  // Both lists are in cycle order for each host and kind, so they are
  // compared entry by entry.
  task automatic compare_scan();
    int want_cycle[$];
    int want_value[$];
    int got_cycle [$];
    int got_value [$];
    int count;
    for (int h = 0; h < NS; h++) begin
      for (int kind = EV_SHIFT; kind <= EV_SCAN_EN; kind++) begin
        want_cycle.delete();
        want_value.delete();
        got_cycle.delete();
        got_value.delete();
        for (int e = 0; e < event_host.size(); e++) begin
          if (event_host[e] == h && event_kind[e] == kind) begin
            want_cycle.push_back(event_cycle[e] + skew[event_segment[e]]);
            want_value.push_back(event_value[e]);
          end
        end
        for (int k = 0; k < seen_event_host.size(); k++) begin
          if (seen_event_host[k] == h && seen_event_kind[k] == kind) begin
            got_cycle.push_back(seen_event_cycle[k]);
            got_value.push_back(seen_event_value[k]);
          end
        end
        count = want_cycle.size() > got_cycle.size() ? want_cycle.size() : got_cycle.size();
        for (int i = 0; i < count; i++) begin
          checks++;
          if (i >= got_cycle.size()) begin
            fail_check($sformatf(
                       "scan host %0d: %s %0d expected in cycle %0d, not seen",
                       h,
                       event_name(
                           kind
                       ),
                       want_value[i],
                       want_cycle[i]
                       ));
          end else if (i >= want_cycle.size()) begin
            fail_check($sformatf(
                       "scan host %0d: %s %0d in cycle %0d, not in the model",
                       h,
                       event_name(
                           kind
                       ),
                       got_value[i],
                       got_cycle[i]
                       ));
          end else if (got_cycle[i] != want_cycle[i] || got_value[i] != want_value[i]) begin
            fail_check($sformatf(
                       "scan host %0d: %s %0d in cycle %0d, model %0d in cycle %0d",
                       h,
                       event_name(
                           kind
                       ),
                       got_value[i],
                       got_cycle[i],
                       want_value[i],
                       want_cycle[i]
                       ));
          end
        end
      end
    end
  endtask

  task automatic compare_pins();
    int exp_cycle;
    int k;
    int want;
    bit same;
    for (int m = 0; m < NR; m++) begin
      k = 0;
      for (int e = 0; e < pin_host.size(); e++) begin
        if (pin_host[e] != m) continue;
        checks++;
        while (k < seen_pin_host.size() && seen_pin_host[k] != m) k++;
        exp_cycle = pin_cycle[e] + skew[pin_segment[e]];
        if (k >= seen_pin_host.size()) begin
          fail_check($sformatf(
                     "repair host %0d: pin change in cycle %0d expected, none seen", m, exp_cycle));
          continue;
        end
        same = 1'b1;
        for (int i = 0; i < 8; i++) if (seen_pin_value[k][i] != pin_value[e][i]) same = 1'b0;
        if (!same || seen_pin_cycle[k] != exp_cycle)
          fail_check($sformatf(
                     {
                       "repair host %0d: pins %0d %0d %0d %0d %0d %0d %0d %0d in cycle %0d, ",
                       "model %0d %0d %0d %0d %0d %0d %0d %0d in cycle %0d"
                     },
                     m,
                     seen_pin_value[k][0],
                     seen_pin_value[k][1],
                     seen_pin_value[k][2],
                     seen_pin_value[k][3],
                     seen_pin_value[k][4],
                     seen_pin_value[k][5],
                     seen_pin_value[k][6],
                     seen_pin_value[k][7],
                     seen_pin_cycle[k],
                     pin_value[e][0],
                     pin_value[e][1],
                     pin_value[e][2],
                     pin_value[e][3],
                     pin_value[e][4],
                     pin_value[e][5],
                     pin_value[e][6],
                     pin_value[e][7],
                     exp_cycle
                     ));
        k++;
      end
      while (k < seen_pin_host.size()) begin
        if (seen_pin_host[k] == m)
          fail_check(
              $sformatf(
              "repair host %0d: pin change in cycle %0d not in the model", m, seen_pin_cycle[k]));
        k++;
      end
    end
  endtask

  task automatic compare_rest();
    int core_err_total;
    int core_chk_total;

    // every egress word of the model
    skip_optional();
    checks++;
    if (egress_next != egress_data.size())
      fail_check($sformatf("%0d egress words seen, model %0d", egress_next, egress_data.size()));

    // one repair_done rise per load, with the load's last word
    checks++;
    if (rise_count != case_loads)
      fail_check($sformatf("repair_done rose %0d times, model %0d loads", rise_count, case_loads));
    for (int m = 0; m < rise_count && m < case_loads && m < MAX_LOADS; m++) begin
      checks++;
      if (rise_cycle[m] != last_word_cycle[m])
        fail_check($sformatf(
                   "repair_done rose in cycle %0d, last word of load %0d left in %0d",
                   rise_cycle[m],
                   m,
                   last_word_cycle[m]
                   ));
    end

    // fuse array
    for (int i = 0; i < fuse_exp.size(); i++) begin
      checks++;
      if (u_fuse.get_word(i) !== fuse_exp[i])
        fail_check($sformatf("fuse word %0d is %h, model %h", i, u_fuse.get_word(i), fuse_exp[i]));
    end
    if (u_fuse.errors != 0)
      fail_check($sformatf("fuse array reported %0d port errors", u_fuse.errors));

    // cores
    core_err_total = 0;
    core_chk_total = 0;
    for (int h = 0; h < SP; h++) begin
      core_err_total += core_errors[h];
      core_chk_total += core_checks[h];
    end
    checks += core_chk_total;
    if (core_err_total != 0) fail_check($sformatf("%0d core state mismatches", core_err_total));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    rst_n = 1'b1;
    final_check = 1'b0;
    drive_idle();
    for (int s = 0; s < MAX_SEGMENTS; s++) begin
      skew[s] = 0;
      skew_known[s] = 1'b0;
    end
    skew_known[0] = 1'b1;
    for (int m = 0; m < MAX_LOADS; m++) begin
      rise_cycle[m] = -1;
      last_word_cycle[m] = -2;
    end
    for (int m = 0; m < RP; m++) for (int k = 0; k < 8; k++) pins_prev[m][k] = 0;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "tb_psn: +case_dir= is missing");
    case_watchdog = 1000000;
    #1 rst_n = 1'b0;
    read_case();
    #1 load_fuses();

    play();
    repeat (4) @(posedge clk);
    final_check = 1'b1;
    repeat (2) @(posedge clk);
    compare_scan();
    compare_pins();
    compare_rest();

    $display("tb_psn: configuration %0d, %0d cycles, %0d egress words checked", CONFIG, cycle,
             egress_checked);
    $display("tb_psn: egress latency of %0d cycles checked on %0d ingress words", LATENCY,
             latency_checked);
    $display("tb_psn: %0d checks, %0d failed", checks, errors);
    if (errors == 0 && checks > 0 && latency_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
