// ============================================================================
// fv_stc_env.svh : controller instance, reset and APB assumptions
// ============================================================================
// Included in the body of each controller proof harness, after its CONFIG
// parameter and the defs and cfg includes.

  localparam integer NE = AST_STC_NE;
  localparam integer G = AST_STC_G;
  localparam integer ACCEPT = AST_STC_ACCEPT;

  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire [NE-1:0] eng_start;
  wire        sys_release;
  wire        sys_hold_req;
  wire        done;
  wire        pass;
  wire        fault_crit;
  wire        fault_noncrit;
  wire        irq;

  ast_stc #(
      .CONFIG(CONFIG)
  ) u_stc (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .por_go       (por_go),
      .eng_start    (eng_start),
      .eng_done     (eng_done[NE-1:0]),
      .eng_pass     (eng_pass[NE-1:0]),
      .sys_release  (sys_release),
      .sys_hold_req (sys_hold_req),
      .sys_hold_ack (sys_hold_ack),
      .done         (done),
      .pass         (pass),
      .fault_crit   (fault_crit),
      .fault_noncrit(fault_noncrit),
      .irq          (irq)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The block starts in reset. Later resets are free. live is high in the
  // cycles in which the block is out of reset, the synchronized reset
  // included.
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  wire live = started && rst_n && pready;

  // ==========================================================================
  // APB master
  // ==========================================================================
  // A transfer is a setup cycle and an access cycle with the same address,
  // direction, data and strobes. The access cycle holds while pready is low.
  reg        setup_q;
  reg        wait_q;
  reg        write_q;
  reg [ 7:0] addr_q;
  reg [31:0] wdata_q;
  reg [ 3:0] strb_q;

  always @(posedge clk) begin
    setup_q <= psel && !penable;
    wait_q  <= psel && penable && !pready;
    write_q <= pwrite;
    addr_q  <= paddr;
    wdata_q <= pwdata;
    strb_q  <= pstrb;
  end

  always @(*) begin
    if (started && (setup_q || wait_q)) begin
      assume (psel && penable);
      assume (pwrite == write_q && paddr == addr_q && pwdata == wdata_q && pstrb == strb_q);
    end else begin
      assume (!penable);
    end
  end

  // ==========================================================================
  // Seen inputs
  // ==========================================================================
  // Two flops on the block's synchronized reset (pready) give the values
  // seen at each edge: A for sys_hold_ack and the level of por_go.
  reg [1:0] ack_sync_q;
  reg [1:0] por_sync_q;
  reg       ack_prev_q;
  reg       por_prev_q;

  wire a_now = ack_sync_q[1];
  wire a_rise = a_now && !ack_prev_q;

  always @(posedge clk or negedge pready) begin
    if (!pready) begin
      ack_sync_q <= 2'b00;
      por_sync_q <= 2'b00;
      ack_prev_q <= 1'b0;
      por_prev_q <= 1'b0;
    end else begin
      ack_sync_q <= {ack_sync_q[0], sys_hold_ack};
      por_sync_q <= {por_sync_q[0], por_go};
      ack_prev_q <= a_now;
      por_prev_q <= por_prev_q || por_sync_q[1];
    end
  end
