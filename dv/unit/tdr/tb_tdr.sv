// ============================================================================
// tb_tdr.sv : serial register, clock crossing and reset unit test
// ============================================================================

module tb_tdr;

  // one time unit is one picosecond
  localparam int CLK_HALF = 5208;
  localparam int TDR_W = 44;

  // register bus responder layout (word addresses)
  localparam logic [9:0] START_WORD = 10'h001;
  localparam logic [9:0] POP_WORD = 10'h02B;
  localparam logic [9:0] APB_BASE = 10'h200;
  localparam logic [9:0] ERR_BASE = 10'h300;

  // result fields
  localparam int VALID_BIT = 32;
  localparam int NOT_READY_BIT = 33;
  localparam int OVERRUN_BIT = 34;
  localparam int CORE_RESET_BIT = 35;
  localparam int ERROR_BIT = 36;

  typedef struct packed {
    logic        write;
    logic [9:0]  addr;
    logic [31:0] data;
  } command_t;

  // ==========================================================================
  // Clocks, resets and pins
  // ==========================================================================
  logic clk = 1'b0;
  logic tck = 1'b0;
  int   tck_half = 15625;
  logic rst_n = 1'b0;
  logic trst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  initial begin
    #(1777);
    forever #(tck_half) tck = ~tck;
  end

  logic tdr_sel = 1'b0;
  logic tdr_capture = 1'b0;
  logic tdr_shift = 1'b0;
  logic tdr_update = 1'b0;
  logic tdi = 1'b0;
  wire tdo;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire rst_sync_n;
  wire bus_valid;
  wire bus_write;
  wire [11:2] bus_addr;
  wire [31:0] bus_wdata;
  wire [3:0] bus_strb;
  logic [31:0] bus_rdata;
  logic bus_err;

  wire req_toggle;
  wire cmd_write;
  wire [11:2] cmd_addr;
  wire [31:0] cmd_wdata;
  wire ack_toggle;
  wire [31:0] rsp_rdata;
  wire rsp_err;
  wire tdr_req;
  wire tdr_write;
  wire [11:2] tdr_addr;
  wire [31:0] tdr_wdata;
  wire tdr_write_next;
  wire [11:2] tdr_addr_next;
  wire [31:0] tdr_wdata_next;
  wire tdr_grant;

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
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .rst_done      (rst_sync_n),
      .bus_valid     (bus_valid),
      .bus_write     (bus_write),
      .bus_addr      (bus_addr),
      .bus_wdata     (bus_wdata),
      .bus_strb      (bus_strb),
      .bus_rdata     (bus_rdata),
      .bus_err       (bus_err),
      .tdr_req       (tdr_req),
      .tdr_write_next(tdr_write_next),
      .tdr_addr_next (tdr_addr_next),
      .tdr_wdata_next(tdr_wdata_next),
      .tdr_grant     (tdr_grant)
  );

  ast_tdr u_tdr (
      .tck        (tck),
      .trst_n     (trst_n),
      .core_rst_n (rst_sync_n),
      .tdr_sel    (tdr_sel),
      .tdr_capture(tdr_capture),
      .tdr_shift  (tdr_shift),
      .tdr_update (tdr_update),
      .tdi        (tdi),
      .tdo        (tdo),
      .req_toggle (req_toggle),
      .cmd_write  (cmd_write),
      .cmd_addr   (cmd_addr),
      .cmd_wdata  (cmd_wdata),
      .ack_toggle (ack_toggle),
      .rsp_rdata  (rsp_rdata),
      .rsp_err    (rsp_err)
  );

  ast_tdr_link u_link (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .req_toggle    (req_toggle),
      .cmd_write     (cmd_write),
      .cmd_addr      (cmd_addr),
      .cmd_wdata     (cmd_wdata),
      .ack_toggle    (ack_toggle),
      .rsp_rdata     (rsp_rdata),
      .rsp_err       (rsp_err),
      .tdr_req       (tdr_req),
      .tdr_write     (tdr_write),
      .tdr_addr      (tdr_addr),
      .tdr_wdata     (tdr_wdata),
      .tdr_write_next(tdr_write_next),
      .tdr_addr_next (tdr_addr_next),
      .tdr_wdata_next(tdr_wdata_next),
      .tdr_grant     (tdr_grant),
      .bus_rdata     (bus_rdata),
      .bus_err       (bus_err)
  );

  // ==========================================================================
  // Checking state
  // ==========================================================================
  int errors = 0;
  int checks = 0;

  task automatic check(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 30) $error("t=%0t %s: got %0h, expected %0h", $time, what, got, want);
    end
  endtask

  // ==========================================================================
  // Register bus responder
  // ==========================================================================
  // The responder is a plain word memory. Words at ERR_BASE and above answer
  // with an error and are not written. Writes to START_WORD and POP_WORD are
  // counted, standing in for commands with side effects.
  logic [31:0] mem[1024];
  int start_writes = 0;
  int pop_writes = 0;

  always @(*) begin
    bus_err   = bus_valid & (bus_addr >= ERR_BASE);
    bus_rdata = (bus_valid & ~bus_write & ~bus_err) ? mem[bus_addr] : 32'h0;
  end

  // commands expected on the bus from the TDR, in order
  command_t expect_queue[$];
  // commands that must never reach the bus
  command_t banned[$];
  int tdr_accesses = 0;
  event tdr_access_seen;

  int meets = 0;
  logic meet_pending = 1'b0;

  wire apb_access = psel & penable & pready;

  always @(posedge clk) begin
    command_t got;

    // arbitration, independent of the access unit
    if (apb_access) begin
      check("bus carries the APB access", {bus_valid, bus_write, bus_addr}, {
            1'b1, pwrite, paddr[11:2]});
      check("no TDR grant under an APB access", tdr_grant, 1'b0);
    end
    if (meet_pending) check("TDR access in the cycle after the APB access", tdr_grant, 1'b1);
    meet_pending <= apb_access & tdr_req;
    if (apb_access & tdr_req) meets++;
    if (tdr_req & ~apb_access & rst_sync_n)
      check("TDR granted when the bus is free", tdr_grant, 1'b1);

    if (bus_valid & bus_write & ~bus_err) begin
      mem[bus_addr] <= bus_wdata;
      if (bus_addr == START_WORD) start_writes++;
      if (bus_addr == POP_WORD) pop_writes++;
    end

    if (tdr_grant) begin
      tdr_accesses++;
      got = '{write: bus_write, addr: bus_addr, data: bus_write ? bus_wdata : 32'h0};
      check("TDR access strobes", bus_strb, 4'hF);
      foreach (banned[i]) begin
        if (banned[i] == got) begin
          errors++;
          $error("t=%0t dropped or cancelled command reached the bus: %p", $time, got);
        end
      end
      if (expect_queue.size() == 0) begin
        errors++;
        $error("t=%0t TDR access without a command: %p", $time, got);
      end else begin
        check("TDR command order and content", got, expect_queue.pop_front());
      end
      ->tdr_access_seen;
    end
  end

  // ==========================================================================
  // TAP-like driver
  // ==========================================================================
  logic reset_at_update = 1'b0;
  logic trst_at_update = 1'b0;
  // tck edges after Update-DR at which trst_n falls, 1 ps after the edge
  int trst_edges = 0;

  task automatic scan(input logic [TDR_W-1:0] din, output logic [TDR_W-1:0] dout);
    @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift   = 1'b1;
    for (int i = 0; i < TDR_W; i++) begin
      tdi = din[i];
      dout[i] = tdo;
      @(negedge tck);
    end
    tdr_shift  = 1'b0;
    tdr_update = 1'b1;
    @(posedge tck);
    if (reset_at_update) #1 rst_n = 1'b0;
    if (trst_at_update) begin
      fork
        begin
          repeat (trst_edges) @(posedge tck);
          #1 trst_n = 1'b0;
        end
      join_none
    end
    @(negedge tck);
    tdr_update = 1'b0;
    tdr_sel = 1'b0;
  endtask

  function automatic logic [TDR_W-1:0] command_bits(command_t cmd);
    return {1'b1, cmd.write, cmd.addr, cmd.data};
  endfunction

  // shadow of the responder for the TDR words, kept by the test
  logic [31:0] shadow[1024];
  logic [31:0] want_rdata;
  logic want_error;
  int tdr_commands = 0;

  function automatic command_t random_command();
    command_t cmd;
    cmd.write = $urandom_range(0, 1);
    cmd.addr = ($urandom_range(0, 9) == 0) ? ERR_BASE + 10'($urandom_range(0, 255)) :
        10'($urandom_range(64, 511));
    cmd.data = cmd.write ? $urandom() : 32'h0;
    return cmd;
  endfunction

  // predicts a command that will be performed
  function automatic void expect_command(command_t cmd);
    logic error = cmd.addr >= ERR_BASE;
    expect_queue.push_back(cmd);
    want_error = error;
    want_rdata = (cmd.write | error) ? 32'h0 : shadow[cmd.addr];
    if (cmd.write & ~error) shadow[cmd.addr] = cmd.data;
    tdr_commands++;
  endfunction

  task automatic issue(command_t cmd);
    logic [TDR_W-1:0] result;
    expect_command(cmd);
    scan(command_bits(cmd), result);
  endtask

  // polls until the register reports ready and checks the returned result
  // sticky bits seen by any poll of the last wait_result
  logic seen_overrun;
  logic seen_core_reset;

  task automatic poll_ready(output logic [TDR_W-1:0] result, output int polls);
    polls = 0;
    seen_overrun = 1'b0;
    seen_core_reset = 1'b0;
    do begin
      scan({TDR_W{1'b0}}, result);
      seen_overrun |= result[OVERRUN_BIT];
      seen_core_reset |= result[CORE_RESET_BIT];
      polls++;
    end while (result[NOT_READY_BIT] && polls < 400);
  endtask

  task automatic wait_result(string what, logic want_valid, output logic [TDR_W-1:0] result);
    int polls;
    poll_ready(result, polls);
    check({what, ": ready"}, result[NOT_READY_BIT], 1'b0);
    check({what, ": VALID"}, result[VALID_BIT], want_valid);
    if (result[VALID_BIT] !== want_valid) $display("  after %0d polls, result %h", polls, result);
    if (want_valid) begin
      check({what, ": RDATA"}, result[31:0], want_rdata);
      check({what, ": ERROR"}, result[ERROR_BIT], want_error);
    end
    check({what, ": bits 43:37"}, result[43:37], 7'h0);
  endtask

  task automatic expect_clean_capture(string what);
    logic [TDR_W-1:0] result;
    scan({TDR_W{1'b0}}, result);
    check({what, ": OVERRUN cleared"}, result[OVERRUN_BIT], 1'b0);
    check({what, ": CORE_RESET cleared"}, result[CORE_RESET_BIT], 1'b0);
    check({what, ": ready"}, result[NOT_READY_BIT], 1'b0);
  endtask

  task automatic command_and_check(string what, command_t cmd);
    logic [TDR_W-1:0] result;
    issue(cmd);
    wait_result(what, 1'b1, result);
    check({what, ": no OVERRUN"}, seen_overrun, 1'b0);
    check({what, ": no CORE_RESET"}, seen_core_reset, 1'b0);
  endtask

  // ==========================================================================
  // APB driver and background traffic
  // ==========================================================================
  logic [31:0] apb_shadow[256];
  logic apb_background = 1'b0;
  int apb_transfers = 0;
  semaphore apb_lock = new(1);

  task automatic apb_setup(logic write, logic [9:0] word, logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = {word, 2'b00};
    pwdata = data;
    pstrb = 4'hF;
  endtask

  task automatic apb_finish(output logic [31:0] rdata, output logic err);
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_transfers++;
  endtask

  task automatic apb_xfer(logic write, logic [9:0] word, logic [31:0] data,
                          output logic [31:0] rdata, output logic err);
    apb_lock.get();
    @(negedge clk);
    apb_setup(write, word, data);
    apb_finish(rdata, err);
    apb_lock.put();
  endtask

  task automatic apb_random();
    logic [31:0] rdata;
    logic err;
    logic [7:0] index = 8'($urandom_range(0, 255));
    logic write = $urandom_range(0, 1);
    logic [31:0] data = $urandom();
    apb_xfer(write, APB_BASE + 10'(index), data, rdata, err);
    check("APB error", err, 1'b0);
    if (write) apb_shadow[index] = data;
    else check("APB read data", rdata, apb_shadow[index]);
  endtask

  initial begin
    forever begin
      wait (apb_background);
      apb_random();
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
  end

  // An APB access phase is placed on the cycle in which the TDR request
  // rises: setup while the request toggle is taken, access one cycle later.
  task automatic meet_once(command_t cmd);
    logic [31:0] rdata;
    logic err;
    logic [TDR_W-1:0] result;
    logic [7:0] index = 8'($urandom_range(0, 255));
    logic [31:0] data = $urandom();
    int count_before = meets;
    apb_lock.get();
    fork
      issue(cmd);
      begin
        @(negedge clk);
        while (!u_link.take) @(negedge clk);
        apb_setup(1'b1, APB_BASE + 10'(index), data);
        apb_finish(rdata, err);
        apb_shadow[index] = data;
      end
    join
    apb_lock.put();
    check("APB and TDR met in one cycle", meets, count_before + 1);
    wait_result("meet", 1'b1, result);
    apb_xfer(1'b0, APB_BASE + 10'(index), 32'h0, rdata, err);
    check("APB write of the meeting cycle", rdata, data);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic traffic(string name, int half, int count);
    logic [TDR_W-1:0] result;
    tck_half = half;
    repeat (4) @(negedge tck);
    apb_background = 1'b1;
    for (int n = 0; n < count; n++) command_and_check(name, random_command());
    apb_background = 1'b0;
    for (int n = 0; n < 3; n++) meet_once(random_command());
    meet_once('{write: 1'b0, addr: 10'h005, data: 32'h0});
  endtask

  task automatic release_rst();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // rst_n right after Update-DR, before the clk side can take the request
  task automatic reset_before_take();
    logic [TDR_W-1:0] result;
    command_t cmd = '{write: 1'b1, addr: 10'h033, data: 32'hDEAD_0001};
    reset_at_update = 1'b1;
    scan(command_bits(cmd), result);
    reset_at_update = 1'b0;
    banned.push_back(cmd);
    release_rst();
    wait_result("reset before take", 1'b0, result);
    check("reset before take: CORE_RESET", seen_core_reset, 1'b1);
    check("reset before take: OVERRUN", seen_overrun, 1'b0);
    expect_clean_capture("reset before take");
  endtask

  // rst_n in the clk cycle after the access of a side-effect write
  task automatic reset_after_access(logic [9:0] word, ref int counter);
    logic [TDR_W-1:0] result;
    int count_before = counter;
    command_t cmd = '{write: 1'b1, addr: word, data: $urandom()};
    fork
      issue(cmd);
      begin
        @(tdr_access_seen);
        #1 rst_n = 1'b0;
      end
    join
    banned.push_back(cmd);
    release_rst();
    wait_result("reset after access", 1'b0, result);
    check("reset after access: CORE_RESET", seen_core_reset, 1'b1);
    expect_clean_capture("reset after access");
    for (int n = 0; n < 4; n++) command_and_check("after reset", random_command());
    check("side effect happened exactly once", counter, count_before + 1);
  endtask

  // rst_n after the tck side has seen the result, then traffic
  task automatic reset_after_result(logic [9:0] word, ref int counter);
    logic [TDR_W-1:0] result;
    int count_before = counter;
    command_t cmd = '{write: 1'b1, addr: word, data: $urandom()};
    command_and_check("side effect write", cmd);
    banned.push_back(cmd);
    #1 rst_n = 1'b0;
    release_rst();
    wait_result("reset after result", 1'b1, result);
    check("reset after result: CORE_RESET", seen_core_reset, 1'b1);
    expect_clean_capture("reset after result");
    for (int n = 0; n < 4; n++) command_and_check("after reset", random_command());
    check("side effect not replayed", counter, count_before + 1);
  endtask

  // rst_n held low: commands are refused with OVERRUN
  task automatic overrun_in_reset();
    logic [TDR_W-1:0] result;
    command_t cmd = '{write: 1'b1, addr: 10'h044, data: 32'hDEAD_0002};
    rst_n = 1'b0;
    repeat (4) @(negedge tck);
    scan(command_bits(cmd), result);
    banned.push_back(cmd);
    scan({TDR_W{1'b0}}, result);
    check("in reset: NOT_READY", result[NOT_READY_BIT], 1'b1);
    check("in reset: OVERRUN", result[OVERRUN_BIT], 1'b1);
    check("in reset: CORE_RESET", result[CORE_RESET_BIT], 1'b1);
    scan({TDR_W{1'b0}}, result);
    check("in reset: OVERRUN cleared by its capture", result[OVERRUN_BIT], 1'b0);
    release_rst();
    wait_result("after reset", 1'b1, result);
    expect_clean_capture("after reset");
  endtask

  // a second command while the first is pending, with a very fast tck
  task automatic overrun_pending();
    logic [TDR_W-1:0] result;
    command_t first = '{write: 1'b1, addr: 10'h055, data: 32'h0000_5555};
    command_t second = '{write: 1'b1, addr: 10'h056, data: 32'hDEAD_0003};
    int shown = 0;
    tck_half = 130;
    repeat (4) @(negedge tck);
    issue(first);
    scan(command_bits(second), result);
    banned.push_back(second);
    do begin
      scan({TDR_W{1'b0}}, result);
      if (result[OVERRUN_BIT]) shown++;
    end while (result[NOT_READY_BIT]);
    scan({TDR_W{1'b0}}, result);
    if (result[OVERRUN_BIT]) shown++;
    check("overrun shown by exactly one capture", shown, 1);
    check("first command completed", result[VALID_BIT], 1'b1);
    check("first command performed", mem[10'h055], 32'h0000_5555);
  endtask

  // trst_n in the middle of a shift
  task automatic trst_mid_shift();
    logic [TDR_W-1:0] result;
    command_t cmd = '{write: 1'b1, addr: 10'h066, data: 32'hDEAD_0004};
    int count_before = tdr_accesses;
    banned.push_back(cmd);
    @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift   = 1'b1;
    for (int i = 0; i < 30; i++) begin
      tdi = command_bits(cmd) [i];
      @(negedge tck);
    end
    trst_n = 1'b0;
    tdr_shift = 1'b0;
    tdr_sel = 1'b0;
    repeat (3) @(negedge tck);
    trst_n = 1'b1;
    repeat (40) @(negedge clk);
    check("no command from a cut shift", tdr_accesses, count_before);
    wait_result("after trst mid-shift", 1'b0, result);
    check("after trst: OVERRUN", seen_overrun, 1'b0);
    check("after trst: CORE_RESET", seen_core_reset, 1'b0);
    command_and_check("after trst mid-shift", random_command());
  endtask

  // An acknowledge that arrives while trst_n is low must still be taken, so
  // the test counts the edges at which a completion waits for it.
  int acks_in_trst = 0;
  int accesses_at_trst = 0;
  int trst_falls = 0;

  always @(posedge tck) begin
    if (!u_tdr.tdr_rst_n && u_tdr.complete_q) acks_in_trst++;
  end

  always @(negedge trst_n) begin
    accesses_at_trst = tdr_accesses;
    trst_falls++;
  end

  // trst_n pulse while a command is in flight, starting right after its
  // issue edge (before the clk side takes it) or just after its register bus
  // access, and held for the given number of tck edges
  task automatic trst_mid_handshake(string what, logic after_access, int hold);
    logic [TDR_W-1:0] result;
    command_t cmd = random_command();
    int count_before = tdr_accesses;
    int falls_before = trst_falls;
    // The join can resume this task in the time step of the trst_n fall,
    // before the monitor above has run. Both wake on the same assignment in
    // no fixed order, so the task waits for the monitor's sample.
    if (after_access) begin
      fork
        issue(cmd);
        begin
          @(tdr_access_seen);
          #1 trst_n = 1'b0;
        end
      join
      wait (trst_falls == falls_before + 1);
      check({what, ": performed before trst_n"}, accesses_at_trst, count_before + 1);
    end else begin
      trst_at_update = 1'b1;
      trst_edges = 1;
      issue(cmd);
      trst_at_update = 1'b0;
      wait (trst_falls == falls_before + 1);
      check({what, ": not yet performed at trst_n"}, accesses_at_trst, count_before);
    end
    repeat (hold) @(negedge tck);
    trst_n = 1'b1;
    repeat (2) @(posedge tck);
    wait_result(what, 1'b1, result);
    check({what, ": performed exactly once"}, tdr_accesses, count_before + 1);
    check({what, ": OVERRUN"}, seen_overrun, 1'b0);
    check({what, ": CORE_RESET"}, seen_core_reset, 1'b0);
    expect_clean_capture(what);
    for (int n = 0; n < 3; n++) command_and_check({what, ", next command"}, random_command());
  endtask

  // trst_n between Update-DR and the issue edge drops the command
  task automatic trst_before_issue(int hold);
    logic [TDR_W-1:0] result;
    command_t cmd = '{write: 1'b1, addr: 10'h067, data: 32'hDEAD_0005};
    int count_before = tdr_accesses;
    banned.push_back(cmd);
    trst_at_update = 1'b1;
    trst_edges = 0;
    scan(command_bits(cmd), result);
    trst_at_update = 1'b0;
    repeat (hold) @(negedge tck);
    trst_n = 1'b1;
    repeat (40) @(negedge clk);
    check("trst before issue: not performed", tdr_accesses, count_before);
    wait_result("trst before issue", 1'b0, result);
    check("trst before issue: OVERRUN", seen_overrun, 1'b0);
    command_and_check("after trst before issue", random_command());
  endtask

  task automatic trst_scenarios(int long_hold);
    trst_mid_shift();
    trst_before_issue(3);
    trst_mid_handshake("trst before take", 1'b0, 3);
    trst_mid_handshake("trst after access", 1'b1, 3);
    trst_mid_handshake("long trst before take", 1'b0, long_hold);
    trst_mid_handshake("long trst after access", 1'b1, long_hold);
  endtask

  // accesses in the first cycle after each reset
  task automatic first_cycle_after_rst();
    logic [31:0] rdata;
    logic err;
    logic [TDR_W-1:0] result;
    command_t cmd = '{write: 1'b1, addr: 10'h099, data: 32'h0000_9999};
    int count_before = apb_transfers;

    // APB access phase waiting in reset completes at the first cycle out
    apb_lock.get();
    @(negedge clk);
    rst_n = 1'b0;
    apb_setup(1'b1, APB_BASE + 10'h11, 32'h1234_5678);
    @(negedge clk);
    penable = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge rst_sync_n);
    @(posedge clk);
    #1;
    check("APB write in the first cycle out of reset", mem[APB_BASE+10'h11], 32'h1234_5678);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_lock.put();
    apb_shadow[8'h11] = 32'h1234_5678;

    // TDR Update-DR at the first tck edge at which the clk side is seen up
    rst_n = 1'b0;
    @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift   = 1'b1;
    for (int i = 0; i < TDR_W; i++) begin
      tdi = command_bits(cmd) [i];
      @(negedge tck);
    end
    tdr_shift = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(posedge u_tdr.core_up);
    @(negedge tck);
    expect_command(cmd);
    tdr_update = 1'b1;
    @(negedge tck);
    tdr_update = 1'b0;
    tdr_sel = 1'b0;
    wait_result("TDR command at the first edge out of rst_n", 1'b1, result);
    check("first edge out of rst_n: CORE_RESET", seen_core_reset, 1'b1);
    check("first edge out of rst_n: OVERRUN", seen_overrun, 1'b0);
  endtask

  task automatic first_cycle_after_trst();
    logic [TDR_W-1:0] result;
    logic [TDR_W-1:0] din;
    command_t cmd = '{write: 1'b0, addr: 10'h099, data: 32'h0};

    // Capture-DR at the first tck edge out of trst_n
    trst_n = 1'b0;
    repeat (2) @(negedge tck);
    tdr_sel = 1'b1;
    tdr_capture = 1'b1;
    trst_n = 1'b1;
    @(posedge u_tdr.tdr_rst_n);
    @(negedge tck);
    @(negedge tck);
    tdr_capture = 1'b0;
    tdr_shift = 1'b1;
    din = command_bits(cmd);
    for (int i = 0; i < TDR_W; i++) begin
      tdi = din[i];
      result[i] = tdo;
      @(negedge tck);
    end
    check("first capture out of trst: VALID", result[VALID_BIT], 1'b0);
    check("first capture out of trst: sticky bits", result[CORE_RESET_BIT-:2], 2'b00);
    tdr_shift = 1'b0;
    expect_command(cmd);
    tdr_update = 1'b1;
    @(negedge tck);
    tdr_update = 1'b0;
    tdr_sel = 1'b0;
    wait_result("TDR command right after trst_n", 1'b1, result);
  endtask

  // ==========================================================================
  // Reset skew
  // ==========================================================================
  // A reset reaches its flops at slightly different times. Each case clears
  // one flop SKEW ahead of a tck edge and asserts the reset SKEW after it.
  // VALID may show only the result of a command performed on the bus, and a
  // command reaches the bus whole or not at all. The forced flop is not the
  // RTL's doing, so the tck side's checker is off from the command's
  // Update-DR until the reset ends.
  localparam int SKEW = 200;
  localparam int SKEW_TCK_HALF = 1000;
  localparam int SKEW_EDGES = 45;
  localparam logic [9:0] OLD_WORD = 10'h0A0;
  localparam logic [9:0] NEW_WORD = 10'h0A1;
  localparam logic [31:0] OLD_DATA = 32'hDEAD_BEEF;
  localparam logic [31:0] NEW_DATA = 32'h600D_F00D;

  // handshake flops cleared by the clk side's reset
  localparam int LINK_FLOPS = 5;
  // shift register fields cleared ahead of trst_n
  localparam int SHIFT_FIELDS = 4;

  int skew_cases = 0;
  int skew_performed = 0;
  logic [TDR_W-1:0] shift_cleared;

  task automatic clear_link_flop(int flop);
    case (flop)
      0: force u_tdr.req_q = 1'b0;
      1: force u_tdr.pending_q = 1'b0;
      2: force u_tdr.u_ack_sync.meta_q = 1'b0;
      3: force u_tdr.u_ack_sync.sync_q = 1'b0;
      default: force u_tdr.complete_q = 1'b0;
    endcase
  endtask

  task automatic release_link_flops();
    release u_tdr.req_q;
    release u_tdr.pending_q;
    release u_tdr.u_ack_sync.meta_q;
    release u_tdr.u_ack_sync.sync_q;
    release u_tdr.complete_q;
  endtask

  // polls until ready and checks the result against the bus
  task automatic check_skew_result(string what, int count_before, logic [31:0] new_rdata,
                                   logic [31:0] old_rdata);
    logic [TDR_W-1:0] result;
    int performed;
    int polls;
    poll_ready(result, polls);
    performed = tdr_accesses - count_before;
    check({what, ": ready"}, result[NOT_READY_BIT], 1'b0);
    check({what, ": performed at most once"}, performed <= 1, 1'b1);
    if (performed == 0) void'(expect_queue.pop_back());
    skew_performed += performed;
    if (result[VALID_BIT]) begin
      check({what, ": VALID of a performed command"}, performed, 1);
      check({what, ": RDATA with VALID"}, result[31:0], new_rdata);
    end else begin
      check({what, ": RDATA kept"}, result[31:0], old_rdata);
    end
    skew_cases++;
  endtask

  // rst_n with one handshake flop cleared ahead, at tck edge U + edges
  task automatic skew_core_reset(int flop, int edges);
    logic [TDR_W-1:0] result;
    command_t old_read = '{write: 1'b0, addr: OLD_WORD, data: 32'h0};
    command_t new_read = '{write: 1'b0, addr: NEW_WORD, data: 32'h0};
    string what = $sformatf("rst_n skew, flop %0d, edge U+%0d", flop, edges);
    int count_before;
    command_and_check({what, ", older read"}, old_read);
    count_before = tdr_accesses;
    expect_command(new_read);
    $assertoff(0, u_tdr.u_tdr_chk);
    scan(command_bits(new_read), result);
    repeat (edges - 1) @(negedge tck);
    #(tck_half - SKEW);
    clear_link_flop(flop);
    #(2 * SKEW);
    rst_n = 1'b0;
    #(SKEW);
    release_link_flops();
    release_rst();
    @(posedge u_tdr.core_up);
    $asserton(0, u_tdr.u_tdr_chk);
    check_skew_result(what, count_before, NEW_DATA, OLD_DATA);
    check({what, ": CORE_RESET"}, seen_core_reset, 1'b1);
    command_and_check({what, ", next command"}, random_command());
  endtask

  // trst_n with part of the shift register cleared ahead, at Update-DR
  task automatic skew_trst_update(int field);
    logic [TDR_W-1:0] result;
    logic [TDR_W-1:0] mask;
    command_t cmd = '{write: 1'b1, addr: 10'h0B0 + 10'(field), data: $urandom() | 32'h1};
    string what = $sformatf("trst_n skew at Update-DR, field %0d", field);
    int count_before = tdr_accesses;
    logic [31:0] shadow_before = shadow[cmd.addr];
    case (field)
      0: mask = {{(TDR_W - 32) {1'b1}}, 32'h0};
      1: mask = {{(TDR_W - 42) {1'b1}}, 10'h0, 32'hFFFF_FFFF};
      2: mask = {1'b1, 1'b0, 42'h3FF_FFFF_FFFF};
      default: mask = {1'b0, 43'h7FF_FFFF_FFFF};
    endcase
    expect_command(cmd);
    $assertoff(0, u_tdr.u_tdr_chk);
    fork
      scan(command_bits(cmd), result);
      begin
        wait (tdr_update);
        #(tck_half - SKEW);
        shift_cleared = u_tdr.shift_q & mask;
        force u_tdr.shift_q = shift_cleared;
        #(2 * SKEW);
        trst_n = 1'b0;
        #(SKEW);
        release u_tdr.shift_q;
      end
    join
    repeat (3) @(negedge tck);
    trst_n = 1'b1;
    @(posedge u_tdr.tdr_rst_n);
    $asserton(0, u_tdr.u_tdr_chk);
    repeat (40) @(negedge clk);
    check_skew_result(what, count_before, 32'h0, 32'h0);
    if (tdr_accesses == count_before) shadow[cmd.addr] = shadow_before;
    command_and_check({what, ", next command"}, random_command());
  endtask

  task automatic reset_skew();
    tck_half = SKEW_TCK_HALF;
    repeat (4) @(negedge tck);
    mem[OLD_WORD] = OLD_DATA;
    shadow[OLD_WORD] = OLD_DATA;
    mem[NEW_WORD] = NEW_DATA;
    shadow[NEW_WORD] = NEW_DATA;
    for (int flop = 0; flop < LINK_FLOPS; flop++) begin
      for (int edges = 1; edges <= SKEW_EDGES; edges++) skew_core_reset(flop, edges);
    end
    for (int field = 0; field < SHIFT_FIELDS; field++) skew_trst_update(field);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [TDR_W-1:0] result;
    for (int i = 0; i < 1024; i++) begin
      mem[i] = 32'h0;
      shadow[i] = 32'h0;
    end
    for (int i = 0; i < 256; i++) apb_shadow[i] = 32'h0;

    repeat (3) @(negedge tck);
    trst_n = 1'b1;
    release_rst();
    wait_result("power-on", 1'b0, result);
    expect_clean_capture("power-on");

    traffic("tck 3x slower", 15625, 40);
    reset_before_take();
    reset_after_access(START_WORD, start_writes);
    reset_after_access(POP_WORD, pop_writes);
    trst_scenarios(12);

    traffic("tck 7.3x slower", 38021, 30);
    reset_after_result(START_WORD, start_writes);
    reset_after_result(POP_WORD, pop_writes);
    overrun_in_reset();
    trst_scenarios(8);
    first_cycle_after_rst();
    first_cycle_after_trst();

    traffic("tck 1.7x faster", 3063, 40);
    reset_before_take();
    reset_after_access(START_WORD, start_writes);
    trst_scenarios(200);
    first_cycle_after_rst();
    first_cycle_after_trst();

    reset_skew();
    overrun_pending();
    traffic("tck 40x faster", 130, 20);

    repeat (50) @(negedge clk);
    check("every expected command performed", expect_queue.size(), 0);
    check("an acknowledge arrived during trst_n", acks_in_trst > 0, 1'b1);
    check("some skewed resets found the command performed", skew_performed > 0, 1'b1);
    check("some skewed resets found the command not performed", skew_performed < skew_cases,
          1'b1);
    $display(
        "tdr: %0d TDR commands, %0d APB transfers, %0d meetings, %0d edges holding an acknowledge in trst_n, %0d skewed resets (%0d performed), %0d checks",
        tdr_commands, apb_transfers, meets, acks_in_trst, skew_cases, skew_performed, checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(64'd4_000_000_000);
    $error("TEST FAILED: time-out");
    $finish;
  end

endmodule
