// ============================================================================
// tb_regs.sv : register file and APB access unit test
// ============================================================================

module tb_regs;

  // four ports in four groups, so PORT_EN has bits above the port count
  parameter integer CLUSTER = 7;

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  localparam integer NUM_PORTS = AST_NUM_PORTS;
  localparam logic [7:0] EXIST = 8'((1 << NUM_PORTS) - 1);

  // expected values, typed from the register map
  localparam logic [31:0] ID_EXPECT = {16'hA57B, 4'(CLUSTER), 4'(NUM_PORTS), 8'h01};
  localparam logic [31:0] ORDER_RESET[16] = '{
      32'h0000_0000,
      32'h0000_0004,
      32'h0000_0005,
      32'h0000_0024,
      32'h0000_0025,
      32'h0000_0002,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000,
      32'hC000_0000
  };

  // ==========================================================================
  // Clock, reset and pins
  // ==========================================================================
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic rst_sync_n;
  logic por_start = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic bus_valid;
  logic bus_write;
  logic bus_write_next;
  logic [11:2] bus_addr;
  logic [11:2] bus_addr_next;
  logic [31:0] bus_wdata;
  logic [3:0] bus_strb;
  logic [3:0] bus_strb_next;
  logic [31:0] bus_rdata;
  logic bus_err;

  logic cmd_start;
  logic cmd_abort;
  logic cmd_continue;
  logic [1:0] cmd_mode;
  logic cmd_transparent;
  logic [3:0] cmd_start_err;
  logic [511:0] cfg_order;
  logic [2:0] cfg_loop0_first;
  logic [3:0] cfg_loop0_count;
  logic [4:0] cfg_loop1_first;
  logic [4:0] cfg_loop1_count;
  logic [31:0] cfg_pause0;
  logic [31:0] cfg_pause1;
  logic [7:0] cfg_port_en;
  logic [31:0] cfg_grant_timeout;
  logic [71:0] cfg_mask;
  logic [15:0] cfg_seed;

  // sequencer and FIFO side, driven by the test
  logic st_busy = 1'b0;
  logic st_done = 1'b0;
  logic st_pass = 1'b0;
  logic st_stopped = 1'b0;
  logic st_wait_drain = 1'b0;
  logic st_aborted = 1'b0;
  logic st_fail_seen = 1'b0;
  logic st_timeout = 1'b0;
  logic [3:0] st_err = '0;
  logic [2:0] st_group = '0;
  logic [7:0] st_untested = '0;
  logic overflow = 1'b0;
  logic [4:0] fifo_count = '0;
  logic head_valid = 1'b0;
  logic [2:0] head_port = '0;
  logic [15:0] head_addr = '0;
  logic [71:0] head_bits = '0;
  logic [3:0] head_entry = '0;
  logic [2:0] head_index = '0;
  logic [3:0] head_loop0 = '0;
  logic [4:0] head_loop1 = '0;
  logic [39:0] head_num = '0;
  logic [42:0] skip_pos = '0;
  logic [42:0] resume_pos = '0;
  logic resume_valid = 1'b0;
  logic [7:0] blocked = '0;
  logic pop;

  // serial register side of the bus, driven by the test
  logic tdr_req = 1'b0;
  logic tdr_write = 1'b0;
  logic [11:2] tdr_addr = '0;
  logic [31:0] tdr_wdata = '0;
  logic tdr_grant;

  // counters, MISR and transparent engine, driven by the test
  logic [8*32-1:0] fail_total = '0;
  logic [8*32-1:0] fail_rows = '0;
  logic [72*16-1:0] io_count = '0;
  logic count_clear;
  logic [2:0] cfg_io_select;
  logic [71:0] misr_state = '0;
  logic [2:0] cfg_tr_port;
  logic [2:0] cfg_tr_size;
  logic [15:0] cfg_tr_base;
  logic tr_advance = 1'b0;
  logic [15:0] tr_window = '0;
  logic tr_mismatch = 1'b0;
  logic st_tr_abort_held = 1'b0;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  ast_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ast_access u_access (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .rst_done      (rst_sync_n),
      .bus_valid     (bus_valid),
      .bus_write     (bus_write),
      .bus_write_next(bus_write_next),
      .bus_addr      (bus_addr),
      .bus_addr_next (bus_addr_next),
      .bus_wdata     (bus_wdata),
      .bus_strb      (bus_strb),
      .bus_strb_next (bus_strb_next),
      .bus_rdata     (bus_rdata),
      .bus_err       (bus_err),
      .tdr_req       (tdr_req),
      .tdr_write_next(tdr_write),
      .tdr_addr_next (tdr_addr),
      .tdr_wdata_next(tdr_wdata),
      .tdr_grant     (tdr_grant)
  );

  ast_apb_regs #(
      .NUM_PORTS (NUM_PORTS),
      .CLUSTER   (CLUSTER),
      .PORT_WORDS(AST_PORT_WORDS),
      .PORT_CMUX (AST_PORT_CMUX),
      .PORT_GROUP(AST_PORT_GROUP)
  ) u_apb_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .bus_valid        (bus_valid),
      .bus_write        (bus_write),
      .bus_write_next   (bus_write_next),
      .bus_addr         (bus_addr),
      .bus_addr_next    (bus_addr_next),
      .bus_wdata        (bus_wdata),
      .bus_strb         (bus_strb),
      .bus_strb_next    (bus_strb_next),
      .bus_rdata        (bus_rdata),
      .bus_err          (bus_err),
      .por_start        (por_start),
      .cmd_start        (cmd_start),
      .cmd_abort        (cmd_abort),
      .cmd_continue     (cmd_continue),
      .cmd_mode         (cmd_mode),
      .cmd_transparent  (cmd_transparent),
      .cmd_start_err    (cmd_start_err),
      .cfg_order        (cfg_order),
      .cfg_loop0_first  (cfg_loop0_first),
      .cfg_loop0_count  (cfg_loop0_count),
      .cfg_loop1_first  (cfg_loop1_first),
      .cfg_loop1_count  (cfg_loop1_count),
      .cfg_pause0       (cfg_pause0),
      .cfg_pause1       (cfg_pause1),
      .cfg_port_en      (cfg_port_en),
      .cfg_grant_timeout(cfg_grant_timeout),
      .cfg_mask         (cfg_mask),
      .cfg_seed         (cfg_seed),
      .st_busy          (st_busy),
      .st_done          (st_done),
      .st_pass          (st_pass),
      .st_stopped       (st_stopped),
      .st_wait_drain    (st_wait_drain),
      .st_aborted       (st_aborted),
      .st_fail_seen     (st_fail_seen),
      .st_timeout       (st_timeout),
      .st_err           (st_err),
      .st_group         (st_group),
      .st_untested      (st_untested),
      .overflow         (overflow),
      .fifo_count       (fifo_count),
      .head_valid       (head_valid),
      .head_port        (head_port),
      .head_addr        (head_addr),
      .head_bits        (head_bits),
      .head_entry       (head_entry),
      .head_index       (head_index),
      .head_loop0       (head_loop0),
      .head_loop1       (head_loop1),
      .head_num         (head_num),
      .skip_pos         (skip_pos),
      .resume_pos       (resume_pos),
      .resume_valid     (resume_valid),
      .blocked          (blocked),
      .pop              (pop),
      .fail_total       (fail_total),
      .fail_rows        (fail_rows),
      .io_count         (io_count),
      .count_clear      (count_clear),
      .cfg_io_select    (cfg_io_select),
      .misr_state       (misr_state),
      .cfg_tr_port      (cfg_tr_port),
      .cfg_tr_size      (cfg_tr_size),
      .cfg_tr_base      (cfg_tr_base),
      .tr_advance       (tr_advance),
      .tr_window        (tr_window),
      .tr_mismatch      (tr_mismatch),
      .st_tr_abort_held (st_tr_abort_held)
  );

  ast_access_chk u_access_chk (
      .clk      (clk),
      .rst_done (rst_sync_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .bus_valid(bus_valid),
      .tdr_grant(tdr_grant)
  );

  // ==========================================================================
  // Checking
  // ==========================================================================
  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $error("%s: got %h, expected %h", what, got, expected);
    end
  endtask

  // Inputs change one step after a rising edge and outputs are sampled at the
  // falling edge, so every sample shows what the next rising edge acts on.
  int cycle = 0;
  int start_count = 0;
  int abort_count = 0;
  int continue_count = 0;
  int pop_count = 0;
  int clear_count = 0;
  int last_clear_cycle = -1;
  int last_start_cycle = -1;
  int last_abort_cycle = -1;
  logic [1:0] last_start_mode;
  logic last_start_transparent;
  logic [3:0] last_start_err;

  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    if (rst_sync_n) begin
      if (cmd_start) begin
        start_count++;
        last_start_cycle = cycle;
        last_start_mode = cmd_mode;
        last_start_transparent = cmd_transparent;
        last_start_err = cmd_start_err;
      end
      if (cmd_abort) begin
        abort_count++;
        last_abort_cycle = cycle;
      end
      if (cmd_continue) continue_count++;
      if (pop) pop_count++;
      if (count_clear) begin
        clear_count++;
        last_clear_cycle = cycle;
      end
    end
  end

  // ==========================================================================
  // APB requester
  // ==========================================================================
  logic [31:0] read_data;
  logic slave_error;
  int access_cycle;

  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
    end
    access_cycle = cycle;
    read_data = prdata;
    slave_error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Two writes with no idle cycle between them, so the second access phase
  // is two edges after the first.
  int first_cycle;
  logic first_error;

  task automatic apb_write_pair(input logic [11:0] addr, input logic [31:0] data,
                                input logic [11:0] next_addr, input logic [31:0] next_data,
                                input logic [3:0] strb = 4'hF);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    check("first of a pair without wait", pready, 1'b1);
    first_cycle = cycle;
    first_error = pslverr;
    @(posedge clk);
    #1;
    penable = 1'b0;
    paddr   = next_addr;
    pwdata  = next_data;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    check("second of a pair without wait", pready, 1'b1);
    access_cycle = cycle;
    slave_error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    apb_transfer(1'b1, addr, data, strb);
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb_transfer(1'b0, addr, 32'h0, 4'h0);
  endtask

  task automatic expect_read(input string name, input logic [11:0] addr, input logic [31:0] value);
    apb_read(addr);
    check({name, " read"}, read_data, value);
    check({name, " read pslverr"}, slave_error, 1'b0);
  endtask

  task automatic expect_write(input string name, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic error);
    apb_write(addr, data, strb);
    check({name, " write pslverr"}, slave_error, error);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Register table
  // ==========================================================================
  typedef enum {
    RW,
    RO,
    W1C,
    W1
  } access_t;
  typedef struct {
    string name;
    logic [11:0] addr;
    access_t access;
    logic [31:0] reset;
    logic [31:0] bits;
    logic config_reg;
  } reg_t;

  reg_t regs[$];

  function automatic void add(string name, logic [11:0] addr, access_t access, logic [31:0] reset,
                              logic [31:0] bits, logic config_reg);
    reg_t entry;
    entry.name = name;
    entry.addr = addr;
    entry.access = access;
    entry.reset = reset;
    entry.bits = bits;
    entry.config_reg = config_reg;
    regs.push_back(entry);
  endfunction

  initial begin
    add("ID", 12'h000, RO, ID_EXPECT, '0, 0);
    add("CTRL", 12'h004, RW, 32'h0, 32'h70, 0);
    add("STATUS", 12'h008, RO, 32'h0, '0, 0);
    add("PORT_EN", 12'h010, RW, {24'h0, EXIST}, {24'h0, EXIST}, 1);
    add("UNTESTED", 12'h014, RO, 32'h0, '0, 0);
    add("BLOCKED", 12'h018, W1C, 32'h0, '0, 0);
    add("GRANT_TIMEOUT", 12'h01C, RW, 32'h400, '1, 1);
    add("PAUSE0", 12'h020, RW, 32'h1, '1, 1);
    add("PAUSE1", 12'h024, RW, 32'h1, '1, 1);
    add("LOOP0", 12'h028, RW, 32'h100, 32'h0F07, 1);
    add("LOOP1", 12'h02C, RW, 32'h100, 32'h1F1F, 1);
    add("MASK0", 12'h030, RW, 32'h0, '1, 1);
    add("MASK1", 12'h034, RW, 32'h0, '1, 1);
    add("MASK2", 12'h038, RW, 32'h0, 32'hFF, 1);
    add("SEED", 12'h03C, RW, 32'h1, 32'hFFFF, 1);
    for (int n = 0; n < 16; n++)
    add($sformatf("ORDER%0d", n), 12'h040 + 12'(4 * n), RW, ORDER_RESET[n], 32'h0000_777F, 1);
    add("SKIP_LO", 12'h080, RO, 32'h0, '0, 0);
    add("SKIP_HI", 12'h084, RO, 32'h0, '0, 0);
    add("RESUME_LO", 12'h088, RO, 32'h0, '0, 0);
    add("RESUME_HI", 12'h08C, RO, 32'h0, '0, 0);
    add("FAIL_INFO", 12'h090, RO, 32'h0, '0, 0);
    add("FAIL_ADDR", 12'h094, RO, 32'h0, '0, 0);
    add("FAIL_BITS0", 12'h098, RO, 32'h0, '0, 0);
    add("FAIL_BITS1", 12'h09C, RO, 32'h0, '0, 0);
    add("FAIL_BITS2", 12'h0A0, RO, 32'h0, '0, 0);
    add("FAIL_POS_LO", 12'h0A4, RO, 32'h0, '0, 0);
    add("FAIL_POS_HI", 12'h0A8, RO, 32'h0, '0, 0);
    add("FAIL_POP", 12'h0AC, W1, 32'h0, '0, 0);
    for (int n = 0; n < 8; n++)
    add($sformatf("FAIL_TOTAL%0d", n), 12'h100 + 12'(4 * n), RO, 32'h0, '0, 0);
    for (int n = 0; n < 8; n++)
    add($sformatf("FAIL_ROWS%0d", n), 12'h120 + 12'(4 * n), RO, 32'h0, '0, 0);
    add("IO_SELECT", 12'h140, RW, 32'h0, 32'h7, 1);
    add("COUNT_CLEAR", 12'h144, W1, 32'h0, '0, 0);
    add("MISR0", 12'h150, RO, 32'h0, '0, 0);
    add("MISR1", 12'h154, RO, 32'h0, '0, 0);
    add("MISR2", 12'h158, RO, 32'h0, '0, 0);
    add("TR_CTRL", 12'h180, RW, 32'h0, 32'h77, 1);
    // the base bits below S (16 words at the reset TR_CTRL) read 0
    add("TR_BASE", 12'h184, RW, 32'h0, 32'hFFF0, 1);
    add("TR_WINDOW", 12'h188, RO, 32'h0, '0, 0);
    add("TR_STATUS", 12'h18C, RO, 32'h0, '0, 0);
    for (int n = 0; n < 72; n++)
    add($sformatf("IO_COUNT%0d", n), 12'h200 + 12'(4 * n), RO, 32'h0, '0, 0);
  end

  // gaps in the map, next to the edges of mapped ranges
  logic [11:0] unmapped[$] = '{
      12'h00C,
      12'h0B0,
      12'h0FC,
      12'h148,
      12'h14C,
      12'h15C,
      12'h17C,
      12'h190,
      12'h1FC,
      12'h320,
      12'h3FC,
      12'h800,
      12'hFFC
  };

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset();
    int reset_cycle;
    // a transfer and por_start both wait through reset
    por_start = 1'b1;
    #1;
    psel   = 1'b1;
    paddr  = 12'h000;
    pwrite = 1'b0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      #1;
      check("pready in reset", pready, 1'b0);
      check("bus access in reset", bus_valid, 1'b0);
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    // the clk domain leaves reset at the second rising edge after rst_n rises
    @(negedge clk);
    #1;
    check("pready at release", pready, 1'b0);
    @(negedge clk);
    #1;
    check("pready one edge after release", pready, 1'b0);
    @(negedge clk);
    #1;
    check("pready two edges after release", pready, 1'b1);
    check("transfer waiting through reset completes", prdata, ID_EXPECT);
    check("start count at the first edge out of reset", start_count, 1);
    check("start cycle", last_start_cycle, reset_cycle + 2);
    check("power-on start mode", last_start_mode, 2'd0);
    check("power-on start error", last_start_err, 4'd0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    idle(3);
    check("por_start held high starts once", start_count, 1);
    por_start = 1'b0;
    idle(2);
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) expect_read({regs[i].name, " reset"}, regs[i].addr, regs[i].reset);
    // byte offset bits are ignored
    expect_read("PORT_EN at byte offset 3", 12'h013, {24'h0, EXIST});
    for (int n = 0; n < 16; n++)
      check($sformatf("cfg_order entry %0d reset", n), cfg_order[n*32+:32], ORDER_RESET[n]);
    check("cfg_port_en reset", cfg_port_en, EXIST);
    check("cfg_grant_timeout reset", cfg_grant_timeout, 32'd1024);
    check("cfg_loop0 reset", {cfg_loop0_count, cfg_loop0_first}, {4'd1, 3'd0});
    check("cfg_loop1 reset", {cfg_loop1_count, cfg_loop1_first}, {5'd1, 5'd0});
    check("cfg_seed reset", cfg_seed, 16'h0001);
    check("cfg_mask reset", cfg_mask, 72'h0);
    check("cfg_io_select reset", cfg_io_select, 3'd0);
    check("cfg_tr_port reset", cfg_tr_port, 3'd0);
    check("cfg_tr_size reset", cfg_tr_size, 3'd0);
    check("cfg_tr_base reset", cfg_tr_base, 16'd0);
    check("no clear out of reset", clear_count, 0);
  endtask

  task automatic test_access_types();
    logic [31:0] pattern;
    foreach (regs[i]) begin
      case (regs[i].access)
        RW: begin
          if (regs[i].name == "CTRL") continue;
          pattern = (regs[i].addr >= 12'h040 && regs[i].addr < 12'h080) ? 32'h3FFF_FFFF : '1;
          expect_write({regs[i].name, " ones"}, regs[i].addr, pattern, 4'hF, 1'b0);
          expect_read({regs[i].name, " ones"}, regs[i].addr, pattern & regs[i].bits);
          expect_write({regs[i].name, " zeros"}, regs[i].addr, 32'h0, 4'hF, 1'b0);
          expect_read({regs[i].name, " zeros"}, regs[i].addr, 32'h0);
          expect_write({regs[i].name, " restore"}, regs[i].addr, regs[i].reset, 4'hF, 1'b0);
          expect_read({regs[i].name, " restore"}, regs[i].addr, regs[i].reset);
        end
        RO: begin
          expect_write({regs[i].name, " read-only"}, regs[i].addr, '1, 4'hF, 1'b1);
          expect_read({regs[i].name, " unchanged"}, regs[i].addr, regs[i].reset);
        end
        default: begin
          expect_write({regs[i].name, " zero write"}, regs[i].addr, 32'h0, 4'hF, 1'b0);
          expect_read({regs[i].name, " reads 0"}, regs[i].addr, 32'h0);
        end
      endcase
    end
    check("no stray start", start_count, 1);

    // order entry fields follow the kind
    expect_write("ORDER7 loop", 12'h05C, 32'h7FFF_FFFF, 4'hF, 1'b0);
    expect_read("ORDER7 loop fields", 12'h05C, 32'h4000_00F1);
    expect_write("ORDER7 pause", 12'h05C, 32'hBFFF_FFFF, 4'hF, 1'b0);
    expect_read("ORDER7 pause fields", 12'h05C, 32'h8000_0001);
    expect_write("ORDER7 end", 12'h05C, 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read("ORDER7 end fields", 12'h05C, 32'hC000_0000);

    // CTRL mode and transparent fields
    expect_write("CTRL mode", 12'h004, 32'h0000_0050, 4'hF, 1'b0);
    expect_read("CTRL mode", 12'h004, 32'h0000_0050);
    expect_write("CTRL clear", 12'h004, 32'h0, 4'hF, 1'b0);
    expect_read("CTRL clear", 12'h004, 32'h0);

    foreach (unmapped[i]) begin
      apb_read(unmapped[i]);
      check($sformatf("unmapped %h read data", unmapped[i]), read_data, 32'h0);
      check($sformatf("unmapped %h read pslverr", unmapped[i]), slave_error, 1'b1);
      expect_write($sformatf("unmapped %h", unmapped[i]), unmapped[i], '1, 4'hF, 1'b1);
    end
    check("no start from error writes", start_count, 1);
  endtask

  task automatic test_strobes();
    expect_write("GRANT_TIMEOUT all lanes", 12'h01C, 32'hAABB_CCDD, 4'hF, 1'b0);
    expect_write("GRANT_TIMEOUT lane 0", 12'h01C, 32'h1122_3344, 4'b0001, 1'b0);
    expect_read("GRANT_TIMEOUT lane 0", 12'h01C, 32'hAABB_CC44);
    expect_write("GRANT_TIMEOUT lane 1", 12'h01C, 32'h1122_3344, 4'b0010, 1'b0);
    expect_read("GRANT_TIMEOUT lane 1", 12'h01C, 32'hAABB_3344);
    expect_write("GRANT_TIMEOUT lane 2", 12'h01C, 32'h1122_3344, 4'b0100, 1'b0);
    expect_read("GRANT_TIMEOUT lane 2", 12'h01C, 32'hAA22_3344);
    expect_write("GRANT_TIMEOUT lane 3", 12'h01C, 32'h5566_7788, 4'b1000, 1'b0);
    expect_read("GRANT_TIMEOUT lane 3", 12'h01C, 32'h5522_3344);
    expect_write("GRANT_TIMEOUT no lane", 12'h01C, 32'h0, 4'b0000, 1'b0);
    expect_read("GRANT_TIMEOUT no lane", 12'h01C, 32'h5522_3344);
    check("cfg_grant_timeout", cfg_grant_timeout, 32'h5522_3344);
    expect_write("GRANT_TIMEOUT restore", 12'h01C, 32'h400, 4'hF, 1'b0);

    // a lane holding no implemented bit has no effect
    expect_write("SEED lane 2", 12'h03C, 32'hFFFF_FFFF, 4'b0100, 1'b0);
    expect_read("SEED lane 2", 12'h03C, 32'h1);
    expect_write("SEED lane 1", 12'h03C, 32'h0000_AB00, 4'b0010, 1'b0);
    expect_read("SEED lane 1", 12'h03C, 32'hAB01);
    check("cfg_seed", cfg_seed, 16'hAB01);
    expect_write("SEED restore", 12'h03C, 32'h1, 4'hF, 1'b0);
    expect_write("MASK2 lane 1", 12'h038, 32'h0000_FF00, 4'b0010, 1'b0);
    expect_read("MASK2 lane 1", 12'h038, 32'h0);
    expect_write("MASK0", 12'h030, 32'h1234_5678, 4'hF, 1'b0);
    expect_write("MASK1", 12'h034, 32'h9ABC_DEF0, 4'hF, 1'b0);
    expect_write("MASK2", 12'h038, 32'h0000_00A5, 4'hF, 1'b0);
    check("cfg_mask", cfg_mask, 72'hA5_9ABC_DEF0_1234_5678);
    expect_write("MASK0 restore", 12'h030, 32'h0, 4'hF, 1'b0);
    expect_write("MASK1 restore", 12'h034, 32'h0, 4'hF, 1'b0);
    expect_write("MASK2 restore", 12'h038, 32'h0, 4'hF, 1'b0);

    // LOOP fields
    expect_write("LOOP0 lanes", 12'h028, 32'h0000_0905, 4'b0011, 1'b0);
    check("cfg_loop0", {cfg_loop0_count, cfg_loop0_first}, {4'd9, 3'd5});
    expect_write("LOOP1 lanes", 12'h02C, 32'h0000_1013, 4'b0011, 1'b0);
    check("cfg_loop1", {cfg_loop1_count, cfg_loop1_first}, {5'd16, 5'd19});
    expect_write("LOOP0 restore", 12'h028, 32'h100, 4'hF, 1'b0);
    expect_write("LOOP1 restore", 12'h02C, 32'h100, 4'hF, 1'b0);

    // changing only the kind byte of an entry drops the old kind's fields
    expect_write("ORDER9 element", 12'h064, 32'h0000_7765, 4'hF, 1'b0);
    expect_write("ORDER9 kind byte", 12'h064, 32'h4000_0000, 4'b1000, 1'b0);
    expect_read("ORDER9 loop", 12'h064, 32'h4000_0061);
    check("cfg_order entry 9", cfg_order[9*32+:32], 32'h4000_0061);
    expect_write("ORDER9 restore", 12'h064, 32'hC000_0000, 4'hF, 1'b0);

    // CTRL bits live in lane 0
    expect_write("CTRL start without lane 0", 12'h004, 32'h0000_0071, 4'b1110, 1'b0);
    check("no start without lane 0", start_count, 1);
    expect_read("CTRL unchanged", 12'h004, 32'h0);
  endtask

  task automatic test_busy();
    st_busy = 1'b1;
    foreach (regs[i]) begin
      if (!regs[i].config_reg) continue;
      expect_write({regs[i].name, " busy"}, regs[i].addr, 32'h5A5A_5A5A, 4'hF, 1'b1);
      expect_read({regs[i].name, " busy unchanged"}, regs[i].addr, regs[i].reset);
    end
    check("cfg_port_en unchanged while busy", cfg_port_en, EXIST);

    // CTRL is never refused, and its MODE and TRANSPARENT are kept
    expect_write("CTRL busy", 12'h004, 32'h0000_0071, 4'hF, 1'b0);
    check("start while busy reaches the sequencer", start_count, 2);
    check("start while busy mode", last_start_mode, 2'd0);
    check("start while busy transparent", last_start_transparent, 1'b0);
    expect_read("CTRL fields kept while busy", 12'h004, 32'h0);
    expect_write("BLOCKED busy", 12'h018, 32'h0, 4'hF, 1'b0);
    expect_write("FAIL_POP busy", 12'h0AC, 32'h0, 4'hF, 1'b0);
    st_busy = 1'b0;
    idle(1);
  endtask

  task automatic start_with(input string name, input logic [31:0] ctrl, input logic [3:0] error);
    int starts_before;
    starts_before = start_count;
    expect_write(name, 12'h004, ctrl, 4'hF, 1'b0);
    check({name, " one start"}, start_count, starts_before + 1);
    check({name, " start edge"}, last_start_cycle, access_cycle);
    check({name, " mode"}, last_start_mode, ctrl[5:4]);
    check({name, " transparent"}, last_start_transparent, ctrl[6]);
    check({name, " start error"}, last_start_err, error);
  endtask

  task automatic test_commands();
    int aborts;
    int continues;
    int starts;

    // MODE and TRANSPARENT written with START take effect for that start
    start_with("START normal", 32'h0000_0001, 4'd0);
    start_with("START stop-on-fail", 32'h0000_0011, 4'd0);
    start_with("START rerun-and-skip", 32'h0000_0021, 4'd0);
    start_with("START mode 3", 32'h0000_0031, 4'd7);
    start_with("START transparent", 32'h0000_0041, 4'd8);
    start_with("START transparent stop-on-fail", 32'h0000_0051, 4'd7);
    expect_read("CTRL after starts", 12'h004, 32'h0000_0050);
    start_with("START back to normal", 32'h0000_0001, 4'd0);

    // a configuration write is seen by a start in the next access
    expect_write("PORT_EN none", 12'h010, 32'h0, 4'hF, 1'b0);
    start_with("START no port", 32'h0000_0001, 4'd2);
    start_with("START no port mode 3", 32'h0000_0031, 4'd2);
    expect_write("PORT_EN restore", 12'h010, {24'h0, EXIST}, 4'hF, 1'b0);
    start_with("START ports restored", 32'h0000_0001, 4'd0);
    expect_write("ORDER2 index 21", 12'h048, 32'h0000_0015, 4'hF, 1'b0);
    start_with("START bad index", 32'h0000_0001, 4'd3);
    expect_write("ORDER2 restore", 12'h048, ORDER_RESET[2], 4'hF, 1'b0);
    expect_write("ORDER0 read element", 12'h040, 32'h0000_0004, 4'hF, 1'b0);
    start_with("START rerun without write element", 32'h0000_0021, 4'd7);
    start_with("START normal with read element", 32'h0000_0001, 4'd0);
    expect_write("ORDER0 restore", 12'h040, ORDER_RESET[0], 4'hF, 1'b0);
    start_with("START rerun restored", 32'h0000_0021, 4'd0);
    start_with("START normal again", 32'h0000_0001, 4'd0);

    // command bits written together
    aborts = abort_count;
    continues = continue_count;
    starts = start_count;
    expect_write("idle START ABORT CONTINUE", 12'h004, 32'h0000_0007, 4'hF, 1'b0);
    check("idle: start acts", start_count, starts + 1);
    check("idle: abort ignored", abort_count, aborts);
    check("idle: continue ignored", continue_count, continues);
    st_busy = 1'b1;
    expect_write("busy START ABORT CONTINUE", 12'h004, 32'h0000_0007, 4'hF, 1'b0);
    check("busy: start dropped", start_count, starts + 1);
    check("busy: abort acts", abort_count, aborts + 1);
    check("busy: continue dropped", continue_count, continues);
    expect_write("busy ABORT CONTINUE", 12'h004, 32'h0000_0006, 4'hF, 1'b0);
    check("busy: abort wins", abort_count, aborts + 2);
    check("busy: continue loses", continue_count, continues);
    expect_write("busy CONTINUE", 12'h004, 32'h0000_0004, 4'hF, 1'b0);
    check("busy: continue acts", continue_count, continues + 1);
    expect_write("busy ABORT", 12'h004, 32'h0000_0002, 4'hF, 1'b0);
    check("busy: abort", abort_count, aborts + 3);
    st_busy = 1'b0;
    idle(1);
    expect_write("idle ABORT", 12'h004, 32'h0000_0002, 4'hF, 1'b0);
    check("idle: abort has no effect", abort_count, aborts + 3);
  endtask

  task automatic test_por_start();
    int starts;
    expect_write("CTRL stop-on-fail", 12'h004, 32'h0000_0010, 4'hF, 1'b0);
    starts = start_count;
    @(posedge clk);
    #1;
    por_start = 1'b1;
    @(negedge clk);
    #1;
    check("por_start rising starts", start_count, starts + 1);
    check("por_start start mode", last_start_mode, 2'd1);
    idle(5);
    check("por_start held gives one start", start_count, starts + 1);
    por_start = 1'b0;
    idle(1);
    por_start = 1'b1;
    idle(2);
    check("por_start second rise", start_count, starts + 2);
    por_start = 1'b0;
    expect_write("CTRL normal", 12'h004, 32'h0, 4'hF, 1'b0);
  endtask

  // Every case starts from a complete check, and a write that takes effect at
  // edge w holds an idle start until edge w + 3.
  task automatic test_pending_start();
    int starts;
    int aborts;
    int continues;

    // START in the access right after a configuration write waits one edge
    idle(3);
    starts = start_count;
    apb_write_pair(12'h010, 32'h0, 12'h004, 32'h0000_0001);
    idle(2);
    check("pair: configuration write accepted", first_error, 1'b0);
    check("pair: START accepted", slave_error, 1'b0);
    check("pair: one start", start_count, starts + 1);
    check("pair: start one edge after the START access", last_start_cycle, access_cycle + 1);
    check("pair: start edge is w + 3", last_start_cycle, first_cycle + 3);
    check("pair: start checked against the new PORT_EN", last_start_err, AST_ERR_PORTS);
    expect_write("pair: PORT_EN restore", 12'h010, {24'h0, EXIST}, 4'hF, 1'b0);

    // MODE written with a START that waits is still the MODE of that start
    idle(3);
    starts = start_count;
    apb_write_pair(12'h020, 32'h7, 12'h004, 32'h0000_0021);
    idle(2);
    check("pair with MODE: one start", start_count, starts + 1);
    check("pair with MODE: start edge", last_start_cycle, access_cycle + 1);
    check("pair with MODE: mode", last_start_mode, 2'd2);
    check("pair with MODE: start error", last_start_err, 4'd0);
    expect_read("pair with MODE: CTRL", 12'h004, 32'h0000_0020);
    expect_write("pair with MODE: CTRL normal", 12'h004, 32'h0, 4'hF, 1'b0);
    expect_write("pair with MODE: PAUSE0 restore", 12'h020, 32'h1, 4'hF, 1'b0);

    // a por_start rise one edge after a write waits two edges, and a
    // configuration write in that window is refused
    idle(3);
    starts = start_count;
    fork
      apb_write_pair(12'h010, 32'h0, 12'h024, 32'h0000_0009);
      begin
        @(negedge clk);
        while (!(psel && penable)) @(negedge clk);
        @(posedge clk);
        #1;
        por_start = 1'b1;
      end
    join
    idle(2);
    check("por window: first write accepted", first_error, 1'b0);
    check("por window: write while pending refused", slave_error, 1'b1);
    check("por window: one start", start_count, starts + 1);
    check("por window: start edge is w + 3", last_start_cycle, first_cycle + 3);
    check("por window: start checked against the new PORT_EN", last_start_err, AST_ERR_PORTS);
    expect_read("por window: refused write had no effect", 12'h024, 32'h1);
    por_start = 1'b0;
    expect_write("por window: PORT_EN restore", 12'h010, {24'h0, EXIST}, 4'hF, 1'b0);

    // A CTRL write while pending sets MODE, its START joins, CONTINUE has no
    // effect and ABORT is held to the cycle after the start edge. The test
    // stands in for the sequencer and goes busy after an accepted start.
    idle(3);
    starts = start_count;
    aborts = abort_count;
    continues = continue_count;
    fork
      apb_write_pair(12'h028, 32'h0000_0200, 12'h004, 32'h0000_0027);
      begin
        @(negedge clk);
        while (!(psel && penable)) @(negedge clk);
        @(posedge clk);
        #1;
        por_start = 1'b1;
      end
      begin
        @(negedge clk);
        while (!cmd_start) @(negedge clk);
        @(posedge clk);
        #1;
        st_busy = 1'b1;
      end
    join
    idle(2);
    check("CTRL while pending: accepted", slave_error, 1'b0);
    check("CTRL while pending: one start", start_count, starts + 1);
    check("CTRL while pending: start edge is w + 3", last_start_cycle, first_cycle + 3);
    check("CTRL while pending: MODE taken", last_start_mode, 2'd2);
    check("CTRL while pending: start error", last_start_err, 4'd0);
    check("CTRL while pending: held abort acts once", abort_count, aborts + 1);
    check("CTRL while pending: held abort after the start edge", last_abort_cycle,
          last_start_cycle + 1);
    check("CTRL while pending: no continue", continue_count, continues);
    st_busy = 1'b0;
    expect_read("CTRL while pending: CTRL fields taken", 12'h004, 32'h0000_0020);
    por_start = 1'b0;

    // a held ABORT is dropped when the start is refused
    idle(3);
    starts = start_count;
    aborts = abort_count;
    fork
      apb_write_pair(12'h028, 32'h0000_0100, 12'h004, 32'h0000_0032);
      begin
        @(negedge clk);
        while (!(psel && penable)) @(negedge clk);
        @(posedge clk);
        #1;
        por_start = 1'b1;
      end
    join
    idle(3);
    check("refused while pending: one start", start_count, starts + 1);
    check("refused while pending: MODE 3 refused", last_start_err, AST_ERR_MODE);
    check("refused while pending: held abort dropped", abort_count, aborts);
    por_start = 1'b0;
    expect_write("refused while pending: CTRL normal", 12'h004, 32'h0, 4'hF, 1'b0);

    // por_start rising at the edge of a configuration write
    idle(3);
    starts = start_count;
    fork
      apb_write(12'h010, 32'h0, 4'hF);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        por_start = 1'b1;
      end
    join
    check("por at the write edge: write accepted", slave_error, 1'b0);
    idle(3);
    check("por at the write edge: one start", start_count, starts + 1);
    check("por at the write edge: start edge is w + 3", last_start_cycle, access_cycle + 3);
    check("por at the write edge: start error", last_start_err, AST_ERR_PORTS);
    por_start = 1'b0;
    expect_write("por at the write edge: PORT_EN restore", 12'h010, {24'h0, EXIST}, 4'hF, 1'b0);

    // a write with no strobe still restarts the check
    idle(3);
    starts = start_count;
    apb_write_pair(12'h03C, 32'h0, 12'h004, 32'h0000_0001, 4'h0);
    idle(2);
    check("no-strobe pair: start edge", last_start_cycle, access_cycle + 1);
    check("no-strobe pair: one start", start_count, starts + 1);
    expect_read("no-strobe pair: SEED unchanged", 12'h03C, 32'h1);

    // a START while busy is passed on at once, to be refused
    idle(3);
    starts = start_count;
    st_busy = 1'b1;
    apb_write_pair(12'h004, 32'h0, 12'h004, 32'h0000_0001);
    idle(2);
    check("busy pair: start at the access", last_start_cycle, access_cycle);
    check("busy pair: one start", start_count, starts + 1);
    st_busy = 1'b0;
    idle(1);
  endtask

  task automatic test_fifo_view();
    int pops;
    head_valid = 1'b1;
    head_port  = 3'd5;
    head_addr  = 16'hBEEF;
    head_bits  = 72'hC3_1234_5678_9ABC_DEF0;
    head_entry = 4'hA;
    head_index = 3'd4;
    head_loop0 = 4'h9;
    head_loop1 = 5'h15;
    head_num   = 40'hA5_8765_4321;
    fifo_count = 5'd16;
    expect_read("FAIL_INFO", 12'h090, 32'h8015_94A5);
    expect_read("FAIL_ADDR", 12'h094, 32'h0000_BEEF);
    expect_read("FAIL_BITS0", 12'h098, 32'h9ABC_DEF0);
    expect_read("FAIL_BITS1", 12'h09C, 32'h1234_5678);
    expect_read("FAIL_BITS2", 12'h0A0, 32'h0000_00C3);
    expect_read("FAIL_POS_LO", 12'h0A4, 32'h8765_4321);
    expect_read("FAIL_POS_HI", 12'h0A8, 32'h0000_00A5);
    expect_read("STATUS FIFO_COUNT", 12'h008, 32'h0010_0000);

    pops = pop_count;
    expect_write("FAIL_POP", 12'h0AC, 32'h1, 4'hF, 1'b0);
    check("FAIL_POP gives one pop", pop_count, pops + 1);
    expect_write("FAIL_POP bit 0 low", 12'h0AC, 32'hFFFF_FFFE, 4'hF, 1'b0);
    expect_write("FAIL_POP without lane 0", 12'h0AC, 32'h1, 4'b1110, 1'b0);
    check("no pop without bit 0", pop_count, pops + 1);
    expect_read("FAIL_POP reads 0", 12'h0AC, 32'h0);
    check("reads do not pop", pop_count, pops + 1);

    head_valid = 1'b0;
    fifo_count = 5'd0;
    expect_read("FAIL_INFO empty", 12'h090, 32'h0);
    expect_read("FAIL_ADDR empty", 12'h094, 32'h0);
    expect_read("FAIL_BITS0 empty", 12'h098, 32'h0);
    expect_read("FAIL_BITS2 empty", 12'h0A0, 32'h0);
    expect_read("FAIL_POS_LO empty", 12'h0A4, 32'h0);
    expect_read("FAIL_POS_HI empty", 12'h0A8, 32'h0);
    expect_write("FAIL_POP empty", 12'h0AC, 32'h1, 4'hF, 1'b0);
    check("no pop of an empty FIFO", pop_count, pops + 1);

    // positions are {op number, port}
    skip_pos = {40'h12_3456_789A, 3'd6};
    resume_pos = {40'hFE_DCBA_9876, 3'd3};
    resume_valid = 1'b1;
    expect_read("SKIP_LO", 12'h080, 32'h3456_789A);
    expect_read("SKIP_HI", 12'h084, 32'h0000_0612);
    expect_read("RESUME_LO", 12'h088, 32'hDCBA_9876);
    expect_read("RESUME_HI", 12'h08C, 32'h0001_03FE);
    resume_valid = 1'b0;
    expect_read("RESUME_HI not valid", 12'h08C, 32'h0000_03FE);
    skip_pos   = '0;
    resume_pos = '0;
  endtask

  task automatic test_status();
    st_busy = 1'b1;
    expect_read("STATUS BUSY", 12'h008, 32'h0000_0001);
    st_busy = 1'b0;
    st_done = 1'b1;
    expect_read("STATUS DONE", 12'h008, 32'h0000_0002);
    st_done = 1'b0;
    st_pass = 1'b1;
    expect_read("STATUS PASS", 12'h008, 32'h0000_0004);
    st_pass = 1'b0;
    st_stopped = 1'b1;
    expect_read("STATUS STOPPED", 12'h008, 32'h0000_0008);
    st_stopped = 1'b0;
    st_wait_drain = 1'b1;
    expect_read("STATUS WAIT_DRAIN", 12'h008, 32'h0000_0010);
    st_wait_drain = 1'b0;
    overflow = 1'b1;
    expect_read("STATUS OVERFLOW", 12'h008, 32'h0000_0020);
    overflow   = 1'b0;
    st_aborted = 1'b1;
    expect_read("STATUS ABORTED", 12'h008, 32'h0000_0040);
    st_aborted   = 1'b0;
    st_fail_seen = 1'b1;
    expect_read("STATUS FAIL_SEEN", 12'h008, 32'h0000_0080);
    st_fail_seen = 1'b0;
    st_err = 4'd8;
    expect_read("STATUS ERR", 12'h008, 32'h0000_0800);
    st_err   = 4'd0;
    st_group = 3'd5;
    expect_read("STATUS GROUP", 12'h008, 32'h0000_5000);
    st_group   = 3'd0;
    st_timeout = 1'b1;
    expect_read("STATUS TIMEOUT", 12'h008, 32'h0000_8000);
    st_timeout = 1'b0;
    fifo_count = 5'd13;
    expect_read("STATUS FIFO_COUNT", 12'h008, 32'h000D_0000);
    fifo_count  = 5'd0;

    st_untested = 8'hFF;
    expect_read("UNTESTED existing ports", 12'h014, {24'h0, EXIST});
    st_untested = 8'h00;
  endtask

  task automatic test_blocked();
    @(posedge clk);
    #1;
    blocked = 8'hFF;
    @(posedge clk);
    #1;
    blocked = 8'h00;
    expect_read("BLOCKED set", 12'h018, {24'h0, EXIST});
    expect_write("BLOCKED clear port 1", 12'h018, 32'h2, 4'hF, 1'b0);
    expect_read("BLOCKED port 1 cleared", 12'h018, {24'h0, EXIST & 8'hFD});
    expect_write("BLOCKED clear without lane 0", 12'h018, 32'hFF, 4'b1110, 1'b0);
    expect_read("BLOCKED kept", 12'h018, {24'h0, EXIST & 8'hFD});

    // a pulse at the clearing edge is kept
    fork
      apb_write(12'h018, 32'hFF, 4'hF);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        blocked = 8'h01;
        @(posedge clk);
        #1;
        blocked = 8'h00;
      end
    join
    expect_read("BLOCKED pulse at clear", 12'h018, 32'h1);
    expect_write("BLOCKED clear all", 12'h018, 32'hFF, 4'hF, 1'b0);
    expect_read("BLOCKED cleared", 12'h018, 32'h0);
  endtask

  // ==========================================================================
  // Counters, MISR and transparent registers
  // ==========================================================================
  task automatic test_counters();
    logic [31:0] total_value;
    logic [31:0] rows_value;
    logic [15:0] io_value;

    // every counter word shows its own slice of the inputs
    for (int n = 0; n < 8; n++) begin
      fail_total[n*32+:32] = 32'h1111_1111 * (n + 1) ^ 32'h8000_00A5;
      fail_rows[n*32+:32]  = ~(32'h0101_0101 * (n + 3));
    end
    for (int n = 0; n < 72; n++) io_count[n*16+:16] = 16'hA000 + 16'(n * 257);
    for (int n = 0; n < 8; n++) begin
      total_value = fail_total[n*32+:32];
      rows_value  = fail_rows[n*32+:32];
      expect_read($sformatf("FAIL_TOTAL%0d", n), 12'h100 + 12'(4 * n), total_value);
      expect_read($sformatf("FAIL_ROWS%0d", n), 12'h120 + 12'(4 * n), rows_value);
    end
    for (int n = 0; n < 72; n++) begin
      io_value = io_count[n*16+:16];
      expect_read($sformatf("IO_COUNT%0d", n), 12'h200 + 12'(4 * n), {16'h0, io_value});
    end
    expect_read("FAIL_ROWS5 at byte offset 2", 12'h136, fail_rows[5*32+:32]);
    expect_write("FAIL_TOTAL3 driven", 12'h10C, 32'h0, 4'hF, 1'b1);
    expect_write("IO_COUNT71 driven", 12'h31C, 32'h0, 4'hF, 1'b1);
    expect_read("FAIL_TOTAL3 after refused write", 12'h10C, fail_total[3*32+:32]);

    // IO_SELECT names the port of the per-bit counters
    expect_write("IO_SELECT port 5", 12'h140, 32'h0000_0005, 4'hF, 1'b0);
    check("cfg_io_select port 5", cfg_io_select, 3'd5);
    expect_write("IO_SELECT all bits", 12'h140, 32'hFFFF_FFFA, 4'hF, 1'b0);
    expect_read("IO_SELECT field", 12'h140, 32'h0000_0002);
    check("cfg_io_select port 2", cfg_io_select, 3'd2);
    expect_write("IO_SELECT without lane 0", 12'h140, 32'h0000_0007, 4'b1110, 1'b0);
    check("cfg_io_select kept", cfg_io_select, 3'd2);
    st_busy = 1'b1;
    expect_write("IO_SELECT busy", 12'h140, 32'h0000_0006, 4'hF, 1'b1);
    check("cfg_io_select kept while busy", cfg_io_select, 3'd2);
    st_busy = 1'b0;
    expect_write("IO_SELECT restore", 12'h140, 32'h0, 4'hF, 1'b0);

    fail_total = '0;
    fail_rows  = '0;
    io_count   = '0;
    expect_read("FAIL_TOTAL7 cleared input", 12'h11C, 32'h0);
  endtask

  task automatic test_count_clear();
    int clears;
    clears = clear_count;
    expect_write("COUNT_CLEAR", 12'h144, 32'h0000_0001, 4'hF, 1'b0);
    check("COUNT_CLEAR gives one clear", clear_count, clears + 1);
    check("COUNT_CLEAR acts at the write edge", last_clear_cycle, access_cycle);
    expect_write("COUNT_CLEAR bit 0 low", 12'h144, 32'hFFFF_FFFE, 4'hF, 1'b0);
    expect_write("COUNT_CLEAR without lane 0", 12'h144, 32'h0000_0001, 4'b1110, 1'b0);
    expect_read("COUNT_CLEAR reads 0", 12'h144, 32'h0);
    check("no clear without bit 0 or from a read", clear_count, clears + 1);

    // the clear is a command, never refused while busy
    st_busy = 1'b1;
    expect_write("COUNT_CLEAR busy", 12'h144, 32'h0000_0001, 4'hF, 1'b0);
    check("COUNT_CLEAR acts while busy", clear_count, clears + 2);
    st_busy = 1'b0;
    idle(1);
  endtask

  task automatic test_misr();
    misr_state = 72'hA5_1234_5678_9ABC_DEF0;
    expect_read("MISR0", 12'h150, 32'h9ABC_DEF0);
    expect_read("MISR1", 12'h154, 32'h1234_5678);
    expect_read("MISR2", 12'h158, 32'h0000_00A5);
    expect_write("MISR1 driven", 12'h154, 32'h0, 4'hF, 1'b1);
    misr_state = '1;
    expect_read("MISR2 ones", 12'h158, 32'h0000_00FF);
    misr_state = '0;
  endtask

  task automatic advance_slice();
    @(posedge clk);
    #1;
    tr_advance = 1'b1;
    @(posedge clk);
    #1;
    tr_advance = 1'b0;
  endtask

  task automatic test_transparent_regs();
    // port in bits 2:0 and size code in bits 6:4
    expect_write("TR_CTRL port 6 code 3", 12'h180, 32'hFFFF_FF36, 4'hF, 1'b0);
    expect_read("TR_CTRL port 6 code 3", 12'h180, 32'h0000_0036);
    check("cfg_tr_port", cfg_tr_port, 3'd6);
    check("cfg_tr_size", cfg_tr_size, 3'd3);

    // S is 128 words at code 3, so base bits 6:0 read 0
    expect_write("TR_BASE at S 128", 12'h184, 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read("TR_BASE at S 128", 12'h184, 32'h0000_FF80);
    check("cfg_tr_base at S 128", cfg_tr_base, 16'hFF80);
    expect_write("TR_BASE lane 0", 12'h184, 32'h0000_0000, 4'b0001, 1'b0);
    expect_read("TR_BASE lane 0", 12'h184, 32'h0000_FF00);

    // port 1 has 32 words: slices of 16 advance 0, 16, 0
    expect_write("TR_CTRL port 1 code 0", 12'h180, 32'h0000_0001, 4'hF, 1'b0);
    expect_write("TR_BASE inside slice 1", 12'h184, 32'h0000_001B, 4'hF, 1'b0);
    expect_read("TR_BASE inside slice 1", 12'h184, 32'h0000_0010);
    advance_slice();
    expect_read("TR_BASE wraps at WORDS", 12'h184, 32'h0000_0000);
    check("cfg_tr_base wraps", cfg_tr_base, 16'h0000);
    advance_slice();
    expect_read("TR_BASE next slice", 12'h184, 32'h0000_0010);
    check("cfg_tr_base next slice", cfg_tr_base, 16'h0010);

    // a slice as large as the port always returns to 0
    expect_write("TR_CTRL port 1 code 1", 12'h180, 32'h0000_0011, 4'hF, 1'b0);
    expect_read("TR_BASE at S 32", 12'h184, 32'h0000_0000);
    advance_slice();
    expect_read("TR_BASE one slice", 12'h184, 32'h0000_0000);

    // port 3 has 16 words
    expect_write("TR_CTRL port 3 code 0", 12'h180, 32'h0000_0003, 4'hF, 1'b0);
    expect_write("TR_BASE port 3", 12'h184, 32'h0, 4'hF, 1'b0);
    advance_slice();
    expect_read("TR_BASE port 3 one slice", 12'h184, 32'h0000_0000);

    // busy refusal keeps both registers
    expect_write("TR_BASE before busy", 12'h184, 32'h0000_0030, 4'hF, 1'b0);
    st_busy = 1'b1;
    expect_write("TR_CTRL busy", 12'h180, 32'h0000_0042, 4'hF, 1'b1);
    expect_write("TR_BASE busy", 12'h184, 32'h0000_0050, 4'hF, 1'b1);
    expect_read("TR_CTRL kept while busy", 12'h180, 32'h0000_0003);
    expect_read("TR_BASE kept while busy", 12'h184, 32'h0000_0030);
    st_busy = 1'b0;
    expect_write("TR_CTRL restore", 12'h180, 32'h0, 4'hF, 1'b0);
    expect_write("TR_BASE restore", 12'h184, 32'h0, 4'hF, 1'b0);

    // window and result of the last run
    tr_window = 16'hBEAD;
    expect_read("TR_WINDOW", 12'h188, 32'h0000_BEAD);
    tr_window   = '0;
    tr_mismatch = 1'b1;
    expect_read("TR_STATUS MISMATCH", 12'h18C, 32'h0000_0001);
    tr_mismatch = 1'b0;
    st_tr_abort_held = 1'b1;
    expect_read("TR_STATUS ABORT_HELD", 12'h18C, 32'h0000_0002);
    expect_write("TR_STATUS driven", 12'h18C, 32'h0, 4'hF, 1'b1);
    st_tr_abort_held = 1'b0;
    expect_write("TR_WINDOW driven", 12'h188, 32'h0, 4'hF, 1'b1);
  endtask

  // The transparent slice must end within the port. A single r0 element is
  // in transparent form.
  task automatic test_transparent_check();
    expect_write("ORDER0 r0", 12'h040, 32'h0000_0002, 4'hF, 1'b0);
    expect_write("ORDER1 END", 12'h044, 32'hC000_0000, 4'hF, 1'b0);
    expect_write("TR_CTRL port 1 code 0", 12'h180, 32'h0000_0001, 4'hF, 1'b0);
    expect_write("TR_BASE 16", 12'h184, 32'h0000_0010, 4'hF, 1'b0);
    start_with("START slice 16 to 32 of 32 words", 32'h0000_0041, 4'd0);
    expect_write("TR_BASE 32", 12'h184, 32'h0000_0020, 4'hF, 1'b0);
    start_with("START slice 32 to 48 of 32 words", 32'h0000_0041, AST_ERR_TRANSP);
    expect_write("TR_CTRL port 1 code 1", 12'h180, 32'h0000_0011, 4'hF, 1'b0);
    expect_write("TR_BASE 16 at S 32", 12'h184, 32'h0000_0010, 4'hF, 1'b0);
    start_with("START base bits below S ignored", 32'h0000_0041, 4'd0);
    expect_write("TR_CTRL port 3 code 1", 12'h180, 32'h0000_0013, 4'hF, 1'b0);
    start_with("START slice larger than the port", 32'h0000_0041, AST_ERR_TRANSP);
    expect_write("CTRL normal", 12'h004, 32'h0, 4'hF, 1'b0);
    expect_write("TR_CTRL restore", 12'h180, 32'h0, 4'hF, 1'b0);
    expect_write("TR_BASE restore", 12'h184, 32'h0, 4'hF, 1'b0);
    expect_write("ORDER0 restore", 12'h040, ORDER_RESET[0], 4'hF, 1'b0);
    expect_write("ORDER1 restore", 12'h044, ORDER_RESET[1], 4'hF, 1'b0);
  endtask

  // ==========================================================================
  // Serial register access
  // ==========================================================================
  logic [31:0] tdr_rdata;
  logic tdr_error;
  int tdr_cycle;

  // The command fields are given one cycle ahead of the request, as the
  // serial side holds them, and the request is held until the grant.
  task automatic tdr_access(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    #1;
    tdr_write = write;
    tdr_addr  = addr[11:2];
    tdr_wdata = data;
    @(posedge clk);
    #1;
    tdr_req = 1'b1;
    forever begin
      @(negedge clk);
      if (tdr_grant) break;
    end
    tdr_cycle = cycle;
    tdr_rdata = bus_rdata;
    tdr_error = bus_err;
    check("no pslverr for a serial access", pslverr, 1'b0);
    check("serial access uses all strobes", bus_strb, 4'hF);
    @(posedge clk);
    #1;
    tdr_req = 1'b0;
  endtask

  task automatic test_tdr();
    tdr_access(1'b0, 12'h000, 32'h0);
    check("serial ID read", tdr_rdata, ID_EXPECT);
    check("serial ID read error", tdr_error, 1'b0);
    tdr_access(1'b1, 12'h03C, 32'hFFFF_1234);
    check("serial SEED write error", tdr_error, 1'b0);
    check("serial SEED write", cfg_seed, 16'h1234);
    tdr_access(1'b0, 12'h03C, 32'h0);
    check("serial SEED read", tdr_rdata, 32'h0000_1234);
    tdr_access(1'b1, 12'h0B0, 32'h0);
    check("serial unmapped write error", tdr_error, 1'b1);
    tdr_access(1'b1, 12'h000, 32'h0);
    check("serial read-only write error", tdr_error, 1'b1);
    st_busy = 1'b1;
    tdr_access(1'b1, 12'h184, 32'h0000_0040);
    check("serial TR_BASE write while busy error", tdr_error, 1'b1);
    st_busy = 1'b0;

    // an APB access phase wins and the serial access follows in the next cycle
    fork
      apb_read(12'h03C);
      tdr_access(1'b1, 12'h03C, 32'h0000_0001);
    join
    check("APB read before the serial write", read_data, 32'h0000_1234);
    check("serial access one cycle after the APB access", tdr_cycle, access_cycle + 1);
    check("serial SEED restore", cfg_seed, 16'h0001);
    expect_read("SEED after serial write", 12'h03C, 32'h1);
  endtask

  task automatic test_reset_again();
    // a second reset restores configuration and order file
    expect_write("PAUSE1 before reset", 12'h024, 32'h77, 4'hF, 1'b0);
    expect_write("ORDER3 before reset", 12'h04C, 32'hC000_0000, 4'hF, 1'b0);
    expect_write("CTRL before reset", 12'h004, 32'h20, 4'hF, 1'b0);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    @(negedge clk);
    check("pready low at once", pready, 1'b0);
    idle(2);
    rst_n = 1'b1;
    idle(3);
    expect_read("PAUSE1 after reset", 12'h024, 32'h1);
    expect_read("ORDER3 after reset", 12'h04C, ORDER_RESET[3]);
    expect_read("CTRL after reset", 12'h004, 32'h0);
  endtask

  initial begin
    test_reset();
    test_reset_values();
    test_access_types();
    test_strobes();
    test_busy();
    test_commands();
    test_por_start();
    test_pending_start();
    test_fifo_view();
    test_status();
    test_blocked();
    test_counters();
    test_count_clear();
    test_misr();
    test_transparent_regs();
    test_transparent_check();
    test_tdr();
    test_reset_again();
    idle(2);
    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $error("time-out");
    $finish;
  end

endmodule
