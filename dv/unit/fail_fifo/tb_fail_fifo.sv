// ============================================================================
// tb_fail_fifo.sv : fail FIFO against a reference queue
// ============================================================================

module tb_fail_fifo;

  localparam int PORTS = 8;
  localparam int DATA_W = 72;
  localparam int DEPTH = 16;
  localparam int NUM_W = 40;
  localparam logic [1:0] MODE_NORMAL = 2'd0;
  localparam logic [1:0] MODE_STOP = 2'd1;
  localparam logic [1:0] MODE_RERUN = 2'd2;
  localparam int RANDOM_CYCLES = 40000;

  typedef struct packed {
    logic [2:0]        port;
    logic [15:0]       addr;
    logic [DATA_W-1:0] bits;
    logic [3:0]        entry;
    logic [2:0]        index;
    logic [3:0]        loop0;
    logic [4:0]        loop1;
    logic [NUM_W-1:0]  num;
  } record_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  logic [PORTS-1:0] fail_ports_ks = '0;
  logic [PORTS*DATA_W-1:0] fail_bits_ks = '0;
  logic [15:0] tag_addr_ks = '0;
  logic [3:0] tag_entry_ks = '0;
  logic [2:0] tag_index_ks = '0;
  logic [3:0] tag_loop0_ks = '0;
  logic [4:0] tag_loop1_ks = '0;
  logic [NUM_W-1:0] tag_num_ks = '0;
  logic [NUM_W-1:0] tag_num_cs = '0;
  logic [1:0] run_mode = MODE_NORMAL;
  logic run_start = 1'b0;
  logic pass_start = 1'b0;
  logic pass_rerun = 1'b0;
  logic resume_set = 1'b0;
  logic [NUM_W-1:0] resume_op = '0;
  logic pop = 1'b0;

  logic stop_hit;
  logic stop_fs;
  logic overflow;
  logic [4:0] fifo_count;
  logic head_valid;
  logic [2:0] head_port;
  logic [15:0] head_addr;
  logic [DATA_W-1:0] head_bits;
  logic [3:0] head_entry;
  logic [2:0] head_index;
  logic [3:0] head_loop0;
  logic [4:0] head_loop1;
  logic [NUM_W-1:0] head_num;
  logic [42:0] skip_pos;
  logic [42:0] resume_pos;
  logic resume_valid;
  logic [PORTS-1:0] stored_ports_fs;

  // stage C record, moved to stage K at every edge
  logic [PORTS-1:0] next_ports = '0;
  logic [PORTS*DATA_W-1:0] next_bits = '0;
  logic [15:0] next_addr = '0;
  logic [3:0] next_entry = '0;
  logic [2:0] next_index = '0;
  logic [3:0] next_loop0 = '0;
  logic [4:0] next_loop1 = '0;

  always #5 clk = ~clk;

  ast_fail_fifo dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fail_ports_ks  (fail_ports_ks),
      .fail_bits_ks   (fail_bits_ks),
      .tag_addr_ks    (tag_addr_ks),
      .tag_entry_ks   (tag_entry_ks),
      .tag_index_ks   (tag_index_ks),
      .tag_loop0_ks   (tag_loop0_ks),
      .tag_loop1_ks   (tag_loop1_ks),
      .tag_num_ks     (tag_num_ks),
      .tag_num_cs     (tag_num_cs),
      .run_mode       (run_mode),
      .run_start      (run_start),
      .pass_start     (pass_start),
      .pass_rerun     (pass_rerun),
      .resume_set     (resume_set),
      .resume_op      (resume_op),
      .pop            (pop),
      .stop_hit       (stop_hit),
      .stop_fs        (stop_fs),
      .overflow       (overflow),
      .fifo_count     (fifo_count),
      .head_valid     (head_valid),
      .head_port      (head_port),
      .head_addr      (head_addr),
      .head_bits      (head_bits),
      .head_entry     (head_entry),
      .head_index     (head_index),
      .head_loop0     (head_loop0),
      .head_loop1     (head_loop1),
      .head_num       (head_num),
      .skip_pos       (skip_pos),
      .resume_pos     (resume_pos),
      .resume_valid   (resume_valid),
      .stored_ports_fs(stored_ports_fs)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Every input pulse acts at the edge that ends its cycle. Records at that
  // edge are judged with the state before it, and a clearing pulse wins over
  // what those records would set. A stop pulse is never raised for records
  // at a pass_start edge, because that pass is over.
  record_t             ref_queue        [$];
  logic                ref_overflow;
  logic                ref_pass_block;
  logic                ref_run_block;
  logic                ref_stopped;
  logic                ref_stop_fs;
  logic    [     42:0] ref_skip;
  logic    [     42:0] ref_resume;
  logic                ref_resume_valid;
  logic    [PORTS-1:0] ref_stored;

  int                  errors = 0;
  int                  checks = 0;
  int                  pushes = 0;
  int                  drops = 0;
  int                  stops = 0;
  int                  hits = 0;
  int                  rerun_hits = 0;
  int                  multi_pushes = 0;

  function automatic logic [42:0] position(logic [NUM_W-1:0] num, int port);
    return {num, port[2:0]};
  endfunction

  task automatic ref_reset();
    ref_queue.delete();
    ref_overflow     = 1'b0;
    ref_pass_block   = 1'b0;
    ref_run_block    = 1'b0;
    ref_stopped      = 1'b0;
    ref_stop_fs      = 1'b0;
    ref_skip         = '0;
    ref_resume       = '0;
    ref_resume_valid = 1'b0;
    ref_stored       = '0;
  endtask

  // records of the coming edge, judged with the state before it
  function automatic void ref_judge(output logic any_at_skip, output int first_drop,
                                    output logic [PORTS-1:0] store_ports);
    int free_slots;
    free_slots  = DEPTH - ref_queue.size();
    any_at_skip = 1'b0;
    first_drop  = -1;
    store_ports = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (fail_ports_ks[port] && position(tag_num_ks, port) >= ref_skip) begin
        any_at_skip = 1'b1;
        if (!ref_pass_block && !ref_run_block && free_slots > 0) begin
          store_ports[port] = 1'b1;
          free_slots--;
        end else if (first_drop < 0) begin
          first_drop = port;
        end
      end
    end
  endfunction

  function automatic logic ref_stop_rule(logic any_at_skip, int first_drop);
    case (run_mode)
      MODE_STOP:  return any_at_skip;
      MODE_RERUN: return first_drop >= 0;
      default:    return 1'b0;
    endcase
  endfunction

  // stop decision that stop_hit must show before the edge
  function automatic logic ref_stop_hit();
    logic             any_at_skip;
    int               first_drop;
    logic [PORTS-1:0] store_ports;
    ref_judge(any_at_skip, first_drop, store_ports);
    return ref_stop_rule(any_at_skip, first_drop) && !ref_stopped && !pass_start && !run_start;
  endfunction

  task automatic ref_edge();
    int      size_before;
    int      first_drop;
    logic    any_at_skip;
    logic    stop_event;
    record_t rec;

    size_before = ref_queue.size();
    ref_judge(any_at_skip, first_drop, ref_stored);

    // records in port order
    for (int port = 0; port < PORTS; port++) begin
      if (ref_stored[port]) begin
        rec.port  = port[2:0];
        rec.addr  = tag_addr_ks;
        rec.bits  = fail_bits_ks[port*DATA_W+:DATA_W];
        rec.entry = tag_entry_ks;
        rec.index = tag_index_ks;
        rec.loop0 = tag_loop0_ks;
        rec.loop1 = tag_loop1_ks;
        rec.num   = tag_num_ks;
        ref_queue.push_back(rec);
        pushes++;
      end
    end
    if ($countones(ref_stored) > 1) multi_pushes++;

    // pop of the head held before this edge
    if (pop && size_before > 0) void'(ref_queue.pop_front());

    // stop rule of the mode
    stop_event  = ref_stop_rule(any_at_skip, first_drop);
    ref_stop_fs = stop_event && !ref_stopped && !pass_start && !run_start;
    if (ref_stop_fs) stops++;
    if (stop_event) ref_stopped = 1'b1;

    // overflow and RESUME
    if (first_drop >= 0) begin
      drops++;
      ref_overflow = 1'b1;
      if (run_mode == MODE_NORMAL) ref_run_block = 1'b1;
      else ref_pass_block = 1'b1;
    end
    if (!ref_resume_valid && first_drop >= 0) begin
      ref_resume       = position(tag_num_ks, first_drop);
      ref_resume_valid = 1'b1;
    end else if (!ref_resume_valid && resume_set) begin
      ref_resume       = position(resume_op, 0);
      ref_resume_valid = 1'b1;
    end

    // pass and run pulses
    if (pass_start) begin
      ref_skip         = pass_rerun ? ref_resume : '0;
      ref_resume       = '0;
      ref_resume_valid = 1'b0;
      ref_pass_block   = 1'b0;
      ref_stopped      = 1'b0;
    end
    if (run_start) begin
      ref_skip         = '0;
      ref_resume       = '0;
      ref_resume_valid = 1'b0;
      ref_pass_block   = 1'b0;
      ref_run_block    = 1'b0;
      ref_stopped      = 1'b0;
      ref_overflow     = 1'b0;
    end
  endtask

  // ==========================================================================
  // Compare
  // ==========================================================================
  task automatic expect_equal(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $error("t=%0t %s: got %0h, expected %0h", $time, what, got, want);
      end
    end
  endtask

  task automatic check_outputs();
    record_t head;
    expect_equal("fifo_count", fifo_count, ref_queue.size());
    expect_equal("head_valid", head_valid, ref_queue.size() != 0);
    expect_equal("overflow", overflow, ref_overflow);
    expect_equal("stop_fs", stop_fs, ref_stop_fs);
    expect_equal("skip_pos", skip_pos, ref_skip);
    expect_equal("resume_pos", resume_pos, ref_resume);
    expect_equal("resume_valid", resume_valid, ref_resume_valid);
    expect_equal("stored_ports_fs", stored_ports_fs, ref_stored);
    head = (ref_queue.size() != 0) ? ref_queue[0] : '0;
    expect_equal("head_port", head_port, head.port);
    expect_equal("head_addr", head_addr, head.addr);
    expect_equal("head_bits", head_bits, head.bits);
    expect_equal("head_entry", head_entry, head.entry);
    expect_equal("head_index", head_index, head.index);
    expect_equal("head_loop0", head_loop0, head.loop0);
    expect_equal("head_loop1", head_loop1, head.loop1);
    expect_equal("head_num", head_num, head.num);
  endtask

  // one clock: inputs are set, stop_hit is checked, the edge acts, outputs
  // are checked
  task automatic step();
    logic want_hit;
    #2;
    want_hit = ref_stop_hit();
    expect_equal("stop_hit", stop_hit, want_hit);
    if (want_hit) hits++;
    if (want_hit && (run_mode == MODE_RERUN)) rerun_hits++;
    @(posedge clk);
    ref_edge();
    #1;
    check_outputs();
    fail_ports_ks = next_ports;
    fail_bits_ks  = next_bits;
    tag_addr_ks   = next_addr;
    tag_entry_ks  = next_entry;
    tag_index_ks  = next_index;
    tag_loop0_ks  = next_loop0;
    tag_loop1_ks  = next_loop1;
    tag_num_ks    = tag_num_cs;
    next_ports    = '0;
    run_start     = 1'b0;
    pass_start    = 1'b0;
    pass_rerun    = 1'b0;
    resume_set    = 1'b0;
    pop           = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  logic [NUM_W-1:0] op_num;

  // records of the next cycle, at stage C during this one
  task automatic stage_records(logic [PORTS-1:0] ports, logic [NUM_W-1:0] num);
    next_ports = ports;
    tag_num_cs = num;
    next_addr  = $urandom();
    next_entry = $urandom();
    next_index = $urandom();
    next_loop0 = $urandom();
    next_loop1 = $urandom();
    for (int port = 0; port < PORTS; port++) begin
      next_bits[port*DATA_W+:DATA_W] = {$urandom(), $urandom(), $urandom()};
    end
  endtask

  // records at stage K in the coming cycle, after a quiet cycle at stage C
  task automatic put_records(logic [PORTS-1:0] ports, logic [NUM_W-1:0] num);
    stage_records(ports, num);
    step();
  endtask

  task automatic new_run(logic [1:0] mode);
    run_start  = 1'b1;
    pass_start = 1'b1;
    step();
    run_mode = mode;
    op_num   = '0;
  endtask

  task automatic drain();
    while (fifo_count != 0) begin
      pop = 1'b1;
      step();
    end
  endtask

  task automatic fill_to(int count);
    while (fifo_count < count) begin
      put_records(8'h01 << (op_num % PORTS), op_num);
      op_num++;
      step();
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic directed_one_slot(logic [1:0] mode);
    new_run(mode);
    drain();
    fill_to(DEPTH - 1);
    put_records(8'hFF, op_num);
    step();
    expect_equal("one slot: stored", stored_ports_fs, 8'h01);
    expect_equal("one slot: count", fifo_count, DEPTH);
    expect_equal("one slot: overflow", overflow, 1'b1);
    expect_equal("one slot: resume", resume_pos, {op_num, 3'd1});
    // stop-on-fail already stopped on the first filling record
    expect_equal("one slot: stop", stop_fs, mode == MODE_RERUN);
    op_num++;

    // a pop frees a slot, but the block holds
    put_records(8'h10, op_num);
    pop = 1'b1;
    step();
    expect_equal("after overflow: stored", stored_ports_fs, 8'h00);
    expect_equal("after overflow: count", fifo_count, DEPTH - 1);
    drain();
  endtask

  task automatic directed_fill_at_pass_start(logic [1:0] mode, logic rerun);
    new_run(mode);
    drain();
    fill_to(DEPTH - 4);
    resume_set = 1'b1;
    resume_op  = op_num + 40'd7;
    step();
    put_records(8'hFF, op_num);
    pass_start = 1'b1;
    pass_rerun = rerun;
    step();
    expect_equal("pass edge: stored", stored_ports_fs, 8'h0F);
    expect_equal("pass edge: resume cleared", resume_valid, 1'b0);
    expect_equal("pass edge: overflow", overflow, 1'b1);
    op_num = '0;

    // the new pass stores again unless normal mode blocks the run
    pop = 1'b1;
    step();
    put_records(8'h01, op_num);
    step();
    expect_equal("next pass: stored", stored_ports_fs,
                 (mode == MODE_NORMAL || rerun) ? 8'h00 : 8'h01);
    drain();
  endtask

  task automatic directed_skip();
    new_run(MODE_STOP);
    drain();
    put_records(8'hFF, 40'd5);
    step();
    expect_equal("skip: first stop", stop_fs, 1'b1);
    resume_set = 1'b1;
    resume_op  = 40'd9;
    step();
    expect_equal("skip: resume from set", resume_pos, {40'd9, 3'd0});
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    drain();

    expect_equal("skip: skip", skip_pos, {40'd9, 3'd0});
    put_records(8'hFF, 40'd8);
    step();
    expect_equal("skip: below skip", stored_ports_fs, 8'h00);
    put_records(8'hFF, 40'd9);
    step();
    expect_equal("skip: at skip op", stored_ports_fs, 8'hFF);
    drain();
  endtask

  task automatic directed_skip_port();
    // SKIP at op 4 port 3 via an overflow in rerun mode
    new_run(MODE_RERUN);
    drain();
    fill_to(DEPTH - 3);
    op_num = 40'd4;
    put_records(8'hFF, op_num);
    step();
    expect_equal("skip port: resume", resume_pos, {40'd4, 3'd3});
    drain();
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    expect_equal("skip port: skip", skip_pos, {40'd4, 3'd3});
    put_records(8'hFF, 40'd3);
    step();
    expect_equal("skip port: op below", stored_ports_fs, 8'h00);
    put_records(8'hFF, 40'd4);
    step();
    expect_equal("skip port: same op", stored_ports_fs, 8'hF8);
    put_records(8'h81, 40'h80_0000_0000);
    step();
    expect_equal("skip port: high op", stored_ports_fs, 8'h81);
    drain();
  endtask

  // records at stage C across an edge that changes SKIP are judged with the
  // new SKIP
  task automatic directed_early_compare();
    new_run(MODE_STOP);
    drain();

    // rerun raises SKIP from 0 to op 6
    resume_set = 1'b1;
    resume_op  = 40'd6;
    step();
    stage_records(8'h0F, 40'd5);
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    stage_records(8'h0F, 40'd6);
    step();
    expect_equal("rerun edge: below new skip", stored_ports_fs, 8'h00);
    step();
    expect_equal("rerun edge: at new skip", stored_ports_fs, 8'h0F);
    drain();

    // rerun lowers SKIP from op 6 to op 3
    resume_set = 1'b1;
    resume_op  = 40'd3;
    step();
    stage_records(8'h30, 40'd4);
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    step();
    expect_equal("rerun edge: above new skip", stored_ports_fs, 8'h30);
    drain();

    // a new group clears SKIP
    stage_records(8'hC0, 40'd1);
    pass_start = 1'b1;
    step();
    step();
    expect_equal("group edge: skip cleared", stored_ports_fs, 8'hC0);
    drain();

    // a new run clears SKIP, here without a pass_start as at a start edge
    resume_set = 1'b1;
    resume_op  = 40'd8;
    step();
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    drain();
    expect_equal("run edge: skip before", skip_pos, {40'd8, 3'd0});
    stage_records(8'h03, 40'd0);
    run_start = 1'b1;
    step();
    step();
    expect_equal("run edge: skip cleared", stored_ports_fs, 8'h03);
    drain();

    // rerun to a SKIP with a port part, op equal at the edge
    run_mode   = MODE_RERUN;
    pass_start = 1'b1;
    step();
    fill_to(DEPTH - 3);
    put_records(8'hFF, 40'd4);
    step();
    expect_equal("port edge: resume", resume_pos, {40'd4, 3'd3});
    drain();
    stage_records(8'hFF, 40'd4);
    pass_start = 1'b1;
    pass_rerun = 1'b1;
    step();
    stage_records(8'hFF, 40'd3);
    step();
    expect_equal("port edge: same op", stored_ports_fs, 8'hF8);
    step();
    expect_equal("port edge: op below", stored_ports_fs, 8'h00);
    drain();
  endtask

  // stop_hit is shown before the edge that logs the stopping record
  task automatic directed_stop_hit(logic [1:0] mode);
    new_run(mode);
    drain();
    if (mode == MODE_RERUN) fill_to(DEPTH);
    put_records(8'h24, op_num);
    #2;
    expect_equal("stop hit: first", stop_hit, mode != MODE_NORMAL);
    step();
    expect_equal("stop hit: pulse after", stop_fs, mode != MODE_NORMAL);
    op_num++;

    // a second stopping record in the same pass
    put_records(8'h01, op_num);
    #2;
    expect_equal("stop hit: once per pass", stop_hit, 1'b0);
    step();
    op_num++;

    // records at a pass_start edge belong to the ending pass
    put_records(8'h01, op_num);
    pass_start = 1'b1;
    #2;
    expect_equal("stop hit: pass edge", stop_hit, 1'b0);
    step();
    op_num = '0;

    // the new pass stops again
    if (mode == MODE_RERUN) begin
      drain();
      fill_to(DEPTH);
    end
    put_records(8'h80, op_num);
    #2;
    expect_equal("stop hit: next pass", stop_hit, mode != MODE_NORMAL);
    step();
    drain();
  endtask

  task automatic directed_pop_empty_with_push();
    new_run(MODE_NORMAL);
    drain();
    put_records(8'h06, 40'd1);
    pop = 1'b1;
    step();
    expect_equal("pop empty: count", fifo_count, 5'd2);
    expect_equal("pop empty: head port", head_port, 3'd1);
    drain();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic random_traffic(int cycles);
    int fail_percent;
    int pop_percent;
    int pass_left;
    logic [1:0] mode;
    logic [1:0] next_mode;
    logic new_pass;
    logic new_run_now;
    logic rerun_now;

    mode = $urandom_range(2);
    new_run(mode);
    fail_percent = $urandom_range(60, 5);
    pop_percent  = $urandom_range(90, 10);
    pass_left    = $urandom_range(400, 20);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      if ($urandom_range(99) < pop_percent) pop = 1'b1;
      if ($urandom_range(99) < 2) begin
        resume_set = 1'b1;
        resume_op  = op_num;
      end

      // a stopped pass is rerun early, as the sequencer would after CONTINUE
      pass_left--;
      new_pass = (pass_left == 0) || (ref_stopped && $urandom_range(7) == 0);
      new_run_now = new_pass && $urandom_range(15) == 0;
      rerun_now   = new_pass && !new_run_now && mode != MODE_NORMAL && ref_resume_valid &&
          $urandom_range(3) != 0;
      next_mode = $urandom_range(2);

      // the sequencer gives run_start alone, and pass_start at the grant
      if (new_pass) begin
        pass_start   = !new_run_now || $urandom_range(1) == 0;
        pass_rerun   = rerun_now;
        run_start    = new_run_now;
        pass_left    = $urandom_range(400, 20);
        fail_percent = $urandom_range(60, 5);
        pop_percent  = $urandom_range(90, 10);
        op_num       = '0;
      end

      // A rerun sometimes numbers its ops from just below RESUME, so the
      // first records of the pass sit on the SKIP boundary while SKIP changes.
      if (rerun_now && $urandom_range(1) == 0) begin
        op_num = ref_resume[42:3] - $urandom_range(2);
        if (ref_resume[42:3] < 3) op_num = '0;
      end

      // the next cycle's records are known one cycle ahead
      if ($urandom_range(99) < fail_percent) stage_records($urandom(), op_num);
      else tag_num_cs = op_num;
      op_num = op_num + $urandom_range(2, 1);

      step();

      if (new_run_now) begin
        mode     = next_mode;
        run_mode = mode;
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    ref_reset();
    op_num = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_outputs();

    for (int mode = 0; mode < 3; mode++) directed_one_slot(mode[1:0]);
    for (int mode = 0; mode < 3; mode++) begin
      directed_fill_at_pass_start(mode[1:0], 1'b0);
      directed_fill_at_pass_start(mode[1:0], 1'b1);
    end
    directed_skip();
    directed_skip_port();
    directed_early_compare();
    directed_pop_empty_with_push();
    for (int mode = 0; mode < 3; mode++) directed_stop_hit(mode[1:0]);

    repeat (8) random_traffic(RANDOM_CYCLES / 8);

    $display("fail FIFO: %0d checks, %0d pushes, %0d multi-record edges, %0d drops, %0d stops",
             checks, pushes, multi_pushes, drops, stops);
    $display("fail FIFO: %0d stop decisions, %0d of them in rerun-and-skip", hits, rerun_hits);
    if (errors == 0 && multi_pushes > 0 && drops > 0 && stops > 0 && hits > 0 &&
        rerun_hits > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
