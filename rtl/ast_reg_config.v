// ============================================================================
// ast_reg_config.v : configuration registers and program check
// ============================================================================

module ast_reg_config #(
    parameter integer NUM_PORTS = 1,
    parameter PORT_WORDS = {8{17'd16}},
    parameter PORT_CMUX = {8{6'd1}},
    parameter PORT_GROUP = {8{3'd0}}
) (
    clk,
    rst_n,
    bus_valid,
    bus_write,
    bus_wdata,
    bus_strb,
    sel_port_en,
    sel_timeout,
    sel_pause0,
    sel_pause1,
    sel_loop0,
    sel_loop1,
    sel_mask0,
    sel_mask1,
    sel_mask2,
    sel_seed,
    sel_io_select,
    sel_tr_ctrl,
    sel_tr_base,
    sel_order,
    order_index,
    write_entry,
    write_entry_bytes,
    config_blocked,
    tr_advance,
    cfg_order,
    cfg_loop0_first,
    cfg_loop0_count,
    cfg_loop1_first,
    cfg_loop1_count,
    cfg_pause0,
    cfg_pause1,
    cfg_port_en,
    cfg_grant_timeout,
    cfg_mask,
    cfg_seed,
    cfg_io_select,
    cfg_tr_port,
    cfg_tr_size,
    cfg_tr_base,
    config_rdata,
    check_err_base,
    check_err_base_tr,
    check_rerun_ok,
    check_transp_ok,
    check_tr_size_ok
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam integer FILE_W = AST_ORDER_DEPTH * AST_ENTRY_BITS;

  // LOOP0 and LOOP1 fields
  localparam integer LOOP_FIRST_LSB = 0;
  localparam integer LOOP_COUNT_LSB = 8;
  localparam integer LOOP0_FIRST_W = 3;
  localparam integer LOOP0_COUNT_W = 4;
  localparam integer LOOP1_FIRST_W = 5;
  localparam integer LOOP1_COUNT_W = 5;
  localparam integer MASK_HIGH_W = AST_DATA_W - 2 * AST_REG_W;

  // transparent registers
  localparam integer TR_PORT_LSB = 0;
  localparam integer TR_SIZE_LSB = 4;
  localparam integer TR_SIZE_W = 3;
  localparam integer TR_SIZE_MIN_LOG2 = 4;
  localparam [TR_SIZE_W:0] TR_SIZE_SHIFT0 = TR_SIZE_MIN_LOG2[TR_SIZE_W:0];

  // ports that exist in this cluster
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;

  // implemented bits
  localparam [AST_REG_W-1:0] PORT_EN_BITS = {{(AST_REG_W - AST_MAX_PORTS) {1'b0}}, EXIST_PORTS};
  localparam [AST_REG_W-1:0] LOOP0_BITS = 32'h0000_0F07;
  localparam [AST_REG_W-1:0] LOOP1_BITS = 32'h0000_1F1F;
  localparam [AST_REG_W-1:0] MASK2_BITS = 32'h0000_00FF;
  localparam [AST_REG_W-1:0] SEED_BITS = 32'h0000_FFFF;
  localparam [AST_REG_W-1:0] IO_SELECT_BITS = 32'h0000_0007;
  localparam [AST_REG_W-1:0] TR_CTRL_BITS = 32'h0000_0077;
  localparam [AST_REG_W-1:0] TR_BASE_BITS = 32'h0000_FFFF;

  // reset values
  localparam [AST_REG_W-1:0] LOOP_RST = 32'h0000_0100;
  localparam [AST_REG_W-1:0] SEED_RST = {16'h0000, AST_SEED_RST};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register bus
  input wire bus_valid;
  input wire bus_write;
  input wire [AST_REG_W-1:0] bus_wdata;
  input wire [AST_STRB_W-1:0] bus_strb;
  input wire sel_port_en;
  input wire sel_timeout;
  input wire sel_pause0;
  input wire sel_pause1;
  input wire sel_loop0;
  input wire sel_loop1;
  input wire sel_mask0;
  input wire sel_mask1;
  input wire sel_mask2;
  input wire sel_seed;
  input wire sel_io_select;
  input wire sel_tr_ctrl;
  input wire sel_tr_base;
  input wire sel_order;
  input wire [AST_ENTRY_W-1:0] order_index;
  input wire [AST_ORDER_DEPTH-1:0] write_entry;
  input wire [AST_ORDER_DEPTH*AST_STRB_W-1:0] write_entry_bytes;
  input wire config_blocked;
  input wire tr_advance;

  // configuration
  output wire [FILE_W-1:0] cfg_order;
  output wire [LOOP0_FIRST_W-1:0] cfg_loop0_first;
  output wire [LOOP0_COUNT_W-1:0] cfg_loop0_count;
  output wire [LOOP1_FIRST_W-1:0] cfg_loop1_first;
  output wire [LOOP1_COUNT_W-1:0] cfg_loop1_count;
  output wire [AST_REG_W-1:0] cfg_pause0;
  output wire [AST_REG_W-1:0] cfg_pause1;
  output wire [AST_MAX_PORTS-1:0] cfg_port_en;
  output wire [AST_REG_W-1:0] cfg_grant_timeout;
  output wire [AST_DATA_W-1:0] cfg_mask;
  output wire [AST_ADDR_W-1:0] cfg_seed;
  output wire [AST_PORT_W-1:0] cfg_io_select;
  output wire [AST_PORT_W-1:0] cfg_tr_port;
  output wire [TR_SIZE_W-1:0] cfg_tr_size;
  output wire [AST_ADDR_W-1:0] cfg_tr_base;
  output reg [AST_REG_W-1:0] config_rdata;

  // program check
  output wire [AST_ERR_W-1:0] check_err_base;
  output wire [AST_ERR_W-1:0] check_err_base_tr;
  output wire check_rerun_ok;
  output wire check_transp_ok;
  output wire check_tr_size_ok;

  // ==========================================================================
  // Byte merge
  // ==========================================================================
  function [AST_REG_W-1:0] merge_bytes;
    input [AST_REG_W-1:0] old_value;
    input [AST_REG_W-1:0] new_value;
    input [AST_STRB_W-1:0] strb;
    integer byte_index;
    begin
      merge_bytes = old_value;
      for (byte_index = 0; byte_index < AST_STRB_W; byte_index = byte_index + 1) begin
        if (strb[byte_index]) merge_bytes[byte_index*8+:8] = new_value[byte_index*8+:8];
      end
    end
  endfunction

  // A configuration write while busy or while a start is pending is refused.
  // The next-state values ignore that, and the refusal and bus_valid are
  // applied only at the register enables.
  wire config_load = bus_valid & ~config_blocked;

  // ==========================================================================
  // Transparent slice
  // ==========================================================================
  reg [AST_REG_W-1:0] io_select_q;
  reg [AST_REG_W-1:0] tr_ctrl_q;
  reg [AST_REG_W-1:0] tr_base_q;

  // The slice base keeps the bits written, and the bits below S are masked
  // wherever it is used or read. After a run it moves to the next slice and
  // returns to 0 when that slice would not fit below WORDS.
  wire [TR_SIZE_W-1:0] tr_size = tr_ctrl_q[TR_SIZE_LSB+:TR_SIZE_W];
  wire [AST_PORT_W-1:0] tr_port = tr_ctrl_q[TR_PORT_LSB+:AST_PORT_W];
  wire [AST_WORDS_W-1:0] tr_words = {{(AST_WORDS_W - 1) {1'b0}}, 1'b1} << ({1'b0, tr_size} + TR_SIZE_SHIFT0);
  wire [AST_ADDR_W-1:0] tr_low_mask = tr_words[AST_ADDR_W-1:0] - 1'b1;
  wire [AST_ADDR_W-1:0] tr_base_value = tr_base_q[AST_ADDR_W-1:0] & ~tr_low_mask;
  wire [AST_WORDS_W:0] tr_base_next_end = {2'b00, tr_base_value} + {tr_words, 1'b0};

  reg [AST_WORDS_W-1:0] port_words;
  integer word_port;

  always @(*) begin
    port_words = {AST_WORDS_W{1'b0}};
    for (word_port = 0; word_port < NUM_PORTS; word_port = word_port + 1) begin
      if (tr_port == word_port[AST_PORT_W-1:0])
        port_words = PORT_WORDS[word_port*AST_WORDS_W+:AST_WORDS_W];
    end
  end

  wire [AST_REG_W-1:0] tr_base_advanced =
      (tr_base_next_end > {1'b0, port_words}) ? {AST_REG_W{1'b0}} :
      {{(AST_REG_W - AST_ADDR_W) {1'b0}}, tr_base_value + tr_words[AST_ADDR_W-1:0]};

  assign cfg_io_select = io_select_q[AST_PORT_W-1:0];
  assign cfg_tr_port   = tr_port;
  assign cfg_tr_size   = tr_size;
  assign cfg_tr_base   = tr_base_value;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  reg [AST_REG_W-1:0] port_en_q;
  reg [AST_REG_W-1:0] timeout_q;
  reg [AST_REG_W-1:0] pause0_q;
  reg [AST_REG_W-1:0] pause1_q;
  reg [AST_REG_W-1:0] loop0_q;
  reg [AST_REG_W-1:0] loop1_q;
  reg [AST_REG_W-1:0] mask0_q;
  reg [AST_REG_W-1:0] mask1_q;
  reg [AST_REG_W-1:0] mask2_q;
  reg [AST_REG_W-1:0] seed_q;

  reg [AST_REG_W-1:0] port_en_next;
  reg [AST_REG_W-1:0] timeout_next;
  reg [AST_REG_W-1:0] pause0_next;
  reg [AST_REG_W-1:0] pause1_next;
  reg [AST_REG_W-1:0] loop0_next;
  reg [AST_REG_W-1:0] loop1_next;
  reg [AST_REG_W-1:0] mask0_next;
  reg [AST_REG_W-1:0] mask1_next;
  reg [AST_REG_W-1:0] mask2_next;
  reg [AST_REG_W-1:0] seed_next;
  reg [AST_REG_W-1:0] io_select_next;
  reg [AST_REG_W-1:0] tr_ctrl_next;
  reg [AST_REG_W-1:0] tr_base_next;

  always @(*) begin
    port_en_next = port_en_q;
    timeout_next = timeout_q;
    pause0_next = pause0_q;
    pause1_next = pause1_q;
    loop0_next = loop0_q;
    loop1_next = loop1_q;
    mask0_next = mask0_q;
    mask1_next = mask1_q;
    mask2_next = mask2_q;
    seed_next = seed_q;
    io_select_next = io_select_q;
    tr_ctrl_next = tr_ctrl_q;
    tr_base_next = tr_advance ? tr_base_advanced : tr_base_q;
    if (bus_write) begin
      if (sel_port_en) port_en_next = merge_bytes(port_en_q, bus_wdata, bus_strb) & PORT_EN_BITS;
      if (sel_timeout) timeout_next = merge_bytes(timeout_q, bus_wdata, bus_strb);
      if (sel_pause0) pause0_next = merge_bytes(pause0_q, bus_wdata, bus_strb);
      if (sel_pause1) pause1_next = merge_bytes(pause1_q, bus_wdata, bus_strb);
      if (sel_loop0) loop0_next = merge_bytes(loop0_q, bus_wdata, bus_strb) & LOOP0_BITS;
      if (sel_loop1) loop1_next = merge_bytes(loop1_q, bus_wdata, bus_strb) & LOOP1_BITS;
      if (sel_mask0) mask0_next = merge_bytes(mask0_q, bus_wdata, bus_strb);
      if (sel_mask1) mask1_next = merge_bytes(mask1_q, bus_wdata, bus_strb);
      if (sel_mask2) mask2_next = merge_bytes(mask2_q, bus_wdata, bus_strb) & MASK2_BITS;
      if (sel_seed) seed_next = merge_bytes(seed_q, bus_wdata, bus_strb) & SEED_BITS;
      if (sel_io_select)
        io_select_next = merge_bytes(io_select_q, bus_wdata, bus_strb) & IO_SELECT_BITS;
      if (sel_tr_ctrl) tr_ctrl_next = merge_bytes(tr_ctrl_q, bus_wdata, bus_strb) & TR_CTRL_BITS;
      if (sel_tr_base) tr_base_next = merge_bytes(tr_base_q, bus_wdata, bus_strb) & TR_BASE_BITS;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= PORT_EN_BITS;
      timeout_q <= AST_GRANT_TIMEOUT_RST;
      pause0_q  <= AST_PAUSE_RST;
      pause1_q  <= AST_PAUSE_RST;
      loop0_q   <= LOOP_RST;
      loop1_q   <= LOOP_RST;
      mask0_q   <= {AST_REG_W{1'b0}};
      mask1_q   <= {AST_REG_W{1'b0}};
      mask2_q   <= {AST_REG_W{1'b0}};
      seed_q    <= SEED_RST;
      io_select_q <= {AST_REG_W{1'b0}};
      tr_ctrl_q   <= {AST_REG_W{1'b0}};
      tr_base_q   <= {AST_REG_W{1'b0}};
    end else if (config_load) begin
      port_en_q <= port_en_next;
      timeout_q <= timeout_next;
      pause0_q  <= pause0_next;
      pause1_q  <= pause1_next;
      loop0_q   <= loop0_next;
      loop1_q   <= loop1_next;
      mask0_q   <= mask0_next;
      mask1_q   <= mask1_next;
      mask2_q   <= mask2_next;
      seed_q    <= seed_next;
      io_select_q <= io_select_next;
      tr_ctrl_q   <= tr_ctrl_next;
      tr_base_q   <= tr_base_next;
    end else if (tr_advance) begin
      tr_base_q <= tr_base_advanced;
    end
  end

  // order file
  ast_order_file u_order_file (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (config_load),
      .wr_entry(write_entry),
      .wr_bytes(write_entry_bytes),
      .wr_data (bus_wdata),
      .entries (cfg_order)
  );

  assign cfg_port_en       = port_en_q[AST_MAX_PORTS-1:0];
  assign cfg_grant_timeout = timeout_q;
  assign cfg_pause0        = pause0_q;
  assign cfg_pause1        = pause1_q;
  assign cfg_loop0_first   = loop0_q[LOOP_FIRST_LSB+:LOOP0_FIRST_W];
  assign cfg_loop0_count   = loop0_q[LOOP_COUNT_LSB+:LOOP0_COUNT_W];
  assign cfg_loop1_first   = loop1_q[LOOP_FIRST_LSB+:LOOP1_FIRST_W];
  assign cfg_loop1_count   = loop1_q[LOOP_COUNT_LSB+:LOOP1_COUNT_W];
  assign cfg_mask          = {mask2_q[MASK_HIGH_W-1:0], mask1_q, mask0_q};
  assign cfg_seed          = seed_q[AST_ADDR_W-1:0];

  // ==========================================================================
  // Read data
  // ==========================================================================
  always @(*) begin
    config_rdata = {AST_REG_W{1'b0}};
    if (sel_port_en) config_rdata = port_en_q;
    if (sel_timeout) config_rdata = timeout_q;
    if (sel_pause0) config_rdata = pause0_q;
    if (sel_pause1) config_rdata = pause1_q;
    if (sel_loop0) config_rdata = loop0_q;
    if (sel_loop1) config_rdata = loop1_q;
    if (sel_mask0) config_rdata = mask0_q;
    if (sel_mask1) config_rdata = mask1_q;
    if (sel_mask2) config_rdata = mask2_q;
    if (sel_seed) config_rdata = seed_q;
    if (sel_order) config_rdata = cfg_order[order_index*AST_ENTRY_BITS+:AST_ENTRY_BITS];
    if (sel_io_select) config_rdata = io_select_q;
    if (sel_tr_ctrl) config_rdata = tr_ctrl_q;
    if (sel_tr_base) config_rdata = {{(AST_REG_W - AST_ADDR_W) {1'b0}}, tr_base_value};
  end

  // ==========================================================================
  // Program check
  // ==========================================================================
  // The check runs on the registered configuration in two stages, so the
  // check of a write at edge w is complete after edge w + 2. The command
  // logic holds any start until then.
  ast_prog_check #(
      .NUM_PORTS (NUM_PORTS),
      .PORT_WORDS(PORT_WORDS),
      .PORT_CMUX (PORT_CMUX),
      .PORT_GROUP(PORT_GROUP)
  ) u_prog_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (cfg_order),
      .loop0_first(cfg_loop0_first),
      .loop0_count(cfg_loop0_count),
      .loop1_first(cfg_loop1_first),
      .loop1_count(cfg_loop1_count),
      .pause0     (cfg_pause0),
      .pause1     (cfg_pause1),
      .port_en    (cfg_port_en),
      .tr_port    (tr_port),
      .tr_size    (tr_size),
      .tr_base    (tr_base_value),
      .err_base   (check_err_base),
      .err_base_tr(check_err_base_tr),
      .rerun_ok   (check_rerun_ok),
      .transp_ok  (check_transp_ok),
      .tr_size_ok (check_tr_size_ok)
  );

endmodule
