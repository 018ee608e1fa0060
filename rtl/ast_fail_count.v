// ============================================================================
// ast_fail_count.v : failing read, row and per-bit counters
// ============================================================================

module ast_fail_count (
    clk,
    rst_n,
    run_mode,
    pass_start,
    count_clear,
    io_select,
    grp_cmux_log2,
    fail_ports_ks,
    fail_bits_ks,
    tag_addr_ks,
    tag_entry_ks,
    tag_loop0_ks,
    tag_loop1_ks,
    stored_ports_fs,
    fail_total,
    fail_rows,
    io_count
);

  `include "ast_defs.vh"

  localparam integer PORTS_DATA_W = AST_MAX_PORTS * AST_DATA_W;
  localparam integer TOTAL_W = 32;
  localparam integer IO_W = 16;
  localparam integer ELEM_W = AST_ENTRY_W + AST_LOOP0_W + AST_LOOP1_W;
  localparam [TOTAL_W-1:0] TOTAL_MAX = {TOTAL_W{1'b1}};
  localparam [IO_W-1:0] IO_MAX = {IO_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [1:0] run_mode;
  input wire pass_start;
  input wire count_clear;
  input wire [AST_PORT_W-1:0] io_select;
  input wire [AST_CMUX_LOG2_W-1:0] grp_cmux_log2;

  // stage K records
  input wire [AST_MAX_PORTS-1:0] fail_ports_ks;
  input wire [PORTS_DATA_W-1:0] fail_bits_ks;
  input wire [AST_ADDR_W-1:0] tag_addr_ks;
  input wire [AST_ENTRY_W-1:0] tag_entry_ks;
  input wire [AST_LOOP0_W-1:0] tag_loop0_ks;
  input wire [AST_LOOP1_W-1:0] tag_loop1_ks;

  // FIFO outcome of the same records at stage F
  input wire [AST_MAX_PORTS-1:0] stored_ports_fs;

  output reg [AST_MAX_PORTS*TOTAL_W-1:0] fail_total;
  output reg [AST_MAX_PORTS*TOTAL_W-1:0] fail_rows;
  output reg [AST_DATA_W*IO_W-1:0] io_count;

  // ==========================================================================
  // Stage F record
  // ==========================================================================
  // The record is held beside stored_ports_fs, which the FIFO registers at
  // the same edge, and the counters load one edge later. A clear at the
  // stage F edge drops the record, so the clear still wins.
  reg [AST_MAX_PORTS-1:0] fail_fs;
  reg [AST_ADDR_W-1:0] row_fs;
  reg [ELEM_W-1:0] elem_fs;
  reg [AST_DATA_W-1:0] io_bits_fs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_fs    <= {AST_MAX_PORTS{1'b0}};
      row_fs     <= {AST_ADDR_W{1'b0}};
      elem_fs    <= {ELEM_W{1'b0}};
      io_bits_fs <= {AST_DATA_W{1'b0}};
    end else begin
      fail_fs <= count_clear ? {AST_MAX_PORTS{1'b0}} : fail_ports_ks;
      if (|fail_ports_ks) begin
        row_fs     <= tag_addr_ks >> grp_cmux_log2;
        elem_fs    <= {tag_entry_ks, tag_loop0_ks, tag_loop1_ks};
        io_bits_fs <= fail_bits_ks[io_select*AST_DATA_W+:AST_DATA_W];
      end
    end
  end

  // ==========================================================================
  // Counted records
  // ==========================================================================
  // Only stored records count outside normal mode, so a rerun never counts a
  // read twice.
  wire [AST_MAX_PORTS-1:0] counted = fail_fs &
      ((run_mode == AST_MODE_NORMAL) ? {AST_MAX_PORTS{1'b1}} : stored_ports_fs);

  // ==========================================================================
  // Previous failing row
  // ==========================================================================
  // Element instances never repeat within a pass, so a tag that differs from
  // the last failing one starts a new element for every port.
  reg [ELEM_W-1:0] elem_last;
  reg elem_seen;
  reg [AST_MAX_PORTS-1:0] prev_valid;
  reg [AST_MAX_PORTS*AST_ADDR_W-1:0] prev_row;

  wire any_fail_fs = |fail_fs;
  wire new_elem = !elem_seen || (elem_last != elem_fs);

  reg [AST_MAX_PORTS-1:0] new_row;
  integer port;

  always @(*) begin
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
      new_row[port] = new_elem || !prev_valid[port] ||
          (prev_row[port*AST_ADDR_W+:AST_ADDR_W] != row_fs);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_last  <= {ELEM_W{1'b0}};
      elem_seen  <= 1'b0;
      prev_valid <= {AST_MAX_PORTS{1'b0}};
      prev_row   <= {(AST_MAX_PORTS * AST_ADDR_W) {1'b0}};
    end else if (pass_start) begin
      elem_seen  <= 1'b0;
      prev_valid <= {AST_MAX_PORTS{1'b0}};
    end else if (any_fail_fs) begin
      elem_last <= elem_fs;
      elem_seen <= 1'b1;
      for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
        if (fail_fs[port]) begin
          prev_valid[port] <= 1'b1;
          prev_row[port*AST_ADDR_W+:AST_ADDR_W] <= row_fs;
        end else if (new_elem) begin
          prev_valid[port] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Saturating counters
  // ==========================================================================
  integer bit_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_total <= {(AST_MAX_PORTS * TOTAL_W) {1'b0}};
      fail_rows  <= {(AST_MAX_PORTS * TOTAL_W) {1'b0}};
      io_count   <= {(AST_DATA_W * IO_W) {1'b0}};
    end else if (count_clear) begin
      fail_total <= {(AST_MAX_PORTS * TOTAL_W) {1'b0}};
      fail_rows  <= {(AST_MAX_PORTS * TOTAL_W) {1'b0}};
      io_count   <= {(AST_DATA_W * IO_W) {1'b0}};
    end else begin
      for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
        if (counted[port] && fail_total[port*TOTAL_W+:TOTAL_W] != TOTAL_MAX)
          fail_total[port*TOTAL_W+:TOTAL_W] <= fail_total[port*TOTAL_W+:TOTAL_W] + 1'b1;
        if (counted[port] && new_row[port] && fail_rows[port*TOTAL_W+:TOTAL_W] != TOTAL_MAX)
          fail_rows[port*TOTAL_W+:TOTAL_W] <= fail_rows[port*TOTAL_W+:TOTAL_W] + 1'b1;
      end
      for (bit_index = 0; bit_index < AST_DATA_W; bit_index = bit_index + 1) begin
        if (counted[io_select] && io_bits_fs[bit_index] && io_count[bit_index*IO_W+:IO_W] != IO_MAX)
          io_count[bit_index*IO_W+:IO_W] <= io_count[bit_index*IO_W+:IO_W] + 1'b1;
      end
    end
  end

endmodule
