// ============================================================================
// tb_fail_count.sv : fail counters against a reference model
// ============================================================================

module tb_fail_count;

  localparam int PORTS = 8;
  localparam int DATA_W = 72;
  localparam longint TOTAL_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam int IO_MAX = 16'hFFFF;
  localparam logic [1:0] MODE_NORMAL = 2'd0;
  localparam logic [1:0] MODE_STOP = 2'd1;
  localparam logic [1:0] MODE_RERUN = 2'd2;
  localparam int PASSES = 300;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] run_mode = MODE_NORMAL;
  logic pass_start = 1'b0;
  logic count_clear = 1'b0;
  logic [2:0] io_select = '0;
  logic [2:0] grp_cmux_log2 = '0;
  logic [PORTS-1:0] fail_ports_ks = '0;
  logic [PORTS*DATA_W-1:0] fail_bits_ks = '0;
  logic [15:0] tag_addr_ks = '0;
  logic [3:0] tag_entry_ks = '0;
  logic [3:0] tag_loop0_ks = '0;
  logic [4:0] tag_loop1_ks = '0;
  logic [PORTS-1:0] stored_ports_fs = '0;
  logic [PORTS*32-1:0] fail_total;
  logic [PORTS*32-1:0] fail_rows;
  logic [DATA_W*16-1:0] io_count;

  always #5 clk = ~clk;

  ast_fail_count dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_mode       (run_mode),
      .pass_start     (pass_start),
      .count_clear    (count_clear),
      .io_select      (io_select),
      .grp_cmux_log2  (grp_cmux_log2),
      .fail_ports_ks  (fail_ports_ks),
      .fail_bits_ks   (fail_bits_ks),
      .tag_addr_ks    (tag_addr_ks),
      .tag_entry_ks   (tag_entry_ks),
      .tag_loop0_ks   (tag_loop0_ks),
      .tag_loop1_ks   (tag_loop1_ks),
      .stored_ports_fs(stored_ports_fs),
      .fail_total     (fail_total),
      .fail_rows      (fail_rows),
      .io_count       (io_count)
  );

  bind ast_fail_count ast_fail_count_chk u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_mode       (run_mode),
      .count_clear    (count_clear),
      .fail_fs        (fail_fs),
      .stored_ports_fs(stored_ports_fs),
      .counted        (counted),
      .new_row        (new_row),
      .fail_total     (fail_total),
      .fail_rows      (fail_rows),
      .io_count       (io_count)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit valid;
    logic [PORTS-1:0] ports;
    int row;
    int tag;
    logic [DATA_W-1:0] io_bits;
    int io_port;
  } record_t;

  longint ref_total[PORTS];
  longint ref_rows[PORTS];
  int ref_io[DATA_W];
  bit prev_valid[PORTS];
  int prev_row[PORTS];
  int prev_tag[PORTS];
  record_t pending;
  int counted_reads = 0;
  int counted_rows = 0;

  function automatic void ref_clear_counts();
    foreach (ref_total[p]) begin
      ref_total[p] = 0;
      ref_rows[p]  = 0;
    end
    foreach (ref_io[j]) ref_io[j] = 0;
  endfunction

  // A read is one failing port of a record. It counts in normal mode, or
  // elsewhere when the FIFO stored it. Its row is new unless the port's last
  // failing read was in the same element and row.
  function automatic void ref_apply(input record_t rec, input logic [PORTS-1:0] stored,
                                    input logic [1:0] mode);
    bit counts;
    bit same;
    for (int p = 0; p < PORTS; p++) begin
      if (!rec.ports[p]) continue;
      counts = (mode == MODE_NORMAL) || stored[p];
      same   = prev_valid[p] && prev_tag[p] == rec.tag && prev_row[p] == rec.row;
      if (counts) begin
        if (ref_total[p] < TOTAL_MAX) ref_total[p]++;
        counted_reads++;
        if (!same) begin
          if (ref_rows[p] < TOTAL_MAX) ref_rows[p]++;
          counted_rows++;
        end
        if (p == rec.io_port) begin
          for (int j = 0; j < DATA_W; j++) if (rec.io_bits[j] && ref_io[j] < IO_MAX) ref_io[j]++;
        end
      end
      prev_valid[p] = 1'b1;
      prev_tag[p]   = rec.tag;
      prev_row[p]   = rec.row;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (count_clear) begin
        ref_clear_counts();
      end else if (pending.valid) begin
        ref_apply(pending, stored_ports_fs, run_mode);
      end
      if (pass_start) foreach (prev_valid[p]) prev_valid[p] = 1'b0;

      pending.valid   = !count_clear && (fail_ports_ks != 0);
      pending.ports   = fail_ports_ks;
      pending.row     = int'(tag_addr_ks >> grp_cmux_log2);
      pending.tag     = {tag_entry_ks, tag_loop0_ks, tag_loop1_ks};
      pending.io_port = io_select;
      pending.io_bits = fail_bits_ks[io_select*DATA_W+:DATA_W];
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 20) $error("t=%0t %s: got %0d, expected %0d", $time, what, got, want);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        check($sformatf("FAIL_TOTAL%0d", p), fail_total[p*32+:32], ref_total[p]);
        check($sformatf("FAIL_ROWS%0d", p), fail_rows[p*32+:32], ref_rows[p]);
      end
      for (int j = 0; j < DATA_W; j++)
      check($sformatf("IO_COUNT%0d", j), io_count[j*16+:16], ref_io[j]);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic [PORTS-1:0] last_ports = '0;

  // stored_ports_fs follows the records by one edge, as the FIFO's does
  always @(posedge clk) begin
    stored_ports_fs <= last_ports & PORTS'($urandom);
    last_ports      <= fail_ports_ks;
  end

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      fail_ports_ks = '0;
      count_clear   = 1'b0;
      pass_start    = 1'b0;
    end
  endtask

  task automatic record(input logic [PORTS-1:0] ports, input int addr, input int tag,
                        input bit clear);
    @(negedge clk);
    fail_ports_ks = ports;
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 3; k++) fail_bits_ks[p*DATA_W+k*24+:24] = $urandom & $urandom;
    end
    tag_addr_ks = addr[15:0];
    {tag_entry_ks, tag_loop0_ks, tag_loop1_ks} = tag[12:0];
    count_clear = clear;
    pass_start = 1'b0;
  endtask

  task automatic run_pass(input logic [1:0] mode, input int elements);
    int tag;
    int ops;
    // a pass starts with an empty pipeline
    idle(4);
    run_mode = mode;
    grp_cmux_log2 = 3'($urandom_range(0, 5));
    io_select = 3'($urandom_range(0, 7));
    @(negedge clk);
    pass_start = 1'b1;
    idle(4);
    for (int e = 0; e < elements; e++) begin
      tag = $urandom_range(0, 8191);
      ops = $urandom_range(1, 24);
      for (int k = 0; k < ops; k++) begin
        record($urandom_range(0, 3) == 0 ? PORTS'($urandom) : '0, $urandom_range(0, 63), tag,
               $urandom_range(0, 400) == 0);
      end
    end
    idle(4);
  endtask

  initial begin
    ref_clear_counts();
    foreach (prev_valid[p]) prev_valid[p] = 1'b0;
    pending.valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random passes in every mode
    for (int n = 0; n < PASSES; n++) begin
      case ($urandom_range(
          0, 2
      ))
        0: run_pass(MODE_NORMAL, $urandom_range(1, 8));
        1: run_pass(MODE_STOP, $urandom_range(1, 8));
        default: run_pass(MODE_RERUN, $urandom_range(1, 8));
      endcase
    end

    // same row twice in one element, then again after an element change
    run_mode = MODE_NORMAL;
    grp_cmux_log2 = 3'd2;
    @(negedge clk);
    pass_start = 1'b1;
    idle(4);
    record(8'h01, 4, 100, 1'b0);
    record(8'h01, 5, 100, 1'b0);
    record(8'h01, 9, 100, 1'b0);
    record(8'h01, 9, 101, 1'b0);
    idle(4);

    // the same element tag and row in the next pass is a new row
    @(negedge clk);
    pass_start = 1'b1;
    idle(4);
    record(8'h01, 9, 101, 1'b0);
    idle(4);
    check("row after a pass start", fail_rows[0+:32], ref_rows[0]);

    // COUNT_CLEAR at the edge that would count a fail
    record(8'hFF, 1, 102, 1'b1);
    idle(4);
    record(8'h0F, 1, 102, 1'b0);
    record(8'hF0, 2, 102, 1'b1);
    idle(4);

    // IO_COUNT saturation on one bit of the selected port
    io_select = 3'd5;
    @(negedge clk);
    for (int k = 0; k < 66000; k++) begin
      @(negedge clk);
      fail_ports_ks = 8'h20;
      fail_bits_ks = '0;
      fail_bits_ks[5*DATA_W+7] = 1'b1;
      tag_addr_ks = 16'(k);
      count_clear = 1'b0;
    end
    idle(4);
    check("IO_COUNT7 saturated", io_count[7*16+:16], IO_MAX);

    // FAIL_TOTAL and FAIL_ROWS saturation, from a value loaded one below it,
    // with the step assertions off across the load
    $assertoff(0, dut.u_chk);
    @(negedge clk);
    dut.fail_total[3*32+:32] = 32'hFFFF_FFFE;
    dut.fail_rows[3*32+:32] = 32'hFFFF_FFFE;
    ref_total[3] = 32'hFFFF_FFFE;
    ref_rows[3] = 32'hFFFF_FFFE;
    @(negedge clk);
    $asserton(0, dut.u_chk);
    for (int k = 0; k < 5; k++) record(8'h08, 16 * k, 200, 1'b0);
    idle(4);
    check("FAIL_TOTAL3 saturated", fail_total[3*32+:32], TOTAL_MAX);
    check("FAIL_ROWS3 saturated", fail_rows[3*32+:32], TOTAL_MAX);

    $display("%0d reads and %0d rows counted by the reference", counted_reads, counted_rows);
    if (counted_reads < 1000 || counted_rows < 500) begin
      errors++;
      $error("too few counted reads for a meaningful test");
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
