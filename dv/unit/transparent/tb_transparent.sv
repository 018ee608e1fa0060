// ============================================================================
// tb_transparent.sv : transparent engine with collars and SRAM models
// ============================================================================

module tb_transparent;

  localparam int WORDS = 512;
  localparam int DATA_W = 72;
  localparam int LAG = 8;
  localparam logic [31:0] END_ENTRY = 32'hC000_0000;
  localparam logic [72:0] FULL_POLY = (73'd1 << 72) | (73'd1 << 66) | (73'd1 << 25) |
      (73'd1 << 19) | 73'd1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run_start = 1'b0;
  logic tr_go = 1'b0;
  logic test_mode = 1'b0;
  logic [511:0] cfg_order = {16{END_ENTRY}};
  logic [3:0] slice_log2 = 4'd4;
  logic [15:0] slice_base = '0;
  longint edge_count = 0;

  always #5 clk = ~clk;
  always @(posedge clk) edge_count <= edge_count + 1;

  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 30) $error("t=%0t %s: got %0h, expected %0h", $time, what, got, want);
    end
  endtask

  // ==========================================================================
  // Reference order and signature
  // ==========================================================================
  // automaton state i of the up order: 0, then the seed and its successors,
  // with the rule vectors of the reference model
  function automatic int ca_state(input int size, input int i);
    int width;
    int rule;
    int state;
    int next;
    width = $clog2(size);
    case (width)
      4: rule = 'h05;
      5: rule = 'h01;
      6: rule = 'h01;
      7: rule = 'h04;
      8: rule = 'h06;
      default: rule = 0;
    endcase
    if (i == 0) return 0;
    state = 1;
    for (int n = 1; n < i; n++) begin
      next = 0;
      for (int m = 0; m < width; m++) begin
        if (((m > 0) && state[m-1]) ^ ((m < width - 1) && state[m+1]) ^ (rule[m] && state[m]))
          next |= 1 << m;
      end
      state = next;
    end
    return state;
  endfunction

  function automatic int visit(input int order, input int size, input int i);
    case (order)
      2: return (i % 2 == 0) ? i / 2 : size - 1 - (i - 1) / 2;
      4: return i ^ (i >> 1);
      5: return ca_state(size, i);
      default: return i;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] misr_step(input logic [DATA_W-1:0] s,
                                                  input logic [DATA_W-1:0] d);
    logic [DATA_W:0] product;
    product = {s, 1'b0};
    if (product[DATA_W]) product = product ^ FULL_POLY;
    return product[DATA_W-1:0] ^ d;
  endfunction

  // ==========================================================================
  // Benches, one per latency
  // ==========================================================================
  for (genvar lat = 1; lat <= 3; lat++) begin : g_bench
    localparam int WIDTH = (lat == 1) ? 40 : (lat == 2) ? 72 : 13;
    localparam logic [DATA_W-1:0] WMASK = {DATA_W{1'b1}} >> (DATA_W - WIDTH);

    logic tr_valid_is;
    logic tr_read_is;
    logic [15:0] tr_addr_is;
    logic [DATA_W-1:0] tr_wdata_is;
    logic [DATA_W-1:0] tr_wmask_is;
    logic tr_busy;
    logic tr_end;
    logic tr_fail_ks;
    logic [DATA_W-1:0] tr_bits_ks;
    logic [3:0] tr_entry_ks;
    logic [39:0] tr_num_ks;
    logic [DATA_W-1:0] misr_state;
    logic [15:0] tr_window;
    logic tr_mismatch;
    logic [DATA_W-1:0] cap_data_cs;
    logic mem_req;
    logic mem_we;
    logic [15:0] mem_addr;
    logic [DATA_W-1:0] mem_wdata;
    logic [DATA_W-1:0] mem_wmask;
    logic [DATA_W-1:0] mem_rdata;
    logic [DATA_W-1:0] func_rdata;
    logic blocked;

    ast_transparent u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .run_start  (run_start),
        .tr_go      (tr_go),
        .cfg_order  (cfg_order),
        .slice_log2 (slice_log2),
        .slice_base (slice_base),
        .grp_lat    (2'(lat)),
        .width_mask (WMASK),
        .cap_data_cs(cap_data_cs),
        .tr_valid_is(tr_valid_is),
        .tr_read_is (tr_read_is),
        .tr_addr_is (tr_addr_is),
        .tr_wdata_is(tr_wdata_is),
        .tr_wmask_is(tr_wmask_is),
        .tr_busy    (tr_busy),
        .tr_end     (tr_end),
        .tr_fail_ks (tr_fail_ks),
        .tr_bits_ks (tr_bits_ks),
        .tr_entry_ks(tr_entry_ks),
        .tr_num_ks  (tr_num_ks),
        .misr_state (misr_state),
        .tr_window  (tr_window),
        .tr_mismatch(tr_mismatch)
    );

    ast_collar #(
        .WIDTH    (WIDTH),
        .LAT      (lat),
        .GROUP_LAT(lat)
    ) u_collar (
        .clk        (clk),
        .rst_n      (rst_n),
        .test_mode  (test_mode),
        .op_valid_is(tr_valid_is),
        .op_read_is (tr_read_is),
        .op_sel_is  (1'b1),
        .addr_is    (tr_addr_is),
        .wdata_is   (tr_wdata_is),
        .wmask_is   (tr_wmask_is),
        .func_req   (1'b0),
        .func_we    (1'b0),
        .func_addr  (16'd0),
        .func_wdata ({DATA_W{1'b0}}),
        .func_wmask ({DATA_W{1'b0}}),
        .func_rdata (func_rdata),
        .mem_req    (mem_req),
        .mem_we     (mem_we),
        .mem_addr   (mem_addr),
        .mem_wdata  (mem_wdata),
        .mem_wmask  (mem_wmask),
        .mem_rdata  (mem_rdata),
        .cap_data_cs(cap_data_cs),
        .blocked    (blocked)
    );

    // ------------------------------------------------------------------------
    // Behavioural SRAM with one optional stuck-at cell
    // ------------------------------------------------------------------------
    // the memory decodes the low address bits alone, so a slice at the top of
    // the 16-bit space lands on its last words
    logic [DATA_W-1:0] mem[WORDS];
    logic [DATA_W-1:0] snapshot[WORDS];
    logic [DATA_W-1:0] read_stage[1:3];
    bit fault_on = 0;
    int fault_addr = 0;
    int fault_bit = 0;
    bit fault_value = 0;

    function automatic logic [DATA_W-1:0] faulty(input int addr, input logic [DATA_W-1:0] word);
      if (fault_on && addr == fault_addr) word[fault_bit] = fault_value;
      return word;
    endfunction

    always @(posedge clk) begin
      if (mem_req && !mem_we) read_stage[1] <= faulty(mem_addr, mem[mem_addr%WORDS]) & WMASK;
      else read_stage[1] <= {DATA_W{1'bx}};
      read_stage[2] <= read_stage[1];
      read_stage[3] <= read_stage[2];
      if (mem_req && mem_we)
        mem[mem_addr%WORDS] <= faulty(
            mem_addr, (mem[mem_addr%WORDS] & ~mem_wmask) | (mem_wdata & mem_wmask)
        );
    end

    assign mem_rdata = read_stage[lat];

    // ------------------------------------------------------------------------
    // Monitors
    // ------------------------------------------------------------------------
    longint go_edge = 0;
    longint end_edge = 0;
    int ops = 0;
    int outside = 0;
    int record_entry[$];
    longint record_num[$];
    int read_addr[$];

    always @(posedge clk) begin
      if (tr_go) begin
        go_edge = edge_count;
        ops = 0;
        outside = 0;
        read_addr.delete();
      end
      if (tr_valid_is && tr_read_is && test_mode) read_addr.push_back(tr_addr_is);
      if (tr_end) end_edge = edge_count;
      if (mem_req && test_mode) begin
        ops++;
        if (mem_addr < slice_base || mem_addr >= slice_base + (1 << slice_log2)) outside++;
      end
      if (tr_fail_ks) begin
        record_entry.push_back(tr_entry_ks);
        record_num.push_back(tr_num_ks);
      end
    end

    task automatic fill(input int seed);
      for (int a = 0; a < WORDS; a++) begin
        mem[a] = {$urandom, $urandom, $urandom} & WMASK;
        snapshot[a] = mem[a];
      end
    endtask

    task automatic check_restore(input string label);
      logic [DATA_W-1:0] want;
      int wrong;
      wrong = 0;
      for (int a = 0; a < WORDS; a++) begin
        want = faulty(a, snapshot[a]);
        if (mem[a] !== want) begin
          wrong++;
          if (wrong <= 3)
            $error("%s lat %0d: word %0d is %0h, was %0h", label, lat, a, mem[a], want);
        end
      end
      check($sformatf("%s lat %0d: words changed", label, lat), wrong, 0);
    endtask

    // signature of the original slice content in the reference order
    function automatic logic [DATA_W-1:0] predicted(input int order, input bit inverse);
      logic [DATA_W-1:0] state;
      int size;
      size  = 1 << slice_log2;
      state = '0;
      for (int i = 0; i < size; i++)
      state = misr_step(
          state,
          (inverse ? ~snapshot[(slice_base+visit(
              order, size, i
          ))%WORDS] : snapshot[(slice_base+visit(
              order, size, i))%WORDS]) & WMASK
      );
      return state;
    endfunction

    // reads in visit order: the prediction pass up, then every element in its
    // own direction
    task automatic check_reads(input string label, input int order, input bit downs[$]);
      int size;
      int wrong;
      int n;
      int position;
      int want;
      size  = 1 << slice_log2;
      wrong = 0;
      check($sformatf("%s lat %0d: reads", label, lat), read_addr.size(),
            (downs.size() + 1) * size);
      if (read_addr.size() == (downs.size() + 1) * size) begin
        for (int element = 0; element <= downs.size(); element++) begin
          for (int i = 0; i < size; i++) begin
            n = element * size + i;
            position = (element > 0 && downs[element-1]) ? size - 1 - i : i;
            want = slice_base | visit(order, size, position);
            if (read_addr[n] != want) begin
              wrong++;
              if (wrong <= 3)
                $error(
                    "%s lat %0d: read %0d at %0h, expected %0h", label, lat, n, read_addr[n], want
                );
            end
          end
        end
      end
      check($sformatf("%s lat %0d: reads out of order", label, lat), wrong, 0);
    endtask

    task automatic check_run(input string label, input int k, input int order, input bit last_down,
                             input bit faulted);
      int size;
      size = 1 << slice_log2;
      check($sformatf("%s lat %0d: TR_WINDOW", label, lat), tr_window, size + k * size + lat + 4);
      check($sformatf("%s lat %0d: grant to release", label, lat), end_edge - go_edge, tr_window);
      checks++;
      if (tr_window > (k + 1) * size + 16) begin
        errors++;
        $error("%s lat %0d: window %0d over (k+1)*S+16", label, lat, tr_window);
      end
      check($sformatf("%s lat %0d: ops", label, lat), ops, (k + 1) * size);
      check($sformatf("%s lat %0d: ops outside the slice", label, lat), outside, 0);
      check_restore(label);
      if (!faulted) begin
        check($sformatf("%s lat %0d: mismatch", label, lat), tr_mismatch, 0);
        check($sformatf("%s lat %0d: records", label, lat), record_entry.size(), 0);
        checks++;
        if (misr_state !== (last_down ? '0 : predicted(order, 1'b0))) begin
          errors++;
          $error("%s lat %0d: MISR %0h, expected %0h", label, lat, misr_state,
                 last_down ? '0 : predicted(order, 1'b0));
        end
      end
    endtask
  end

  // ==========================================================================
  // Programs
  // ==========================================================================
  function automatic logic [31:0] element(input int index, input bit down, input int order);
    return 32'(index) | (32'(down) << 5) | (32'(order) << 8);
  endfunction

  // entries as {ROM index, down}, with k and the last direction
  typedef struct {
    int index[$];
    bit down[$];
    int k;
  } program_t;

  program_t programs[3];

  function automatic void load_program(input int p, input int order);
    cfg_order = {16{END_ENTRY}};
    foreach (programs[p].index[n])
    cfg_order[n*32+:32] = element(programs[p].index[n], programs[p].down[n], order);
  endfunction

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  // Each run is given the longest window the transparent mode allows,
  // (k+1)*S + 16 cycles, plus the cycles from the start to tr_go and back.
  localparam int WATCH_MARGIN = 8;

  bit watch_on = 0;
  int watch_k = 0;
  longint watch_start = 0;
  longint watch_limit = 0;

  always @(posedge clk) begin
    if (watch_on && edge_count - watch_start > watch_limit) begin
      $fatal(1, "watchdog: run still busy %0d cycles after its start (k %0d, S %0d)",
             edge_count - watch_start, watch_k, 1 << slice_log2);
    end
  end

  task automatic run_once(input int k);
    watch_k     = k;
    watch_limit = (k + 1) * (1 << slice_log2) + 16 + WATCH_MARGIN;
    watch_start = edge_count;
    watch_on    = 1'b1;
    @(negedge clk);
    run_start = 1'b1;
    @(negedge clk);
    run_start = 1'b0;
    g_bench[1].record_entry.delete();
    g_bench[2].record_entry.delete();
    g_bench[3].record_entry.delete();
    g_bench[1].record_num.delete();
    g_bench[2].record_num.delete();
    g_bench[3].record_num.delete();
    test_mode = 1'b1;
    @(negedge clk);
    tr_go = 1'b1;
    @(negedge clk);
    tr_go = 1'b0;
    wait (!g_bench[1].tr_busy && !g_bench[2].tr_busy && !g_bench[3].tr_busy);
    watch_on = 1'b0;
    @(negedge clk);
    test_mode = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic run_all(input string label, input int p, input int order, input bit faulted,
                         input bit at_top = 1'b0);
    bit last_down;
    last_down = programs[p].down[programs[p].down.size()-1];
    load_program(p, order);
    if (!faulted) begin
      slice_base = 16'($urandom_range(0, WORDS / (1 << slice_log2) - 1) << slice_log2);
      if (at_top) slice_base = 16'hFFFF & ~16'((1 << slice_log2) - 1);
      g_bench[1].fill(0);
      g_bench[2].fill(0);
      g_bench[3].fill(0);
    end
    run_once(programs[p].k);
    g_bench[1].check_run(label, programs[p].k, order, last_down, faulted);
    g_bench[2].check_run(label, programs[p].k, order, last_down, faulted);
    g_bench[3].check_run(label, programs[p].k, order, last_down, faulted);
    g_bench[1].check_reads(label, order, programs[p].down);
    g_bench[3].check_reads(label, order, programs[p].down);
  endtask

  int orders[4] = '{0, 2, 4, 5};
  int sizes[5] = '{4, 5, 6, 7, 8};
  string label;

  initial begin
    // March C- in transparent form
    programs[0].index = '{4, 5, 4, 5, 2};
    programs[0].down = '{0, 0, 1, 1, 0};
    programs[0].k = 9;
    programs[1].index = '{4, 5, 2};
    programs[1].down = '{1, 0, 0};
    programs[1].k = 5;
    programs[2].index = '{2, 4, 3, 5, 2};
    programs[2].down = '{0, 1, 1, 0, 1};
    programs[2].k = 7;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // fault-free runs
    foreach (sizes[s]) begin
      foreach (orders[o]) begin
        for (int p = 0; p < 3; p++) begin
          slice_log2 = 4'(sizes[s]);
          label = $sformatf("S %0d order %0d program %0d", 1 << sizes[s], orders[o], p);
          run_all(label, p, orders[o], 1'b0);
        end
      end
    end

    // slices at the top of the address space
    foreach (sizes[s]) begin
      foreach (orders[o]) begin
        slice_log2 = 4'(sizes[s]);
        label = $sformatf("top S %0d order %0d", 1 << sizes[s], orders[o]);
        run_all(label, 2, orders[o], 1'b0, 1'b1);
      end
    end

    // stuck-at cell under March C-: the r1 elements, entries 1 and 3, differ
    foreach (sizes[s]) begin
      slice_log2 = 4'(sizes[s]);
      g_bench[1].fill(0);
      g_bench[2].fill(0);
      g_bench[3].fill(0);
      slice_base = 16'($urandom_range(0, WORDS / (1 << slice_log2) - 1) << slice_log2);
      g_bench[1].fault_addr = slice_base + $urandom_range(0, (1 << slice_log2) - 1);
      g_bench[2].fault_addr = slice_base + $urandom_range(0, (1 << slice_log2) - 1);
      g_bench[3].fault_addr = slice_base + $urandom_range(0, (1 << slice_log2) - 1);
      g_bench[1].fault_bit = $urandom_range(0, 39);
      g_bench[2].fault_bit = $urandom_range(0, 71);
      g_bench[3].fault_bit = $urandom_range(0, 12);
      g_bench[1].fault_value = $urandom;
      g_bench[2].fault_value = $urandom;
      g_bench[3].fault_value = $urandom;
      g_bench[1].fault_on = 1;
      g_bench[2].fault_on = 1;
      g_bench[3].fault_on = 1;
      label = $sformatf("stuck-at S %0d", 1 << sizes[s]);
      $assertoff(0, g_bench[1].u_engine.u_chk);
      $assertoff(0, g_bench[2].u_engine.u_chk);
      $assertoff(0, g_bench[3].u_engine.u_chk);
      run_all(label, 0, sizes[s] == 6 ? 4 : 0, 1'b1);
      $asserton(0, g_bench[1].u_engine.u_chk);
      $asserton(0, g_bench[2].u_engine.u_chk);
      $asserton(0, g_bench[3].u_engine.u_chk);
      begin
        int size;
        size = 1 << sizes[s];
        check({label, " lat 1 mismatch"}, g_bench[1].tr_mismatch, 1);
        check({label, " lat 2 mismatch"}, g_bench[2].tr_mismatch, 1);
        check({label, " lat 3 mismatch"}, g_bench[3].tr_mismatch, 1);
        check({label, " lat 1 records"}, g_bench[1].record_entry.size(), 2);
        check({label, " lat 2 records"}, g_bench[2].record_entry.size(), 2);
        check({label, " lat 3 records"}, g_bench[3].record_entry.size(), 2);
        if (g_bench[1].record_entry.size() == 2) begin
          check({label, " lat 1 first entry"}, g_bench[1].record_entry[0], 1);
          check({label, " lat 1 second entry"}, g_bench[1].record_entry[1], 3);
          check({label, " lat 1 first op number"}, g_bench[1].record_num[0], 5 * size - LAG - 1);
          check({label, " lat 1 second op number"}, g_bench[1].record_num[1], 9 * size - LAG - 1);
        end
        if (g_bench[3].record_entry.size() == 2) begin
          check({label, " lat 3 first entry"}, g_bench[3].record_entry[0], 1);
          check({label, " lat 3 second entry"}, g_bench[3].record_entry[1], 3);
        end
      end
      g_bench[1].fault_on = 0;
      g_bench[2].fault_on = 0;
      g_bench[3].fault_on = 0;
    end

    // a start clears the mismatch
    @(negedge clk);
    run_start = 1'b1;
    @(negedge clk);
    run_start = 1'b0;
    check("mismatch after a start", g_bench[1].tr_mismatch, 0);

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
