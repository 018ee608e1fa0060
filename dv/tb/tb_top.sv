// ============================================================================
// tb_top.sv : self-checking top-level testbench
// ============================================================================

module tb_top #(
    parameter integer CLUSTER = 0
);

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam integer NP = AST_MAX_PORTS;
  localparam integer DW = AST_DATA_W;
  localparam integer AW = AST_ADDR_W;
  localparam integer NEVER_EDGE = 32'h3fff_ffff;

  localparam integer ACK_ALWAYS = 0;
  localparam integer ACK_NEVER = 1;
  localparam integer ACK_DELAY = 2;

  localparam integer FAULT_SAF = 0;
  localparam integer FAULT_TF = 1;
  localparam integer FAULT_CFIN = 2;
  localparam integer FAULT_CFID = 3;
  localparam integer FAULT_CFST = 4;
  localparam integer FAULT_RET = 5;
  localparam integer FAULT_ADOF = 6;
  localparam integer FAULT_NPSF = 7;
  localparam integer FAULT_WM = 8;

  function automatic integer port_words(input integer p);
    port_words = AST_PORT_WORDS[p*AST_CFG_WORDS_W+:AST_CFG_WORDS_W];
  endfunction

  function automatic integer port_cmux(input integer p);
    port_cmux = AST_PORT_CMUX[p*AST_CFG_CMUX_W+:AST_CFG_CMUX_W];
  endfunction

  function automatic integer port_width(input integer p);
    port_width = AST_PORT_WIDTH[p*AST_CFG_WIDTH_W+:AST_CFG_WIDTH_W];
  endfunction

  function automatic integer port_lat(input integer p);
    port_lat = AST_PORT_LAT[p*AST_CFG_LAT_W+:AST_CFG_LAT_W];
  endfunction

  function automatic integer port_group(input integer p);
    port_group = AST_PORT_GROUP[p*AST_CFG_GROUP_W+:AST_CFG_GROUP_W];
  endfunction

  function automatic integer group_ports(input integer group);
    group_ports = 0;
    for (int p = 0; p < AST_NUM_PORTS; p++) if (port_group(p) == group) group_ports |= (1 << p);
  endfunction

  function automatic integer group_lat(input integer group);
    group_lat = 0;
    for (int p = 0; p < AST_NUM_PORTS; p++)
    if (port_group(p) == group && port_lat(p) > group_lat) group_lat = port_lat(p);
  endfunction

  function automatic integer group_first_port(input integer group);
    group_first_port = -1;
    for (int p = AST_NUM_PORTS - 1; p >= 0; p--) if (port_group(p) == group) group_first_port = p;
  endfunction

  function automatic logic [DW-1:0] width_ones(input integer width);
    width_ones = (width >= DW) ? {DW{1'b1}} : (({{(DW - 1) {1'b0}}, 1'b1} << width) - 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Pins
  // --------------------------------------------------------------------------
  logic             clk = 1'b0;
  logic             rst_n = 1'b1;
  logic             por_start = 1'b0;
  wire              done;
  wire              pass;

  // An asynchronous reset that is already low at time 0 gives the simulator no
  // event, so from a random start state the block's flops are only cleared at
  // the first clock edge in reset. The SRAM models ignore that edge, as real
  // flops would already be cleared by the reset level.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic [     11:0] paddr = '0;
  logic [     31:0] pwdata = '0;
  logic [      3:0] pstrb = '0;
  logic [      2:0] pprot = '0;
  wire  [     31:0] prdata;
  wire              pready;
  wire              pslverr;

  logic             tck = 1'b0;
  logic             trst_n = 1'b0;
  logic             tdr_sel = 1'b0;
  logic             tdr_capture = 1'b0;
  logic             tdr_shift = 1'b0;
  logic             tdr_update = 1'b0;
  logic             tdi = 1'b0;
  wire              tdo;

  logic [   NP-1:0] func_req = '0;
  logic [   NP-1:0] func_we = '0;
  logic [NP*AW-1:0] func_addr = '0;
  logic [NP*DW-1:0] func_wdata = '0;
  logic [NP*DW-1:0] func_wmask = '0;
  wire  [NP*DW-1:0] func_rdata;
  wire  [   NP-1:0] mem_req;
  wire  [   NP-1:0] mem_we;
  wire  [NP*AW-1:0] mem_addr;
  wire  [NP*DW-1:0] mem_wdata;
  wire  [NP*DW-1:0] mem_wmask;
  wire  [NP*DW-1:0] mem_rdata;
  wire  [   NP-1:0] hold_req;
  wire  [   NP-1:0] hold_ack;
  wire  [   NP-1:0] fail_event_valid;
  wire  [NP*AW-1:0] fail_event_addr;
  wire  [NP*DW-1:0] fail_event_bits;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  ast_mbist #(
      .CLUSTER(CLUSTER)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_start       (por_start),
      .done            (done),
      .pass            (pass),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .tck             (tck),
      .trst_n          (trst_n),
      .tdr_sel         (tdr_sel),
      .tdr_capture     (tdr_capture),
      .tdr_shift       (tdr_shift),
      .tdr_update      (tdr_update),
      .tdi             (tdi),
      .tdo             (tdo),
      .func_req        (func_req),
      .func_we         (func_we),
      .func_addr       (func_addr),
      .func_wdata      (func_wdata),
      .func_wmask      (func_wmask),
      .func_rdata      (func_rdata),
      .mem_req         (mem_req),
      .mem_we          (mem_we),
      .mem_addr        (mem_addr),
      .mem_wdata       (mem_wdata),
      .mem_wmask       (mem_wmask),
      .mem_rdata       (mem_rdata),
      .hold_req        (hold_req),
      .hold_ack        (hold_ack),
      .fail_event_valid(fail_event_valid),
      .fail_event_addr (fail_event_addr),
      .fail_event_bits (fail_event_bits)
  );

  // --------------------------------------------------------------------------
  // Clocks, edge count and watchdog
  // --------------------------------------------------------------------------
  always #5 clk = ~clk;
  int tck_half = 23;
  always #(tck_half) tck = ~tck;

  int          edge_n = 0;
  int          max_cycles = 3_000_000;
  int          error_count = 0;
  int unsigned rst_edges = 0;

  always @(posedge clk) edge_n <= edge_n + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_edges <= 0;
    else if (rst_edges < 1000) rst_edges <= rst_edges + 1;
  end

  always @(posedge clk) begin
    if (edge_n > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= 40) $error("[edge %0d] %s", edge_n, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  // --------------------------------------------------------------------------
  // Memory content and fault set-up
  // --------------------------------------------------------------------------
  typedef struct {
    int kind;
    int aaddr;
    int abit;
    int aval;
    int vaddr;
    int vbit;
    int vval;
    int cycles;
    int pattern;
  } fault_t;

  fault_t case_faults        [NP] [$];
  int     case_word_addr     [NP] [$];
  logic   [DW-1:0] case_word_value[NP] [$];
  bit     case_content = 1'b0;
  bit     mem_random = 1'b0;
  int     mem_seed = 1;
  int     random_nonzero = 0;
  event   mem_init_ev;

  // --------------------------------------------------------------------------
  // Master behaviour
  // --------------------------------------------------------------------------
  int     ack_mode           [NP];
  int     ack_delay          [NP];
  logic   ack_reg            [NP];
  int     ack_count          [NP];

  initial begin
    for (int p = 0; p < NP; p++) begin
      ack_mode[p]  = ACK_ALWAYS;
      ack_delay[p] = 0;
      ack_reg[p]   = 1'b1;
      ack_count[p] = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Monitor state
  // --------------------------------------------------------------------------
  typedef struct {
    int group;
    int h;
    int g;
    int r;
    bit granted;
  } hold_t;

  typedef struct {
    bit rd;
    bit pol;
    int addr;
    int gap;
  } op_t;

  bit             grp_held             [ 8];
  bit             grp_granted          [ 8];
  int             grp_h                [ 8];
  int             grp_g                [ 8];
  int             grp_cur_mask         [ 8];
  hold_t          holds                [ $];
  int             done_rise_edge = -1;
  int             done_rise_count = 0;
  bit             done_prev = 1'b0;
  bit             any_hold_seen = 1'b0;
  int             mem_op_edges         [NP] [$];

  op_t            exp_ops              [ 8] [$];
  int             exp_pause            [ 8];
  bit             exp_active = 1'b0;
  int             exp_timeout = 0;
  int             abort_x = -1;
  int             op_ptr               [NP];
  int             op_next              [NP];
  int             tm_lo                [NP];
  int             tm_hi                [NP];
  logic  [NP-1:0] tm_flag = '0;

  // content snapshots, serial bus selection and counter checks
  logic  [DW-1:0] content_words        [$];
  int             content_port = 0;
  int             content_req = 0;
  int             content_ack = 0;
  bit             bus_via_tdr = 1'b0;
  bit             case_counters = 1'b0;

  // --------------------------------------------------------------------------
  // Per-port models and pin assertions
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port
    assign hold_ack[p] = ack_reg[p];

    always @(posedge clk) begin
      case (ack_mode[p])
        ACK_ALWAYS: ack_reg[p] <= 1'b1;
        ACK_NEVER:  ack_reg[p] <= 1'b0;
        default: begin
          if (hold_req[p] !== 1'b1) begin
            ack_reg[p]   <= 1'b0;
            ack_count[p] <= 0;
          end else if (!ack_reg[p]) begin
            if (ack_count[p] >= ack_delay[p]) ack_reg[p] <= 1'b1;
            else ack_count[p] <= ack_count[p] + 1;
          end
        end
      endcase
    end

    if (p < AST_NUM_PORTS) begin : g_mem
      localparam integer LG = group_lat(port_group(p));

      sram_model #(
          .WORDS(port_words(p)),
          .WIDTH(port_width(p)),
          .LAT  (port_lat(p)),
          .CMUX (port_cmux(p))
      ) u_sram (
          .clk   (clk),
          .active(reset_seen),
          .req  (mem_req[p]),
          .we   (mem_we[p]),
          .addr (mem_addr[p*AW+:AW]),
          .wdata(mem_wdata[p*DW+:DW]),
          .wmask(mem_wmask[p*DW+:DW]),
          .rdata(mem_rdata[p*DW+:DW])
      );

      always @(u_sram.errors) begin
        if (u_sram.errors > 0)
          fail($sformatf("port %0d: SRAM saw %0d bad operations", p, u_sram.errors));
      end

      always @(content_req) begin
        if (content_port == p) begin
          content_words.delete();
          for (int a = 0; a < port_words(p); a++) content_words.push_back(u_sram.peek(a));
          content_ack = content_req;
        end
      end

      always @(mem_init_ev) begin
        u_sram.clear(mem_random, mem_seed + p * 7919);
        foreach (case_word_addr[p][i]) u_sram.poke(case_word_addr[p][i], case_word_value[p][i]);
        for (int i = 0; i < case_faults[p].size(); i++) begin
          u_sram.add_fault(case_faults[p][i].kind, case_faults[p][i].aaddr, case_faults[p][i].abit,
                           case_faults[p][i].aval, case_faults[p][i].vaddr, case_faults[p][i].vbit,
                           case_faults[p][i].vval, case_faults[p][i].cycles,
                           case_faults[p][i].pattern);
        end
        u_sram.apply_static();
        if (mem_random) begin
          for (int a = 0; a < port_words(p); a++) if (u_sram.peek(a) != 0) random_nonzero++;
        end
      end

      // functional pass-through outside test mode
      a_bypass :
      assert property (@(posedge clk) disable iff (!rst_n)
          !tm_flag[p] |-> (mem_req[p] === func_req[p]) &&
              (func_req[p] !== 1'b1 ||
               (mem_we[p] === func_we[p] && mem_addr[p*AW+:AW] === func_addr[p*AW+:AW] &&
                mem_wdata[p*DW+:DW] === func_wdata[p*DW+:DW] &&
                mem_wmask[p*DW+:DW] === func_wmask[p*DW+:DW])) &&
              (func_rdata[p*DW+:DW] === mem_rdata[p*DW+:DW]))
      else
        fail($sformatf(
             "port %0d: memory pins do not follow the functional pins outside test mode", p));

      // hold covers every test op until its data is compared
      a_hold_covers_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          (tm_flag[p] && mem_req[p] === 1'b1) |-> hold_req[p] [* (LG + 3)])
      else fail($sformatf("port %0d: hold_req fell within Lg+2 edges of a test op", p));

      // no test op outside a hold
      a_op_needs_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          (mem_req[p] === 1'b1 && func_req[p] !== 1'b1) |-> hold_req[p] === 1'b1 || $past(
          hold_req[p]
      ) === 1'b1)
      else fail($sformatf("port %0d: memory op without functional request and without hold", p));

    end else begin : g_none
      assign mem_rdata[p*DW+:DW] = '0;

      a_unused_low :
      assert property (@(posedge clk) disable iff (!rst_n)
          mem_req[p] === 1'b0 && mem_we[p] === 1'b0 && hold_req[p] === 1'b0 &&
          mem_addr[p*AW+:AW] === '0 && mem_wdata[p*DW+:DW] === '0 &&
          mem_wmask[p*DW+:DW] === '0 && func_rdata[p*DW+:DW] === '0)
      else fail($sformatf("unused port %0d drives an output high", p));
    end
  end

  // --------------------------------------------------------------------------
  // Block pin assertions
  // --------------------------------------------------------------------------
  a_pass_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) pass === 1'b1 |-> done === 1'b1)
  else fail("pass high without done");

  a_pready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rst_edges >= 2 |-> pready === 1'b1)
  else fail("pready low outside reset");

  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready === 1'b1) |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else fail("unknown APB response in the access phase");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_edges >= 2 |-> !$isunknown(
      {hold_req, done, pass, pready, mem_req}
  ))
  else fail("unknown control output");

  always @(negedge clk) begin
    if (!rst_n) begin
      if (pready !== 1'b0) fail("pready high during reset");
      if (hold_req !== '0) fail("hold_req high during reset");
      if (done !== 1'b0 || pass !== 1'b0) fail("done or pass high during reset");
    end
  end

  // --------------------------------------------------------------------------
  // Hold, grant and op monitor
  // --------------------------------------------------------------------------
  function automatic void on_grant(input int group, input int n);
    grp_granted[group] = 1'b1;
    grp_g[group] = n;
    for (int p = 0; p < AST_NUM_PORTS; p++) begin
      if (grp_cur_mask[group][p]) begin
        tm_lo[p]   = n + 2;
        tm_hi[p]   = NEVER_EDGE;
        op_ptr[p]  = 0;
        op_next[p] = n + 3 + ((exp_ops[group].size() > 0) ? exp_ops[group][0].gap : 0);
      end
    end
  endfunction

  function automatic void on_release(input int group, input int n);
    hold_t record;
    int    r;
    int    lg;
    int    ops;
    r = n - 1;
    lg = group_lat(group);
    ops = exp_ops[group].size();
    record.group = group;
    record.h = grp_h[group];
    record.g = grp_granted[group] ? grp_g[group] : -1;
    record.r = r;
    record.granted = grp_granted[group];
    holds.push_back(record);
    for (int p = 0; p < AST_NUM_PORTS; p++)
    if (grp_cur_mask[group][p] && grp_granted[group]) tm_hi[p] = n;

    if (exp_active && grp_granted[group]) begin
      if (abort_x >= 0) begin
        check(r == abort_x + lg + 4, $sformatf(
              "group %0d: release at %0d after ABORT at %0d, expected %0d",
              group,
              r,
              abort_x,
              abort_x + lg + 4
              ));
      end else begin
        check(r - grp_g[group] == ops + exp_pause[group] + lg + 4, $sformatf(
              "group %0d: release minus grant %0d, expected K %0d + P %0d + Lg %0d + 4",
              group,
              r - grp_g[group],
              ops,
              exp_pause[group],
              lg
              ));
        for (int p = 0; p < AST_NUM_PORTS; p++) begin
          if (grp_cur_mask[group][p])
            check(op_ptr[p] == ops, $sformatf(
                  "port %0d: %0d of %0d ops seen before release", p, op_ptr[p], ops));
        end
      end
    end
    if (!grp_granted[group] && exp_timeout > 0 && abort_x < 0) begin
      check(r - grp_h[group] == exp_timeout, $sformatf(
            "group %0d: ungranted hold lasted %0d edges, timeout %0d",
            group,
            r - grp_h[group],
            exp_timeout
            ));
    end
    grp_held[group] = 1'b0;
    grp_granted[group] = 1'b0;
  endfunction

  function automatic void check_port_op(input int p, input int n);
    int group;
    int ops;
    bit due;
    op_t op;
    logic [DW-1:0] ones;
    group = port_group(p);
    ops   = exp_ops[group].size();
    ones  = width_ones(port_width(p));
    due   = (op_ptr[p] < ops) && (n == op_next[p]) && !(abort_x >= 0 && n > abort_x + 2);
    if (due) begin
      op = exp_ops[group][op_ptr[p]];
      if (mem_req[p] !== 1'b1) begin
        fail($sformatf(
             "port %0d: op %0d expected on the memory pins at edge %0d, none seen", p, op_ptr[p], n
             ));
      end else begin
        check(mem_we[p] === !op.rd, $sformatf(
              "port %0d op %0d: write enable %b, expected %b", p, op_ptr[p], mem_we[p], !op.rd));
        check(
            mem_addr[p*AW+:AW] === op.addr[AW-1:0], $sformatf(
            "port %0d op %0d: address %0h, expected %0h", p, op_ptr[p], mem_addr[p*AW+:AW], op.addr
            ));
        if (!op.rd) begin
          check((mem_wdata[p*DW+:DW] & ones) === (op.pol ? ones : '0), $sformatf(
                "port %0d op %0d: write data %h, expected polarity %0d",
                p,
                op_ptr[p],
                mem_wdata[p*DW+:DW],
                op.pol
                ));
          check((mem_wdata[p*DW+:DW] & ~ones) === '0, $sformatf(
                "port %0d op %0d: write data above WIDTH not low", p, op_ptr[p]));
          check((mem_wmask[p*DW+:DW] & ones) === ones, $sformatf(
                "port %0d op %0d: write mask %h does not cover the word",
                p,
                op_ptr[p],
                mem_wmask[p*DW+:DW]
                ));
        end
      end
      op_ptr[p]++;
      if (op_ptr[p] < ops) op_next[p] = n + 1 + exp_ops[group][op_ptr[p]].gap;
    end else if (mem_req[p] !== 1'b0) begin
      fail($sformatf(
           "port %0d: unexpected memory op at edge %0d (%0d of %0d ops done)", p, n, op_ptr[p], ops
           ));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < 8; group++) begin
        grp_held[group]    = 1'b0;
        grp_granted[group] = 1'b0;
      end
      for (int p = 0; p < NP; p++) begin
        tm_lo[p] = NEVER_EDGE;
        tm_hi[p] = NEVER_EDGE;
      end
      tm_flag <= '0;
      done_prev = 1'b0;
    end else begin
      int            n;
      logic [NP-1:0] next_flag;
      n = edge_n;

      if (done === 1'b1 && !done_prev) begin
        done_rise_edge = n - 1;
        done_rise_count++;
      end
      done_prev = (done === 1'b1);
      if (hold_req !== '0) any_hold_seen = 1'b1;
      for (int p = 0; p < AST_NUM_PORTS; p++) if (mem_req[p] === 1'b1) mem_op_edges[p].push_back(n);

      // holds and grants by group
      for (int group = 0; group < 8; group++) begin
        int held_now;
        held_now = group_ports(group) & hold_req;
        if (!grp_held[group] && held_now != 0) begin
          grp_held[group]     = 1'b1;
          grp_granted[group]  = 1'b0;
          grp_h[group]        = n - 1;
          grp_cur_mask[group] = held_now;
        end
        if (grp_held[group]) begin
          if (held_now == 0) begin
            on_release(group, n);
          end else begin
            if (held_now != grp_cur_mask[group])
              fail($sformatf(
                   "group %0d: hold_req %b not raised together (%b)",
                   group,
                   held_now,
                   grp_cur_mask[group][NP-1:0]
                   ));
            if (!grp_granted[group] && (hold_ack & grp_cur_mask[group]) == grp_cur_mask[group])
              on_grant(group, n);
          end
        end
      end

      // op stream against the expected program
      for (int p = 0; p < AST_NUM_PORTS; p++) begin
        if (exp_active && n >= tm_lo[p] && n <= tm_hi[p]) check_port_op(p, n);
      end

      next_flag = '0;
      for (int p = 0; p < AST_NUM_PORTS; p++)
      next_flag[p] = (n + 1 >= tm_lo[p]) && (n + 1 <= tm_hi[p]);
      tm_flag <= next_flag;
    end
  end

  // --------------------------------------------------------------------------
  // Expected program model for march directed tests
  // --------------------------------------------------------------------------
  string rom_ops[15] = '{
      "w0",
      "w1",
      "r0",
      "r1",
      "r0w1",
      "r1w0",
      "r0w1r1",
      "r1w0r0",
      "r0w1w0w1",
      "r1w0w1",
      "r1w0w1w0",
      "r0w1w0",
      "r0w1r1w0r0w1",
      "r0r0w0r0w1",
      "r1r1w1r1w0"
  };

  logic [31:0] power_on_program[16] = '{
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

  typedef int int_queue_t[$];

  function automatic int_queue_t address_sequence(input int order, input int words, input int cmux);
    int_queue_t visit;
    int rows;
    rows = words / cmux;
    case (order)
      0: for (int a = 0; a < words; a++) visit.push_back(a);
      1: begin
        for (int column = 0; column < cmux; column++)
        for (int row = 0; row < rows; row++) visit.push_back(row * cmux + column);
      end
      2: begin
        for (int k = 0; k < words; k++)
        visit.push_back((k % 2 == 0) ? k / 2 : words - 1 - (k - 1) / 2);
      end
      default: $fatal(1, "address order %0d is not modelled by the testbench", order);
    endcase
    return visit;
  endfunction

  // builds exp_ops for every group from an ELEMENT/PAUSE/END program
  function automatic void model_program(input logic [31:0] program_entries[16], input int pause0,
                                        input int pause1);
    for (int group = 0; group < 8; group++) begin
      int pending;
      int first;
      exp_ops[group].delete();
      exp_pause[group] = 0;
      first = group_first_port(group);
      if (first < 0) continue;
      pending = 0;
      for (int e = 0; e < 16; e++) begin
        logic [31:0] entry;
        entry = program_entries[e];
        if (entry[31:30] == AST_KIND_END) break;
        if (entry[31:30] == AST_KIND_LOOP) $fatal(1, "loops are not modelled by the testbench");
        if (entry[31:30] == AST_KIND_PAUSE) begin
          pending += entry[0] ? pause1 : pause0;
          exp_pause[group] += entry[0] ? pause1 : pause0;
        end else begin
          int_queue_t visit;
          string      ops;
          if (entry[4:0] > 14 || entry[6] || entry[14:12] != 0)
            $fatal(1, "entry %0d: element, background or inversion not modelled", e);
          ops   = rom_ops[entry[4:0]];
          visit = address_sequence(entry[10:8], port_words(first), port_cmux(first));
          if (entry[5]) visit.reverse();
          foreach (visit[i]) begin
            for (int j = 0; j < ops.len(); j += 2) begin
              op_t op;
              op.rd   = (ops.getc(j) == "r");
              op.pol  = (ops.getc(j + 1) == "1");
              op.addr = visit[i];
              op.gap  = pending;
              pending = 0;
              exp_ops[group].push_back(op);
            end
          end
        end
      end
    end
  endfunction

  function automatic int program_ops(input int group);
    return exp_ops[group].size();
  endfunction

  // --------------------------------------------------------------------------
  // APB requester
  // --------------------------------------------------------------------------
  int          apb_edge = 0;

  // One process, bus_server, makes every register access. Verilator copies a
  // task into each of its callers, and both bus paths copied into every
  // register access made the testbench too large to compile.
  //
  // The APB pins are set with blocking assignments one time unit after the
  // edge. Verilator 5.052 keeps the first of two nonblocking assignments to
  // one variable in a time step of a suspended process, so the drop of psel
  // at the end of an access would win over the next access started at the
  // same edge.
  bit          bus_request = 1'b0;
  bit          bus_write;
  logic [11:0] bus_address;
  logic [31:0] bus_data;
  logic [ 3:0] bus_strobe;
  logic [31:0] bus_read_data;
  logic        bus_error;

  // starts right after a rising edge and returns at the completing edge
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    if (bus_request) $fatal(1, "two register accesses at once");
    bus_write   = write;
    bus_address = address;
    bus_data    = data;
    bus_strobe  = strobe;
    bus_request = 1'b1;
    wait (!bus_request);
    read_data = bus_read_data;
    error     = bus_error;
  endtask

  task automatic bus_transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic error);
    if (bus_via_tdr) begin
      tdr_access(write, address, data, read_data, error);
      apb_edge = edge_n;
      return;
    end
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1 penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    apb_edge  = edge_n;
    note_apb_access(write, address, strobe, error, apb_edge);
  endtask

  // the pins drop after an access unless the next one starts at the same edge
  initial begin : bus_server
    forever begin
      wait (bus_request);
      bus_transfer(bus_write, bus_address, bus_data, bus_strobe, bus_read_data, bus_error);
      bus_request = 1'b0;
      #1;
      if (!bus_request) begin
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'b0;
      end
    end
  end

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic        error;
    apb_access(1'b1, address, data, 4'hF, unused, error);
    check(error === 1'b0, $sformatf("APB write %03h = %08h got pslverr", address, data));
  endtask

  task automatic apb_write_error(input logic [11:0] address, input logic [31:0] data,
                                 output logic error);
    logic [31:0] unused;
    apb_access(1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error);
    check(error === 1'b0, $sformatf("APB read %03h got pslverr", address));
  endtask

  // --------------------------------------------------------------------------
  // Functional master traffic
  // --------------------------------------------------------------------------
  task automatic func_write(input int p, input int address, input logic [DW-1:0] data,
                            input logic [DW-1:0] mask);
    func_req[p]          <= 1'b1;
    func_we[p]           <= 1'b1;
    func_addr[p*AW+:AW]  <= address;
    func_wdata[p*DW+:DW] <= data;
    func_wmask[p*DW+:DW] <= mask;
    @(posedge clk);
    func_req[p] <= 1'b0;
    func_we[p]  <= 1'b0;
  endtask

  task automatic func_read(input int p, input int address, output logic [DW-1:0] data);
    func_req[p]         <= 1'b1;
    func_we[p]          <= 1'b0;
    func_addr[p*AW+:AW] <= address;
    @(posedge clk);
    func_req[p] <= 1'b0;
    repeat (port_lat(p)) @(posedge clk);
    data = func_rdata[p*DW+:DW];
  endtask

  task automatic func_check(input int p, input int address, input logic [DW-1:0] expected,
                            input string label);
    logic [DW-1:0] data;
    func_read(p, address, data);
    check(data === (expected & width_ones(port_width(p))), $sformatf(
          "%s: port %0d address %0h read %h, expected %h",
          label,
          p,
          address,
          data,
          expected & width_ones(
              port_width(p)
          )
          ));
  endtask

  // --------------------------------------------------------------------------
  // Reset and run helpers
  // --------------------------------------------------------------------------
  int reset_exit_edge = 0;

  // returns at the second rising edge after rst_n rises, where the block leaves reset
  task automatic reset_block(input bit random_fill, input int seed);
    @(negedge clk);
    #1 rst_n = 1'b0;
    mem_random = random_fill;
    mem_seed = seed;
    random_nonzero = 0;
    ->mem_init_ev;
    abort_x = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    reset_exit_edge = edge_n;
  endtask

  task automatic set_acks(input int mode, input int delay);
    for (int p = 0; p < NP; p++) begin
      ack_mode[p]  = mode;
      ack_delay[p] = delay;
    end
  endtask

  task automatic wait_edge(input int target);
    while (edge_n < target) @(posedge clk);
  endtask

  task automatic wait_done_rise(input int count_before);
    while (done_rise_count == count_before) @(posedge clk);
  endtask

  task automatic wait_grant(input int group);
    while (!grp_granted[group]) @(posedge clk);
  endtask

  function automatic int count_groups();
    int count;
    count = 0;
    for (int group = 0; group < 8; group++) if (group_ports(group) != 0) count++;
    return count;
  endfunction

  function automatic int port_count_mask();
    return (1 << AST_NUM_PORTS) - 1;
  endfunction

  // status fields
  function automatic bit st_busy(input logic [31:0] s);
    return s[0];
  endfunction
  function automatic bit st_done(input logic [31:0] s);
    return s[1];
  endfunction
  function automatic bit st_pass(input logic [31:0] s);
    return s[2];
  endfunction
  function automatic int st_err(input logic [31:0] s);
    return s[11:8];
  endfunction

  // one run from an APB start, checked hold by hold; returns the release edge of the last group
  task automatic run_and_check(input string label, input int start_mode, output int last_release);
    int          first_hold;
    int          done_before;
    int          start_edge;
    logic [31:0] status;
    first_hold  = holds.size();
    done_before = done_rise_count;
    if (start_mode == 0) begin
      apb_write(AST_REG_CTRL, 32'h1);
      start_edge = apb_edge;
    end else begin
      start_edge = -1;
    end
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() - first_hold == count_groups(), $sformatf(
          "%s: %0d holds, expected %0d", label, holds.size() - first_hold, count_groups()));
    last_release = -1;
    for (int i = first_hold; i < holds.size(); i++) begin
      hold_t record;
      record = holds[i];
      $display("%s: group %0d hold %0d grant %0d release %0d (release - grant %0d)", label,
               record.group, record.h, record.g, record.r, record.r - record.g);
      check(record.granted, $sformatf("%s: group %0d not granted", label, record.group));
      if (i == first_hold && start_edge >= 0)
        check(record.h == start_edge_after(start_edge), $sformatf(
              "%s: hold_req rose at %0d, START at %0d, start edge %0d",
              label,
              record.h,
              start_edge,
              start_edge_after(
                  start_edge
              )
              ));
      if (i > first_hold) begin
        check(record.group > holds[i-1].group, $sformatf("%s: groups out of order", label));
        check(record.h == holds[i-1].r, $sformatf(
              "%s: group %0d hold at %0d, previous release %0d",
              label,
              record.group,
              record.h,
              holds[i-1].r
              ));
      end
      last_release = record.r;
    end
    check(done_rise_edge == last_release, $sformatf(
          "%s: done rose at %0d, last release %0d", label, done_rise_edge, last_release));
    apb_read(AST_REG_STATUS, status);
    check(st_done(status) && st_pass(status) && !st_busy(status) && st_err(status
          ) == 0 && status[7:3] == 0, $sformatf("%s: STATUS %08h after a good run", label, status));
    check(done === 1'b1 && pass === 1'b1, $sformatf("%s: done %b pass %b pins", label, done, pass));
  endtask

  task automatic write_program(input logic [31:0] program_entries[16]);
    for (int e = 0; e < 16; e++) apb_write(AST_REG_ORDER0 + 12'(4 * e), program_entries[e]);
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  task automatic test_cycles(input int order, input int lat);
    logic [31:0] program_entries[16];
    int          last_release;
    check(AST_NUM_PORTS == 1 && port_lat(0) == lat, $sformatf(
          "cycles test for latency %0d built for cluster %0d", lat, CLUSTER));
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    program_entries = power_on_program;
    for (int e = 0; e < 6; e++) program_entries[e][10:8] = order[2:0];
    write_program(program_entries);
    model_program(program_entries, 1, 1);
    check(program_ops(0) == 10 * port_words(0), "March C- model is not 10 ops per word");
    exp_active = 1'b1;

    run_and_check("grants high", 0, last_release);
    check(holds[$].g == holds[$].h + 1, $sformatf(
          "grants high: grant at %0d, hold at %0d", holds[$].g, holds[$].h));

    set_acks(ACK_DELAY, 7);
    repeat (3) @(posedge clk);
    run_and_check("late grant", 0, last_release);
    check(holds[$].g == holds[$].h + 9, $sformatf(
          "late grant: grant at %0d, hold at %0d", holds[$].g, holds[$].h));
  endtask

  task automatic test_pause(input int pause_cycles);
    logic [31:0] program_entries[16];
    int          last_release;
    int          words;
    int          gap;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    program_entries = '{default: 32'hC000_0000};
    program_entries[0] = 32'h0000_0000;
    program_entries[1] = 32'h8000_0000;
    program_entries[2] = 32'h0000_0002;
    apb_write(AST_REG_PAUSE0, pause_cycles);
    write_program(program_entries);
    model_program(program_entries, pause_cycles, 1);
    exp_active = 1'b1;
    words = port_words(0);
    mem_op_edges[0].delete();
    run_and_check($sformatf("pause %0d", pause_cycles), 0, last_release);
    check(mem_op_edges[0].size() == 2 * words, $sformatf(
          "pause: %0d memory ops, expected %0d", mem_op_edges[0].size(), 2 * words));
    if (mem_op_edges[0].size() == 2 * words) begin
      gap = mem_op_edges[0][words] - mem_op_edges[0][words-1];
      $display("pause %0d: last op of element 0 at %0d, first op of element 2 at %0d",
               pause_cycles, mem_op_edges[0][words-1], mem_op_edges[0][words]);
      check(gap == pause_cycles + 1, $sformatf(
            "pause: ops %0d edges apart, expected %0d", gap, pause_cycles + 1));
      check(mem_op_edges[0][0] == holds[$].g + 3, "pause: first op not at grant + 3");
    end
  endtask

  task automatic test_abort_mid();
    int          done_before;
    int          x;
    logic [31:0] status;
    logic [31:0] untested;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    done_before = done_rise_count;
    mem_op_edges[0].delete();
    apb_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    wait_edge(grp_g[0] + 150);
    apb_write(AST_REG_CTRL, 32'h2);
    x = apb_edge;
    abort_x = x;
    wait_done_rise(done_before);
    @(posedge clk);
    $display("abort at %0d, release at %0d, last op at %0d", x, holds[$].r, mem_op_edges[0][$]);
    check(mem_op_edges[0][$] == x + 2, $sformatf(
          "abort: last op sampled at %0d, expected %0d", mem_op_edges[0][$], x + 2));
    check(holds[$].r == x + group_lat(0) + 4, "abort: release edge");
    check(done_rise_edge == holds[$].r, "abort: done edge is not the release edge");
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    check(st_done(status) && !st_pass(status) && status[6] && !st_busy(status), $sformatf(
          "abort: STATUS %08h", status));
    check(untested == port_count_mask(), $sformatf("abort: UNTESTED %08h", untested));
    check(done === 1'b1 && pass === 1'b0, "abort: done/pass pins");
  endtask

  task automatic expect_refusal(input string label, input logic [31:0] ctrl, input int code);
    logic [31:0] status;
    int          done_before;
    bit          done_was;
    any_hold_seen = 1'b0;
    done_before = done_rise_count;
    done_was = (done === 1'b1);
    apb_write(AST_REG_CTRL, ctrl);
    repeat (20) @(posedge clk);
    if (!done_was && !bus_via_tdr)
      check(done_rise_count == done_before + 1 && done_rise_edge == start_edge_after(apb_edge),
            $sformatf(
            "refusal %s: DONE rose at %0d, START at %0d, start edge %0d",
            label,
            done_rise_edge,
            apb_edge,
            start_edge_after(
                apb_edge
            )
            ));
    apb_read(AST_REG_STATUS, status);
    $display("refusal %s: STATUS %08h", label, status);
    check(st_err(status) == code, $sformatf(
          "refusal %s: ERR %0d, expected %0d", label, st_err(status), code));
    check(st_done(status) && !st_pass(status) && !st_busy(status), $sformatf(
          "refusal %s: STATUS %08h, expected DONE without PASS", label, status));
    check(!any_hold_seen, $sformatf("refusal %s: hold_req rose", label));
    check(done === 1'b1 && pass === 1'b0, $sformatf("refusal %s: done/pass pins", label));
  endtask

  task automatic refusal_setup(input logic [31:0] entries[16]);
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    exp_active = 1'b0;
    write_program(entries);
  endtask

  task automatic test_refusals();
    logic [31:0] entries      [16];
    logic [31:0] base         [16];
    logic [31:0] value;
    logic        error;
    int          last_release;
    int          done_before;
    base = '{default: 32'hC000_0000};
    base[0] = 32'h0000_0000;
    base[1] = 32'h0000_0002;

    // PORTS
    refusal_setup(power_on_program);
    apb_write(AST_REG_PORT_EN, 32'h0);
    expect_refusal("ports", 32'h1, AST_ERR_PORTS);

    // ENTRY
    entries = base;
    entries[0] = 32'h0000_0015;
    refusal_setup(entries);
    expect_refusal("rom index 21", 32'h1, AST_ERR_ENTRY);
    entries = base;
    entries[1] = 32'h0000_0602;
    refusal_setup(entries);
    expect_refusal("order 6", 32'h1, AST_ERR_ENTRY);
    entries = base;
    entries[1] = 32'h0000_5002;
    refusal_setup(entries);
    expect_refusal("background 5", 32'h1, AST_ERR_ENTRY);
    entries = base;
    entries[1] = 32'h0000_6002;
    refusal_setup(entries);
    expect_refusal("background 6", 32'h1, AST_ERR_ENTRY);

    // LOOP
    entries = base;
    entries[2] = 32'h4000_0020;
    refusal_setup(entries);
    expect_refusal("loop target not below", 32'h1, AST_ERR_LOOP);
    entries = base;
    entries[2] = 32'h4000_0010;
    refusal_setup(entries);
    apb_write(AST_REG_LOOP0, 32'h0000_0000);
    expect_refusal("loop0 count 0", 32'h1, AST_ERR_LOOP);
    entries = base;
    entries[2] = 32'h4000_0011;
    refusal_setup(entries);
    apb_write(AST_REG_LOOP1, 32'h0000_1100);
    expect_refusal("loop1 count 17", 32'h1, AST_ERR_LOOP);

    // PAUSE
    entries = base;
    entries[1] = 32'h8000_0001;
    entries[2] = 32'h0000_0002;
    refusal_setup(entries);
    apb_write(AST_REG_PAUSE1, 32'h0);
    expect_refusal("pause register 0", 32'h1, AST_ERR_PAUSE);
    entries = base;
    entries[1] = 32'h8000_0000;
    entries[2] = 32'hC000_0000;
    refusal_setup(entries);
    expect_refusal("pause before end", 32'h1, AST_ERR_PAUSE);

    // configuration write then start in the next transfer
    entries = base;
    entries[1] = 32'h8000_0000;
    entries[2] = 32'h0000_0002;
    refusal_setup(entries);
    apb_write(AST_REG_PAUSE0, 32'h0);
    expect_refusal("PAUSE0 = 0 then START", 32'h1, AST_ERR_PAUSE);

    // ORDER
    if (((port_words(0) / port_cmux(0)) & (port_words(0) / port_cmux(0) - 1)) != 0) begin
      entries = base;
      entries[0] = 32'h0000_0400;
      refusal_setup(entries);
      expect_refusal("gray on non power-of-two rows", 32'h1, AST_ERR_ORDER);
    end
    entries = base;
    entries[1] = 32'h0000_0302;
    refusal_setup(entries);
    apb_write(AST_REG_LOOP1, 32'h0000_0100 | $clog2(port_words(0)));
    expect_refusal("2^i with i = A", 32'h1, AST_ERR_ORDER);

    // MODE and TRANSPARENT
    refusal_setup(power_on_program);
    expect_refusal("MODE 3 with START", 32'h31, AST_ERR_MODE);
    refusal_setup(power_on_program);
    expect_refusal("TRANSPARENT with stop-on-fail", 32'h51, AST_ERR_MODE);
    entries = power_on_program;
    entries[0] = 32'h0000_0002;
    refusal_setup(entries);
    expect_refusal("rerun with a read first", 32'h21, AST_ERR_MODE);
    refusal_setup(power_on_program);
    expect_refusal("TRANSPARENT with March C-", 32'h41, AST_ERR_TRANSP);

    // lowest code wins
    refusal_setup(power_on_program);
    apb_write(AST_REG_PORT_EN, 32'h0);
    expect_refusal("ports and mode", 32'h31, AST_ERR_PORTS);

    // accepted start after a refusal clears ERR
    apb_write(AST_REG_PORT_EN, port_count_mask());
    model_program(power_on_program, 1, 1);
    exp_active = 1'b1;
    run_and_check("start after refusal", 0, last_release);

    // BUSY and configuration writes while busy
    refusal_setup(power_on_program);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    wait_edge(grp_g[0] + 40);
    apb_write_error(AST_REG_CTRL, 32'h1, error);
    check(error === 1'b0, "busy: START while busy got pslverr");
    apb_read(AST_REG_STATUS, value);
    check(st_busy(value) && !st_done(value) && st_err(value) == AST_ERR_BUSY, $sformatf(
          "busy: STATUS %08h after START while busy", value));
    apb_write_error(AST_REG_PAUSE1, 32'h7, error);
    check(error === 1'b1, "busy: PAUSE1 write while busy not refused");
    apb_write_error(AST_REG_ORDER0, 32'h0000_0001, error);
    check(error === 1'b1, "busy: ORDER0 write while busy not refused");
    apb_write_error(AST_REG_CTRL, 32'h10, error);
    check(error === 1'b0, "busy: CTRL write while busy refused");
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() > 0 && holds[$].granted, "busy: run did not complete");
    apb_read(AST_REG_STATUS, value);
    check(st_done(value) && st_pass(value) && st_err(value) == AST_ERR_BUSY, $sformatf(
          "busy: STATUS %08h at the end of the run", value));
    apb_read(AST_REG_PAUSE1, value);
    check(value == 32'h1, $sformatf("busy: PAUSE1 %08h, refused write took effect", value));
    apb_read(AST_REG_ORDER0, value);
    check(value == 32'h0, $sformatf("busy: ORDER0 %08h, refused write took effect", value));
    apb_read(AST_REG_CTRL, value);
    check(value[5:4] == 2'd0, $sformatf("busy: CTRL %08h, MODE changed while busy", value));

    // register map errors
    apb_access(1'b0, 12'h00C, 32'h0, 4'h0, value, error);
    check(error === 1'b1 && value == 0, "map: read of a hole");
    apb_write_error(AST_REG_STATUS, 32'hFFFF_FFFF, error);
    check(error === 1'b1, "map: write to STATUS not refused");
    apb_write_error(12'hFFC, 32'h1, error);
    check(error === 1'b1, "map: write to a hole not refused");
  endtask

  task automatic test_func_mid();
    logic [DW-1:0] data;
    logic [  31:0] value;
    int            done_before;
    int            h;
    set_acks(ACK_DELAY, 7);
    reset_block(1'b0, 1);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h1);
    h = apb_edge;

    // served before the grant
    func_write(0, 3, {DW{1'b1}}, {DW{1'b1}});
    func_check(0, 3, {DW{1'b1}}, "before grant");
    check(!grp_granted[0], "func_mid: grant came before the functional access finished");

    // blocked while held
    wait_grant(0);
    wait_edge(grp_g[0] + 100);
    func_write(0, 5, {DW{1'b1}}, {DW{1'b1}});
    wait_done_rise(done_before);
    @(posedge clk);
    apb_read(AST_REG_STATUS, value);
    check(st_done(value) && st_pass(value), $sformatf("func_mid: STATUS %08h", value));
    apb_read(AST_REG_BLOCKED, value);
    check(value == 32'h1, $sformatf("func_mid: BLOCKED %08h", value));
    apb_write(AST_REG_BLOCKED, 32'h1);
    apb_read(AST_REG_BLOCKED, value);
    check(value == 32'h0, $sformatf("func_mid: BLOCKED %08h after clear", value));

    // bypass after release
    func_check(0, 5, '0, "after release");
    func_write(0, 7, 72'h12_3456_789A_BCDE_F0A5, {DW{1'b1}});
    func_check(0, 7, 72'h12_3456_789A_BCDE_F0A5, "after release");
  endtask

  task automatic test_stale_ack();
    int done_before;
    int release_edge;
    int second_hold;
    set_acks(ACK_DELAY, 0);
    reset_block(1'b0, 1);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    done_before = done_rise_count;
    mem_op_edges[0].delete();
    apb_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    release_edge = grp_g[0] + program_ops(0) + group_lat(0) + 4;
    ack_delay[0] = 7;
    wait_edge(release_edge - 1);
    apb_write(AST_REG_CTRL, 32'h1);
    check(apb_edge == release_edge + 1, $sformatf(
          "stale_ack: START at %0d, release expected at %0d", apb_edge, release_edge));
    @(posedge clk);
    check(holds.size() > 0 && holds[$].r == release_edge, "stale_ack: first release edge");
    second_hold = holds.size();
    wait_done_rise(done_before + 1);
    @(posedge clk);
    check(holds.size() == second_hold + 1, "stale_ack: second run did not complete once");
    if (holds.size() == second_hold + 1) begin
      hold_t record;
      record = holds[second_hold];
      $display("stale_ack: second hold %0d, grant %0d, release %0d", record.h, record.g, record.r);
      check(record.h == start_edge_after(release_edge + 1),
            "stale_ack: second hold_req did not rise at the start edge");
      check(record.g == record.h + 9, "stale_ack: grant edge of the second run");
      for (int i = 0; i < mem_op_edges[0].size(); i++) begin
        if (mem_op_edges[0][i] > release_edge && mem_op_edges[0][i] < record.g + 3)
          fail($sformatf(
               "stale_ack: memory op at %0d before the new grant at %0d",
               mem_op_edges[0][i],
               record.g
               ));
      end
    end
  endtask

  task automatic test_pass_timeout();
    int          done_before;
    int          never_port;
    logic [31:0] value;
    never_port = 1;
    set_acks(ACK_ALWAYS, 0);
    ack_mode[never_port] = ACK_NEVER;
    reset_block(1'b0, 1);
    apb_read(AST_REG_GRANT_TIMEOUT, value);
    check(value == AST_GRANT_TIMEOUT_RST, $sformatf("GRANT_TIMEOUT reset %08h", value));
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    exp_timeout = AST_GRANT_TIMEOUT_RST;
    done_before = done_rise_count;
    apb_write(AST_REG_CTRL, 32'h1);
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() >= count_groups(), "timeout: not every group was held");
    for (int i = holds.size() - count_groups(); i < holds.size(); i++) begin
      $display("timeout: group %0d hold %0d grant %0d release %0d", holds[i].group, holds[i].h,
               holds[i].g, holds[i].r);
      if (holds[i].group == port_group(never_port)) check(!holds[i].granted, "timeout: granted");
      else check(holds[i].granted, $sformatf("timeout: group %0d untested", holds[i].group));
      if (i > holds.size() - count_groups())
        check(holds[i].h == holds[i-1].r, "timeout: hold chain");
    end
    check(mem_op_edges[never_port].size() == 0, "timeout: op on the port that never granted");
    apb_read(AST_REG_STATUS, value);
    check(st_done(value) && !st_pass(value) && value[15] && !value[7], $sformatf(
          "timeout: STATUS %08h", value));
    apb_read(AST_REG_UNTESTED, value);
    check(value == (1 << never_port), $sformatf("timeout: UNTESTED %08h", value));
    check(done === 1'b1 && pass === 1'b0, "timeout: done/pass pins");
  endtask

  task automatic drive_func_pattern(input int salt);
    for (int p = 0; p < NP; p++) begin
      func_req[p]          = 1'b1;
      func_we[p]           = p[0];
      func_addr[p*AW+:AW]  = 16'(salt + p);
      func_wdata[p*DW+:DW] = {8{9'(salt * 37 + p)}};
      func_wmask[p*DW+:DW] = {9{8'(salt + 3 * p)}};
    end
  endtask

  task automatic check_reset_bypass(input string label);
    for (int p = 0; p < NP; p++) begin
      if (p < AST_NUM_PORTS) begin
        check(
            mem_req[p] === func_req[p] && mem_we[p] === func_we[p] &&
                  mem_addr[p*AW+:AW] === func_addr[p*AW+:AW] &&
                  mem_wdata[p*DW+:DW] === func_wdata[p*DW+:DW] &&
                  mem_wmask[p*DW+:DW] === func_wmask[p*DW+:DW],
            $sformatf("%s: port %0d not in bypass during reset", label, p));
      end else begin
        check(mem_req[p] === 1'b0, $sformatf("%s: unused port %0d active", label, p));
      end
    end
    check(hold_req === '0, $sformatf("%s: hold_req %b during reset", label, hold_req));
    check(pready === 1'b0, $sformatf("%s: pready high during reset", label));
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    logic        error;
    int          done_before;
    int          last_release;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    model_program(power_on_program, 1, 1);
    exp_active = 1'b1;
    apb_write(AST_REG_CTRL, 32'h1);
    wait_grant(0);
    wait_edge(grp_g[0] + 77);

    // asynchronous reset in the middle of the traffic
    #2;
    drive_func_pattern(5);
    rst_n = 1'b0;
    #1;
    check_reset_bypass("reset at once");
    repeat (3) begin
      @(negedge clk);
      check_reset_bypass("reset held");
    end
    func_req = '0;
    func_we  = '0;

    // register access in the first cycle out of reset
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= AST_REG_ID;
    @(posedge clk);
    reset_exit_edge = edge_n;
    penable <= 1'b1;
    @(posedge clk);
    check(pready === 1'b1, "ID read in the first cycle out of reset did not complete");
    while (pready !== 1'b1) @(posedge clk);
    value = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    check(edge_n == reset_exit_edge + 1, "first access did not complete at its first access edge");
    check(error === 1'b0 && value == {AST_ID_TAG, 4'(CLUSTER), 4'(AST_NUM_PORTS), AST_ID_VERSION},
          $sformatf("ID %08h in the first cycle out of reset", value));

    // START in the first cycle out of reset runs the power-on program
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= AST_REG_CTRL;
    pwdata  <= 32'h1;
    pstrb   <= 4'hF;
    @(posedge clk);
    reset_exit_edge = edge_n;
    penable <= 1'b1;
    done_before = done_rise_count;
    @(posedge clk);
    check(pready === 1'b1 && pslverr === 1'b0, "START in the first cycle out of reset not taken");
    apb_edge = edge_n;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() >= count_groups() && holds[holds.size()-count_groups()].h == apb_edge,
          $sformatf(
          "reset START at %0d, hold at %0d", apb_edge, holds[holds.size()-count_groups()].h));
    apb_read(AST_REG_STATUS, value);
    check(st_done(value) && st_pass(value), $sformatf("reset START: STATUS %08h", value));
    check(done === 1'b1 && pass === 1'b1, "reset START: done/pass pins");
  endtask

  task automatic test_por();
    int          done_before;
    logic [31:0] value;
    set_acks(ACK_ALWAYS, 0);
    model_program(power_on_program, 1, 1);
    exp_active  = 1'b1;
    done_before = done_rise_count;
    por_start   = 1'b1;
    reset_block(1'b0, 1);
    wait_done_rise(done_before);
    @(posedge clk);
    check(holds.size() == count_groups(), $sformatf(
          "por: %0d holds for %0d groups", holds.size(), count_groups()));
    if (holds.size() > 0) begin
      $display("por: out of reset at %0d, first hold at %0d", reset_exit_edge, holds[0].h);
      check(
          holds[0].h == reset_exit_edge + 1, $sformatf(
          "por: hold_req rose at %0d, first edge out of reset %0d", holds[0].h, reset_exit_edge + 1
          ));
    end
    foreach (holds[i]) begin
      $display("por: group %0d hold %0d grant %0d release %0d (release - grant %0d)",
               holds[i].group, holds[i].h, holds[i].g, holds[i].r, holds[i].r - holds[i].g);
      check(holds[i].granted, "por: group not granted");
      if (i > 0) check(holds[i].h == holds[i-1].r, "por: hold chain");
    end
    check(done === 1'b1 && pass === 1'b1, $sformatf("por: done %b pass %b", done, pass));
    apb_read(AST_REG_STATUS, value);
    check(st_done(value) && st_pass(value), $sformatf("por: STATUS %08h", value));
  endtask

  task automatic test_random_init();
    int last_release;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b1, 20_240_611);
    check(random_nonzero > 0, "random_init: memories are not random");
    model_program(power_on_program, 1, 1);
    exp_active = 1'b1;
    run_and_check("random init", 0, last_release);
  endtask

  task automatic test_bypass();
    int last_release;
    logic [DW-1:0] pattern;
    logic [DW-1:0] mask;
    set_acks(ACK_ALWAYS, 0);
    reset_block(1'b0, 1);
    for (int p = 0; p < AST_NUM_PORTS; p++) begin
      pattern = {8{9'(p * 97 + 13)}};
      mask    = {9{8'hF3}};
      func_write(p, p + 1, pattern, mask);
      func_check(p, p + 1, pattern & mask, "bypass before");
      func_write(p, port_words(p) - 1, ~pattern, {DW{1'b1}});
      func_check(p, port_words(p) - 1, ~pattern, "bypass before");
    end
    model_program(power_on_program, 1, 1);
    exp_active = 1'b1;
    run_and_check("bypass run", 0, last_release);
    for (int p = 0; p < AST_NUM_PORTS; p++) begin
      func_check(p, p + 1, '0, "bypass after");
      pattern = {8{9'(p * 59 + 7)}};
      func_write(p, p + 1, pattern, {DW{1'b1}});
      func_check(p, p + 1, pattern, "bypass after");
    end
  endtask

  // --------------------------------------------------------------------------
  // Case runner
  // --------------------------------------------------------------------------
  string case_name;
  string exp_lines[$];
  int    exp_line_numbers[$];
  int    exp_index = 0;

  function automatic int_queue_t token_bounds(input string line);
    int_queue_t bounds;
    int         start;
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line.getc(i) : " ";
      if (c == "#") c = " ";
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (start >= 0) begin
          bounds.push_back(start);
          bounds.push_back(i - 1);
          start = -1;
        end
        if (i < line.len() && line.getc(i) == "#") break;
      end else if (start < 0) begin
        start = i;
      end
    end
    return bounds;
  endfunction

  typedef string string_queue_t[$];

  function automatic string_queue_t tokenize(input string line);
    string_queue_t tokens;
    int_queue_t    bounds;
    bounds = token_bounds(line);
    for (int i = 0; i < bounds.size(); i += 2)
    tokens.push_back(line.substr(bounds[i], bounds[i+1]));
    return tokens;
  endfunction

  function automatic logic [127:0] parse_number(input string text, input bit hex, output bit ok);
    logic [127:0] value;
    value = 0;
    ok = text.len() > 0;
    for (int i = 0; i < text.len(); i++) begin
      byte c;
      int  digit;
      c = text.getc(i);
      if (c >= "0" && c <= "9") digit = c - "0";
      else if (hex && c >= "a" && c <= "f") digit = c - "a" + 10;
      else if (hex && c >= "A" && c <= "F") digit = c - "A" + 10;
      else begin
        digit = 0;
        ok = 1'b0;
      end
      value = hex ? ((value << 4) | digit) : (value * 10 + digit);
    end
    return value;
  endfunction

  function automatic string field_bases(input string keyword);
    if (keyword == "rec") return "hhhddddh";
    if (keyword == "end") return "dhdd";
    if (keyword == "cycles") return "dd";
    if (keyword == "stop") return "";
    if (keyword == "tr") return "hdh";
    if (keyword == "misr") return "h";
    if (keyword == "counters") return "ddd";
    if (keyword == "iocount") return "dd";
    if (keyword == "event") return "hhh";
    return "?";
  endfunction

  function automatic bit lines_match(input string expected, input string seen);
    string_queue_t exp_tokens;
    string_queue_t seen_tokens;
    string         bases;
    exp_tokens  = tokenize(expected);
    seen_tokens = tokenize(seen);
    if (exp_tokens.size() == 0 || exp_tokens.size() != seen_tokens.size()) return 1'b0;
    if (exp_tokens[0] != seen_tokens[0]) return 1'b0;
    bases = field_bases(exp_tokens[0]);
    if (bases == "?" || bases.len() != exp_tokens.size() - 1) return 1'b0;
    for (int i = 1; i < exp_tokens.size(); i++) begin
      bit ok_exp;
      bit ok_seen;
      logic [127:0] exp_value;
      logic [127:0] seen_value;
      exp_value  = parse_number(exp_tokens[i], bases.getc(i - 1) == "h", ok_exp);
      seen_value = parse_number(seen_tokens[i], bases.getc(i - 1) == "h", ok_seen);
      if (!ok_exp || !ok_seen || exp_value != seen_value) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic emit(input string seen);
    $display("case log: %s", seen);
    if (exp_index >= exp_lines.size()) begin
      fail($sformatf("case %s: expected file ends, seen '%s'", case_name, seen));
      finish_test();
    end else if (!lines_match(exp_lines[exp_index], seen)) begin
      fail($sformatf(
           "case %s line %0d: expected '%s', seen '%s'",
           case_name,
           exp_line_numbers[exp_index],
           exp_lines[exp_index],
           seen
           ));
      finish_test();
    end
    exp_index++;
  endtask

  task automatic drain_fifo();
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] address;
    logic [31:0] bits[3];
    logic [31:0] pos_lo;
    logic [31:0] pos_hi;
    int          remaining;
    // Over the TDR a status read after the last pop can fall inside the rerun it starts, so the
    // first count is used. No record is pushed while the run waits.
    remaining = -1;
    forever begin
      if (remaining < 0 || !bus_via_tdr) begin
        apb_read(AST_REG_STATUS, status);
        remaining = status[20:16];
      end
      if (remaining == 0) break;
      apb_read(AST_REG_FAIL_INFO, info);
      apb_read(AST_REG_FAIL_ADDR, address);
      apb_read(AST_REG_FAIL_BITS0, bits[0]);
      apb_read(AST_REG_FAIL_BITS1, bits[1]);
      apb_read(AST_REG_FAIL_BITS2, bits[2]);
      apb_read(AST_REG_FAIL_POS_LO, pos_lo);
      apb_read(AST_REG_FAIL_POS_HI, pos_hi);
      check(info[31], $sformatf(
            "case %s: FAIL_INFO %08h without VALID while FIFO_COUNT %0d",
            case_name,
            info,
            status[20:16]
            ));
      emit($sformatf(
           "rec %0h %0h %018h %0d %0d %0d %0d %0h",
           info[2:0],
           address[15:0],
           {
             bits[2][7:0], bits[1], bits[0]
           },
           info[7:4],
           info[10:8],
           info[15:12],
           info[20:16],
           {
             pos_hi[7:0], pos_lo
           }
           ));
      apb_write(AST_REG_FAIL_POP, 32'h1);
      remaining--;
    end
  endtask

  task automatic run_case(input string path);
    int                   fd;
    int                   line_number;
    string                line;
    string_queue_t        tokens;
    logic          [11:0] reg_offsets [$];
    logic          [31:0] reg_values  [$];
    logic          [31:0] ctrl;
    int                   starts;
    int                   first_hold;
    logic          [31:0] status;
    logic          [31:0] untested;
    bit                   ok;
    bit                   ok_all;

    case_name = path;
    fd = $fopen({path, ".exp"}, "r");
    if (fd == 0) $fatal(1, "case %s: no expected file %s.exp", path, path);
    line_number = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      tokens = tokenize(line);
      if (tokens.size() == 0) continue;
      if (field_bases(tokens[0]) == "?")
        $fatal(1, "case %s.exp line %0d: unparsed line '%s'", path, line_number, line);
      exp_lines.push_back(line.substr(0, line.len() - ((line.getc(line.len() - 1) == "\n") ? 2 : 1)
                          ));
      exp_line_numbers.push_back(line_number);
    end
    $fclose(fd);

    fd = $fopen({path, ".case"}, "r");
    if (fd == 0) $fatal(1, "case %s: no stimulus file %s.case", path, path);
    set_acks(ACK_ALWAYS, 0);
    for (int p = 0; p < NP; p++) begin
      case_faults[p].delete();
      case_word_addr[p].delete();
      case_word_value[p].delete();
    end
    case_content = 1'b0;
    starts = 0;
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
          $fatal(
              1, "case %s: geometry %s, testbench built for cluster %0d", path, tokens[1], CLUSTER
          );
        ok_all &= ok;
      end else if (tokens[0] == "reg" && tokens.size() == 3) begin
        reg_offsets.push_back(parse_number(tokens[1], 1'b1, ok));
        ok_all &= ok;
        reg_values.push_back(parse_number(tokens[2], 1'b1, ok));
        ok_all &= ok;
      end else if (tokens[0] == "fault" && tokens.size() >= 3 &&
                   (tokens[2] == "ret" || tokens[2] == "adof" || tokens[2] == "npsf" || tokens[2] == "wm")) begin
        fault_t fault;
        int     port;
        fault = '{default: 0};
        port  = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && port < AST_NUM_PORTS;
        if (tokens[2] == "ret" && tokens.size() == 7) begin
          fault.kind  = FAULT_RET;
          fault.aaddr = parse_number(tokens[3], 1'b1, ok);
          ok_all &= ok;
          fault.abit = parse_number(tokens[4], 1'b1, ok);
          ok_all &= ok;
          fault.aval = parse_number(tokens[5], 1'b1, ok);
          ok_all &= ok && fault.aval <= 1;
          fault.cycles = parse_number(tokens[6], 1'b0, ok);
          ok_all &= ok;
        end else if (tokens[2] == "adof" && tokens.size() == 5) begin
          fault.kind  = FAULT_ADOF;
          fault.aaddr = parse_number(tokens[3], 1'b1, ok);
          ok_all &= ok;
          fault.abit = parse_number(tokens[4], 1'b1, ok);
          ok_all &= ok && fault.abit < AW;
        end else if (tokens[2] == "npsf" && tokens.size() == 7) begin
          fault.kind  = FAULT_NPSF;
          fault.aaddr = parse_number(tokens[3], 1'b1, ok);
          ok_all &= ok;
          fault.abit = parse_number(tokens[4], 1'b1, ok);
          ok_all &= ok;
          fault.pattern = parse_number(tokens[5], 1'b1, ok);
          ok_all &= ok && fault.pattern <= 15;
          fault.aval = parse_number(tokens[6], 1'b1, ok);
          ok_all &= ok && fault.aval <= 1;
        end else if (tokens[2] == "wm" && tokens.size() == 5) begin
          fault.kind = FAULT_WM;
          fault.abit = parse_number(tokens[3], 1'b1, ok);
          ok_all &= ok;
          fault.aval = parse_number(tokens[4], 1'b1, ok);
          ok_all &= ok && fault.aval <= 1;
        end else begin
          ok_all = 1'b0;
        end
        if (ok_all) case_faults[port].push_back(fault);
      end else if (tokens[0] == "fault" && tokens.size() >= 6) begin
        fault_t fault;
        int     port;
        fault = '{default: 0};
        port  = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && port < AST_NUM_PORTS;
        fault.aaddr = parse_number(tokens[3], 1'b1, ok);
        ok_all &= ok;
        fault.abit = parse_number(tokens[4], 1'b1, ok);
        ok_all &= ok;
        if (tokens[5] == "rise") fault.aval = 1;
        else if (tokens[5] == "fall") fault.aval = 0;
        else begin
          fault.aval = parse_number(tokens[5], 1'b1, ok);
          ok_all &= ok && fault.aval <= 1;
        end
        if (tokens[2] == "saf" && tokens.size() == 6) fault.kind = FAULT_SAF;
        else if (tokens[2] == "tf" && tokens.size() == 6 && tokens[5] != "0" && tokens[5] != "1")
          fault.kind = FAULT_TF;
        else if (tokens[2] == "cfin" && tokens.size() == 8) fault.kind = FAULT_CFIN;
        else if (tokens[2] == "cfid" && tokens.size() == 9) fault.kind = FAULT_CFID;
        else if (tokens[2] == "cfst" && tokens.size() == 9) fault.kind = FAULT_CFST;
        else ok_all = 1'b0;
        if (tokens.size() >= 8) begin
          fault.vaddr = parse_number(tokens[6], 1'b1, ok);
          ok_all &= ok;
          fault.vbit = parse_number(tokens[7], 1'b1, ok);
          ok_all &= ok;
        end
        if (tokens.size() == 9) begin
          fault.vval = parse_number(tokens[8], 1'b1, ok);
          ok_all &= ok && fault.vval <= 1;
        end
        if (ok_all) case_faults[port].push_back(fault);
      end else if (tokens[0] == "grant" && tokens.size() == 3) begin
        int port;
        port = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && port < AST_NUM_PORTS;
        if (ok_all) begin
          if (tokens[2] == "always") ack_mode[port] = ACK_ALWAYS;
          else if (tokens[2] == "never") ack_mode[port] = ACK_NEVER;
          else begin
            ack_mode[port]  = ACK_DELAY;
            ack_delay[port] = parse_number(tokens[2], 1'b0, ok);
            ok_all &= ok;
          end
        end
      end else if (tokens[0] == "check" && tokens.size() == 2 && tokens[1] == "counters") begin
        case_counters = 1'b1;
      end else if (tokens[0] == "check" && tokens.size() == 2 && tokens[1] == "content") begin
        case_content = 1'b1;
      end else if (tokens[0] == "word" && tokens.size() == 4) begin
        int port;
        int address;
        port = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && port < AST_NUM_PORTS;
        address = parse_number(tokens[2], 1'b1, ok);
        ok_all &= ok;
        if (ok_all && address >= port_words(port)) ok_all = 1'b0;
        if (ok_all) begin
          case_word_addr[port].push_back(address);
          case_word_value[port].push_back(DW'(parse_number(tokens[3], 1'b1, ok)));
          ok_all &= ok;
        end
      end else if (tokens[0] == "start" && tokens.size() == 2) begin
        ctrl = parse_number(tokens[1], 1'b1, ok);
        ok_all &= ok && ctrl[0];
        starts++;
      end else begin
        ok_all = 1'b0;
      end
      if (!ok_all) $fatal(1, "case %s.case line %0d: unparsed line '%s'", path, line_number, line);
    end
    $fclose(fd);
    if (starts != 1) $fatal(1, "case %s: %0d start lines, expected one", path, starts);

    // run policy
    exp_active = 1'b0;
    reset_block(1'b0, 1);
    foreach (reg_offsets[i]) begin
      logic error;
      apb_write_error(reg_offsets[i], reg_values[i], error);
    end
    first_hold = holds.size();
    clear_events();
    if (case_content) take_case_content();
    apb_write(AST_REG_CTRL, ctrl);
    forever begin
      apb_read(AST_REG_STATUS, status);
      if (st_done(status) && !st_busy(status)) break;
      if (status[3]) begin
        drain_fifo();
        emit("stop");
        apb_write(AST_REG_CTRL, (ctrl & 32'h70) | 32'h4);
      end else if (status[4]) begin
        drain_fifo();
        emit("stop");
      end
    end
    drain_fifo();
    apb_read(AST_REG_STATUS, status);
    apb_read(AST_REG_UNTESTED, untested);
    emit($sformatf("end %0d %0h %0d %0d", status[2], untested[7:0], status[5], status[11:8]));
    if (ctrl[5:4] == AST_MODE_NORMAL) begin
      for (int i = first_hold; i < holds.size(); i++) begin
        if (holds[i].granted)
          emit($sformatf("cycles %0d %0d", holds[i].group, holds[i].r - holds[i].g));
      end
    end
    emit_feature_lines(ctrl, status);
    if ($test$plusargs("events")) check_case_events(path);
    if (case_content) check_case_content(path);
    if (exp_index != exp_lines.size())
      fail($sformatf(
           "case %s: expected file has %0d more lines from line %0d ('%s')",
           case_name,
           exp_lines.size() - exp_index,
           exp_line_numbers[exp_index],
           exp_lines[exp_index]
           ));
  endtask

  `include "tb_top_features.svh"
  `include "tb_top_runctl.svh"
  `include "tb_top_cover.svh"
  `include "tb_top_xstart.svh"
  `include "tb_top_startcheck.svh"
  `include "tb_top_events.svh"

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  task automatic finish_test();
    repeat (4) @(posedge clk);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", error_count);
    end
  endtask

  initial begin
    string test_name;
    string path;
    int    order;
    int    lat;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("tck_half=%d", tck_half));
    if ($test$plusargs("tdr")) bus_via_tdr = 1'b1;
    #1 rst_n = 1'b0;
    #30;
    trst_n = 1'b1;
    @(posedge clk);
    if ($value$plusargs("case=%s", path)) begin
      run_case(path);
    end else if ($value$plusargs("test=%s", test_name)) begin
      $display("test %s on cluster %0d", test_name, CLUSTER);
      if (test_name.len() == 10 && test_name.substr(0, 6) == "cycles_")
        test_cycles(test_name.getc(7) - "0", test_name.getc(9) - "0");
      else if (test_name == "pause_1") test_pause(1);
      else if (test_name == "pause_2") test_pause(2);
      else if (test_name == "pause_big") test_pause(5000);
      else if (test_name == "abort_mid") test_abort_mid();
      else if (test_name == "refusals") test_refusals();
      else if (test_name == "func_mid") test_func_mid();
      else if (test_name == "stale_ack") test_stale_ack();
      else if (test_name == "pass_timeout") test_pass_timeout();
      else if (test_name == "reset_mid") test_reset_mid();
      else if (test_name == "reset_known") test_reset_known();
      else if (test_name.substr(0, 2) == "por") test_por();
      else if (test_name == "random_init") test_random_init();
      else if (test_name == "bypass") test_bypass();
      else if (is_feature_test(test_name)) run_feature_test(test_name);
      else if (is_runctl_test(test_name)) run_runctl_test(test_name);
      else if (is_cover_test(test_name)) run_cover_test(test_name);
      else if (is_startcheck_test(test_name)) run_startcheck_test(test_name);
      else $fatal(1, "unknown test %s", test_name);
    end else begin
      $fatal(1, "neither +test nor +case given");
    end
    finish_test();
  end

endmodule
