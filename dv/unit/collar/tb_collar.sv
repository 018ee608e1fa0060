// ============================================================================
// tb_collar.sv : collar bypass, M register, capture and blocking
// ============================================================================

module tb_collar;

  localparam int DATA_W = 72;
  localparam int ADDR_W = 16;
  localparam int WORDS = 16;
  localparam int INSTANCES = 6;

  // latency, group latency and width of each collar under test
  localparam int LAT_TABLE[INSTANCES] = '{1, 1, 1, 2, 2, 3};
  localparam int GROUP_LAT_TABLE[INSTANCES] = '{1, 2, 3, 2, 3, 3};
  localparam int WIDTH_TABLE[INSTANCES] = '{72, 13, 40, 1, 33, 64};

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Shared stimulus
  // ==========================================================================
  logic test_mode = 1'b0;
  logic op_valid_is = 1'b0;
  logic op_read_is = 1'b0;
  logic [INSTANCES-1:0] op_sel_is = '0;
  logic [ADDR_W-1:0] addr_is = '0;
  logic [DATA_W-1:0] wdata_is = '0;
  logic [DATA_W-1:0] wmask_is = '0;

  logic func_req = 1'b0;
  logic func_we = 1'b0;
  logic [ADDR_W-1:0] func_addr = '0;
  logic [DATA_W-1:0] func_wdata = '0;
  logic [DATA_W-1:0] func_wmask = '0;

  int errors = 0;
  int checks = 0;
  int captures = 0;
  int blocks = 0;

  function automatic logic [DATA_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  task automatic expect_equal(string what, int unit_index, logic [DATA_W-1:0] got,
                              logic [DATA_W-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $error("t=%0t collar %0d %s: got %0h, expected %0h", $time, unit_index, what, got, want);
      end
    end
  endtask

  // ==========================================================================
  // Collars, SRAM models and checks
  // ==========================================================================
  genvar inst;
  generate
    for (inst = 0; inst < INSTANCES; inst++) begin : g_collar
      localparam int LAT = LAT_TABLE[inst];
      localparam int GROUP_LAT = GROUP_LAT_TABLE[inst];
      localparam int WIDTH = WIDTH_TABLE[inst];
      localparam logic [DATA_W-1:0] WIDTH_MASK = {DATA_W{1'b1}} >> (DATA_W - WIDTH);

      logic [DATA_W-1:0] func_rdata;
      logic mem_req;
      logic mem_we;
      logic [ADDR_W-1:0] mem_addr;
      logic [DATA_W-1:0] mem_wdata;
      logic [DATA_W-1:0] mem_wmask;
      logic [DATA_W-1:0] mem_rdata = '0;
      logic [DATA_W-1:0] cap_data_cs;
      logic blocked;

      ast_collar #(
          .WIDTH    (WIDTH),
          .LAT      (LAT),
          .GROUP_LAT(GROUP_LAT)
      ) dut (
          .clk        (clk),
          .rst_n      (rst_n),
          .test_mode  (test_mode),
          .op_valid_is(op_valid_is),
          .op_read_is (op_read_is),
          .op_sel_is  (op_sel_is[inst]),
          .addr_is    (addr_is),
          .wdata_is   (wdata_is),
          .wmask_is   (wmask_is),
          .func_req   (func_req),
          .func_we    (func_we),
          .func_addr  (func_addr),
          .func_wdata (func_wdata),
          .func_wmask (func_wmask),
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

      // SRAM of latency LAT: data is driven only in the cycle before the
      // capture edge, and random values elsewhere catch a misaligned capture
      logic [DATA_W-1:0] sram[WORDS];
      int read_due[$];
      logic [DATA_W-1:0] read_data[$];

      initial begin
        for (int word = 0; word < WORDS; word++) sram[word] = random_word();
      end

      always @(posedge clk) begin
        int this_edge;
        this_edge = cycle + 1;
        if (mem_req) begin
          if (mem_we) begin
            sram[mem_addr%WORDS] = (sram[mem_addr%WORDS] & ~mem_wmask) | (mem_wdata & mem_wmask);
          end else begin
            read_due.push_back(this_edge + LAT - 1);
            read_data.push_back(sram[mem_addr%WORDS]);
          end
        end
        if (read_due.size() != 0 && read_due[0] == this_edge) begin
          void'(read_due.pop_front());
          mem_rdata <= read_data.pop_front();
        end else begin
          mem_rdata <= random_word();
        end
      end

      // reference content and expectations from the issued ops
      logic [DATA_W-1:0] ref_mem[WORDS];
      int expect_due[$];
      logic [DATA_W-1:0] expect_data[$];

      logic select_now;
      logic select_before;
      logic hit_before;
      logic read_before;
      logic [ADDR_W-1:0] addr_before;
      logic [DATA_W-1:0] wdata_before;
      logic [DATA_W-1:0] wmask_before;
      logic func_req_before;

      always @(posedge clk) begin
        int this_edge;
        this_edge       = cycle + 1;

        // values before this edge
        select_before   = select_now;
        select_now      = rst_n && test_mode;
        hit_before      = op_valid_is && op_sel_is[inst];
        read_before     = op_read_is;
        addr_before     = addr_is;
        wdata_before    = wdata_is;
        wmask_before    = wmask_is;
        func_req_before = func_req;

        // the op was issued at the previous edge, so stage C is GROUP_LAT + 1 ahead
        if (rst_n && hit_before) begin
          if (read_before) begin
            expect_due.push_back(this_edge + 1 + GROUP_LAT);
            expect_data.push_back(ref_mem[addr_before%WORDS] & WIDTH_MASK);
          end else begin
            ref_mem[addr_before%WORDS] = (ref_mem[addr_before%WORDS] & ~wmask_before) |
                (wdata_before & wmask_before);
          end
        end

        #2;
        if (!rst_n) begin
          select_now = 1'b0;
        end else if (!select_now) begin
          expect_equal("bypass req", inst, mem_req, func_req);
          expect_equal("bypass we", inst, mem_we, func_we);
          expect_equal("bypass addr", inst, mem_addr, func_addr);
          expect_equal("bypass wdata", inst, mem_wdata, func_wdata);
          expect_equal("bypass wmask", inst, mem_wmask, func_wmask);
        end else begin
          expect_equal("test req", inst, mem_req, hit_before);
          if (hit_before) begin
            expect_equal("test we", inst, mem_we, !read_before);
            expect_equal("test addr", inst, mem_addr, addr_before);
            expect_equal("test wdata", inst, mem_wdata, wdata_before & WIDTH_MASK);
            expect_equal("test wmask", inst, mem_wmask, wmask_before & WIDTH_MASK);
          end
        end
        expect_equal("func rdata", inst, func_rdata, mem_rdata);
        if (rst_n) begin
          expect_equal("blocked", inst, blocked, select_before && func_req_before);
          if (blocked) blocks++;
        end
        if (expect_due.size() != 0 && expect_due[0] == cycle) begin
          void'(expect_due.pop_front());
          expect_equal("capture", inst, cap_data_cs, expect_data.pop_front());
          captures++;
        end
        if (expect_due.size() != 0 && expect_due[0] < cycle) begin
          errors++;
          $error("collar %0d: expectation for edge %0d never checked", inst, expect_due[0]);
          void'(expect_due.pop_front());
          void'(expect_data.pop_front());
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic next_cycle();
    @(posedge clk);
    #1;
    func_req   = $urandom_range(3) == 0;
    func_we    = $urandom();
    func_addr  = $urandom();
    func_wdata = random_word();
    func_wmask = random_word();
    op_valid_is = 1'b0;
    op_sel_is   = '0;
  endtask

  task automatic issue(logic read, logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] mask,
                       logic [INSTANCES-1:0] select);
    op_valid_is = 1'b1;
    op_read_is  = read;
    op_sel_is   = select;
    addr_is     = addr;
    wdata_is    = random_word();
    wmask_is    = mask;
  endtask

  task automatic test_session(int ops);
    // grant edge, then ops from the next edge
    next_cycle();
    test_mode = 1'b1;
    next_cycle();
    for (int word = 0; word < WORDS; word++) begin
      issue(1'b0, word, {DATA_W{1'b1}}, {INSTANCES{1'b1}});
      next_cycle();
    end
    for (int op = 0; op < ops; op++) begin
      if ($urandom_range(7) != 0) begin
        issue($urandom(), $urandom_range(WORDS - 1), random_word(), $urandom());
      end
      next_cycle();
    end

    // drain, then release
    repeat (8) next_cycle();
    test_mode = 1'b0;
    repeat (3) next_cycle();
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (2) next_cycle();
    rst_n = 1'b1;
    repeat (20) next_cycle();
    for (int session = 0; session < 6; session++) begin
      test_session(300);
      repeat ($urandom_range(30, 2)) next_cycle();
    end

    // reset in test mode returns every collar to bypass at once
    test_mode = 1'b1;
    repeat (5) next_cycle();
    #2 rst_n = 1'b0;
    #1;
    for (int check = 0; check < 1; check++) begin
      checks++;
      if (g_collar[0].mem_req !== func_req || g_collar[5].mem_addr !== func_addr) begin
        errors++;
        $error("reset did not return the collars to bypass");
      end
    end
    test_mode = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    repeat (5) next_cycle();

    $display("collar: %0d checks, %0d captures, %0d blocked pulses", checks, captures, blocks);
    if (errors == 0 && captures > 1000 && blocks > 100) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
