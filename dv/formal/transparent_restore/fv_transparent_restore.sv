// ============================================================================
// fv_transparent_restore.sv : formal harness, transparent run restores memory
// ============================================================================

module fv_transparent_restore #(
    parameter integer CLUSTER = 5,
    parameter integer PROGRAM_ENTRIES = 3,
    parameter integer WIDTH_LIMIT = 72
) (
    input logic clk,
    input logic rst_n
);

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  localparam integer WORDS = AST_PORT_WORDS[AST_CFG_WORDS_W-1:0];
  localparam integer PORT_WIDTH = AST_PORT_WIDTH[AST_CFG_WIDTH_W-1:0];
  localparam integer WIDTH = (PORT_WIDTH < WIDTH_LIMIT) ? PORT_WIDTH : WIDTH_LIMIT;
  localparam integer LAT = AST_PORT_LAT[AST_CFG_LAT_W-1:0];
  localparam integer ADDR_BITS = $clog2(WORDS);
  localparam integer MEM_W = WORDS * WIDTH;
  localparam integer GO_CYCLE = 3;

  // Every two-op element of transparent form inverts the content, so an odd
  // program length leaves one element with a single read.
  localparam integer MAX_K = 2 * PROGRAM_ENTRIES - (PROGRAM_ENTRIES % 2);
  localparam integer MAX_WINDOW = (MAX_K + 1) * WORDS + LAT + 4;

  // With the job's two entries the longest run ends at step 48, so the job
  // depth is 49. Three entries would end at step 56.
  localparam integer END_STEP = GO_CYCLE + MAX_WINDOW;
  localparam [31:0] END_ENTRY = 32'hC000_0000;

  // ==========================================================================
  // Free program and content
  // ==========================================================================
  // registers without a reset or initial value that hold their value, so the
  // solver picks them once at step 0
  logic [PROGRAM_ENTRIES*32-1:0] entries;
  logic [MEM_W-1:0] initial_content;

  always_ff @(posedge clk) begin
    entries         <= entries;
    initial_content <= initial_content;
  end

  wire [511:0] cfg_order = {{(16 - PROGRAM_ENTRIES) {END_ENTRY}}, entries};

  logic [3:0] err_base;
  logic [3:0] err_base_tr;
  logic rerun_ok;
  logic transp_ok;
  logic tr_size_ok;

  ast_prog_check #(
      .NUM_PORTS (AST_NUM_PORTS),
      .PORT_WORDS(AST_PORT_WORDS),
      .PORT_CMUX (AST_PORT_CMUX),
      .PORT_GROUP(AST_PORT_GROUP)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (cfg_order),
      .loop0_first(3'd0),
      .loop0_count(4'd1),
      .loop1_first(5'd0),
      .loop1_count(5'd1),
      .pause0     (32'd1),
      .pause1     (32'd1),
      .port_en    (8'h01),
      .tr_port    (3'd0),
      .tr_size    (3'd0),
      .tr_base    (16'd0),
      .err_base   (err_base),
      .err_base_tr(err_base_tr),
      .rerun_ok   (rerun_ok),
      .transp_ok  (transp_ok),
      .tr_size_ok (tr_size_ok)
  );

  // A program the start check accepts (assumed below, once the check is
  // complete). The automaton order needs at least four cells, so the
  // eight-word slice takes orders 0, 2 and 4.
  wire [2:0] first_order = entries[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];

  always_comb begin
    a_order_defined : assume (first_order != AST_ORD_CA);
  end

  // ==========================================================================
  // Reset and start
  // ==========================================================================
  logic [7:0] cycle;
  logic started;

  always_ff @(posedge clk) begin
    if (!started) started <= 1'b1;
    if (cycle != 8'hFF) cycle <= cycle + 1'b1;
  end

  initial begin
    started = 1'b0;
    cycle   = 8'd0;
  end

  always_comb begin
    if (!started)
      a_start_in_reset :
      assume (!rst_n);
      else a_reset_once : assume (rst_n);
  end

  wire tr_go = (cycle == GO_CYCLE);

  // The check registers hold the check of the program two edges out of
  // reset, so the program is constrained from the start cycle on.
  always_comb begin
    if (cycle >= GO_CYCLE) a_program_accepted : assume (transp_ok && err_base_tr == AST_ERR_NONE);
  end

  // ==========================================================================
  // Engine, collar and memory
  // ==========================================================================
  logic tr_valid_is;
  logic tr_read_is;
  logic [AST_ADDR_W-1:0] tr_addr_is;
  logic [AST_DATA_W-1:0] tr_wdata_is;
  logic [AST_DATA_W-1:0] tr_wmask_is;
  logic tr_busy;
  logic tr_end;
  logic tr_fail_ks;
  logic [AST_DATA_W-1:0] tr_bits_ks;
  logic [AST_ENTRY_W-1:0] tr_entry_ks;
  logic [AST_OPNUM_W-1:0] tr_num_ks;
  logic [AST_DATA_W-1:0] misr_state;
  logic [15:0] tr_window;
  logic tr_mismatch;
  logic [AST_DATA_W-1:0] cap_data_cs;
  logic test_mode;

  localparam [AST_DATA_W-1:0] WIDTH_MASK = {AST_DATA_W{1'b1}} >> (AST_DATA_W - WIDTH);

  ast_transparent u_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .run_start  (1'b0),
      .tr_go      (tr_go),
      .cfg_order  (cfg_order),
      .slice_log2 (4'(ADDR_BITS)),
      .slice_base (16'd0),
      .grp_lat    (2'(LAT)),
      .width_mask (WIDTH_MASK),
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

  logic mem_req;
  logic mem_we;
  logic [AST_ADDR_W-1:0] mem_addr;
  logic [AST_DATA_W-1:0] mem_wdata;
  logic [AST_DATA_W-1:0] mem_wmask;
  logic [AST_DATA_W-1:0] mem_rdata;
  logic [AST_DATA_W-1:0] func_rdata;
  logic blocked;

  ast_collar #(
      .WIDTH    (WIDTH),
      .LAT      (LAT),
      .GROUP_LAT(LAT)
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
      .func_addr  ({AST_ADDR_W{1'b0}}),
      .func_wdata ({AST_DATA_W{1'b0}}),
      .func_wmask ({AST_DATA_W{1'b0}}),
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

  // test mode from the grant edge to the release edge, as the sequencer's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) test_mode <= 1'b0;
    else if (tr_go) test_mode <= 1'b1;
    else if (tr_end) test_mode <= 1'b0;
  end

  // memory of latency 1 holding the free content from reset
  logic [MEM_W-1:0] content;
  logic [WIDTH-1:0] read_q;
  wire [ADDR_BITS-1:0] word = mem_addr[ADDR_BITS-1:0];
  wire [WIDTH-1:0] write_word = (content[word*WIDTH+:WIDTH] & ~mem_wmask[WIDTH-1:0]) |
      (mem_wdata[WIDTH-1:0] & mem_wmask[WIDTH-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      content <= initial_content;
    end else if (mem_req && mem_we) begin
      content[word*WIDTH+:WIDTH] <= write_word;
    end
    if (mem_req && !mem_we) read_q <= content[word*WIDTH+:WIDTH];
  end

  assign mem_rdata = {{(AST_DATA_W - WIDTH) {1'b0}}, read_q};

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [7:0] since_go;
  logic ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_go <= 8'd0;
      ended    <= 1'b0;
    end else begin
      if (tr_busy && since_go != 8'hFF) since_go <= since_go + 1'b1;
      if (tr_end) ended <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && tr_end) a_restored : assert (content == initial_content);
    if (rst_n) a_window_bound : assert (since_go <= MAX_WINDOW);
    if (rst_n && cycle >= END_STEP) a_run_ended : assert (ended || tr_end);
    if (rst_n && tr_end) a_no_mismatch : assert (!tr_mismatch && !tr_fail_ks);
    if (rst_n) c_ended : cover (ended);
    if (rst_n) c_longest_run : cover (tr_end && cycle == END_STEP);
  end

endmodule
