// ============================================================================
// ast_reg_readout.v : register read data multiplexer
// ============================================================================

module ast_reg_readout #(
    parameter integer NUM_PORTS = 1,
    parameter integer CLUSTER   = 0
) (
    bus_valid,
    bus_write,
    bus_addr,
    bus_rdata,
    sel_id,
    sel_ctrl,
    sel_status,
    sel_untested,
    sel_blocked,
    sel_skip_lo,
    sel_skip_hi,
    sel_resume_lo,
    sel_resume_hi,
    sel_fail_info,
    sel_fail_addr,
    sel_fail_bits0,
    sel_fail_bits1,
    sel_fail_bits2,
    sel_fail_pos_lo,
    sel_fail_pos_hi,
    sel_fail_total,
    sel_fail_rows,
    sel_misr0,
    sel_misr1,
    sel_misr2,
    sel_tr_window,
    sel_tr_status,
    sel_io_count,
    config_rdata,
    mode_q,
    transp_q,
    blocked_q,
    st_busy,
    st_done,
    st_pass,
    st_stopped,
    st_wait_drain,
    st_aborted,
    st_fail_seen,
    st_timeout,
    st_err,
    st_group,
    st_untested,
    overflow,
    fifo_count,
    head_valid,
    head_port,
    head_addr,
    head_bits,
    head_entry,
    head_index,
    head_loop0,
    head_loop1,
    head_num,
    skip_pos,
    resume_pos,
    resume_valid,
    fail_total,
    fail_rows,
    io_count,
    misr_state,
    tr_window,
    tr_mismatch,
    st_tr_abort_held
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam integer WORD_LSB = 2;
  localparam integer CTRL_TRANSP_BIT = 6;

  // position and FIFO head fields
  localparam integer POS_NUM_LSB = AST_PORT_W;
  localparam integer REG_PORT_LSB = 8;
  localparam integer RESUME_VALID_BIT = 16;
  localparam integer INFO_ENTRY_LSB = 4;
  localparam integer INFO_INDEX_LSB = 8;
  localparam integer INFO_LOOP0_LSB = 12;
  localparam integer INFO_LOOP1_LSB = 16;
  localparam integer INFO_VALID_BIT = 31;
  localparam integer NUM_HIGH_W = AST_OPNUM_W - AST_REG_W;
  localparam integer MASK_HIGH_W = AST_DATA_W - 2 * AST_REG_W;

  // counter and transparent registers
  localparam integer TOTAL_W = 32;
  localparam integer IO_W = 16;
  localparam integer TR_WINDOW_W = 16;
  localparam integer IO_INDEX_W = 7;

  // ports that exist in this cluster
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;
  localparam integer PORTS_PAD_W = AST_REG_W - AST_MAX_PORTS;

  localparam [AST_REG_W-1:0] ID_VALUE = {AST_ID_TAG, CLUSTER[3:0], NUM_PORTS[3:0], AST_ID_VERSION};

  // ==========================================================================
  // Ports
  // ==========================================================================
  // register bus
  input wire bus_valid;
  input wire bus_write;
  // only the word index within a counter array is read here
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  // verilator lint_on UNUSEDSIGNAL
  output reg [AST_REG_W-1:0] bus_rdata;

  // selects
  input wire sel_id;
  input wire sel_ctrl;
  input wire sel_status;
  input wire sel_untested;
  input wire sel_blocked;
  input wire sel_skip_lo;
  input wire sel_skip_hi;
  input wire sel_resume_lo;
  input wire sel_resume_hi;
  input wire sel_fail_info;
  input wire sel_fail_addr;
  input wire sel_fail_bits0;
  input wire sel_fail_bits1;
  input wire sel_fail_bits2;
  input wire sel_fail_pos_lo;
  input wire sel_fail_pos_hi;
  input wire sel_fail_total;
  input wire sel_fail_rows;
  input wire sel_misr0;
  input wire sel_misr1;
  input wire sel_misr2;
  input wire sel_tr_window;
  input wire sel_tr_status;
  input wire sel_io_count;

  // register file
  input wire [AST_REG_W-1:0] config_rdata;
  input wire [1:0] mode_q;
  input wire transp_q;
  input wire [AST_MAX_PORTS-1:0] blocked_q;

  // sequencer status
  input wire st_busy;
  input wire st_done;
  input wire st_pass;
  input wire st_stopped;
  input wire st_wait_drain;
  input wire st_aborted;
  input wire st_fail_seen;
  input wire st_timeout;
  input wire [AST_ERR_W-1:0] st_err;
  input wire [AST_GROUP_W-1:0] st_group;
  input wire [AST_MAX_PORTS-1:0] st_untested;

  // fail FIFO
  input wire overflow;
  input wire [AST_FIFO_CNT_W-1:0] fifo_count;
  input wire head_valid;
  input wire [AST_PORT_W-1:0] head_port;
  input wire [AST_ADDR_W-1:0] head_addr;
  input wire [AST_DATA_W-1:0] head_bits;
  input wire [AST_ENTRY_W-1:0] head_entry;
  input wire [AST_OPIDX_W-1:0] head_index;
  input wire [AST_LOOP0_W-1:0] head_loop0;
  input wire [AST_LOOP1_W-1:0] head_loop1;
  input wire [AST_OPNUM_W-1:0] head_num;
  input wire [AST_POS_W-1:0] skip_pos;
  input wire [AST_POS_W-1:0] resume_pos;
  input wire resume_valid;

  // fail counters, MISR and transparent engine
  input wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_total;
  input wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_rows;
  input wire [AST_DATA_W*IO_W-1:0] io_count;
  input wire [AST_DATA_W-1:0] misr_state;
  input wire [TR_WINDOW_W-1:0] tr_window;
  input wire tr_mismatch;
  input wire st_tr_abort_held;

  // ==========================================================================
  // Field packing
  // ==========================================================================
  wire [AST_REG_W-1:0] status_value = {
    {(AST_REG_W - 16 - AST_FIFO_CNT_W) {1'b0}},
    fifo_count,
    st_timeout,
    st_group,
    st_err,
    st_fail_seen,
    st_aborted,
    overflow,
    st_wait_drain,
    st_stopped,
    st_pass,
    st_done,
    st_busy
  };

  reg [AST_REG_W-1:0] fail_info_value;

  always @(*) begin
    fail_info_value = {AST_REG_W{1'b0}};
    fail_info_value[0+:AST_PORT_W] = head_port;
    fail_info_value[INFO_ENTRY_LSB+:AST_ENTRY_W] = head_entry;
    fail_info_value[INFO_INDEX_LSB+:AST_OPIDX_W] = head_index;
    fail_info_value[INFO_LOOP0_LSB+:AST_LOOP0_W] = head_loop0;
    fail_info_value[INFO_LOOP1_LSB+:AST_LOOP1_W] = head_loop1;
    fail_info_value[INFO_VALID_BIT] = 1'b1;
  end

  function [AST_REG_W-1:0] position_high;
    input [NUM_HIGH_W-1:0] num_high;
    input [AST_PORT_W-1:0] port;
    input valid;
    begin
      position_high = {AST_REG_W{1'b0}};
      position_high[NUM_HIGH_W-1:0] = num_high;
      position_high[REG_PORT_LSB+:AST_PORT_W] = port;
      position_high[RESUME_VALID_BIT] = valid;
    end
  endfunction

  wire [AST_PORT_W-1:0] count_index = bus_addr[WORD_LSB+:AST_PORT_W];

  // IO_COUNT0 is word 128, so the counter index is the low word address bits
  wire [IO_INDEX_W-1:0] io_index = bus_addr[WORD_LSB+:IO_INDEX_W];

  // padded to every 7-bit index, so no read passes the end of the counters
  localparam integer IO_PAD_W = ((1 << IO_INDEX_W) - AST_DATA_W) * IO_W;
  wire [(1<<IO_INDEX_W)*IO_W-1:0] io_count_padded = {{IO_PAD_W{1'b0}}, io_count};

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  reg [AST_REG_W-1:0] head_value;
  reg [AST_REG_W-1:0] read_value;

  always @(*) begin
    head_value = {AST_REG_W{1'b0}};
    if (sel_fail_info) head_value = fail_info_value;
    if (sel_fail_addr) head_value = {{(AST_REG_W - AST_ADDR_W) {1'b0}}, head_addr};
    if (sel_fail_bits0) head_value = head_bits[0+:AST_REG_W];
    if (sel_fail_bits1) head_value = head_bits[AST_REG_W+:AST_REG_W];
    if (sel_fail_bits2)
      head_value = {{(AST_REG_W - MASK_HIGH_W) {1'b0}}, head_bits[AST_DATA_W-1:2*AST_REG_W]};
    if (sel_fail_pos_lo) head_value = head_num[0+:AST_REG_W];
    if (sel_fail_pos_hi)
      head_value = {{(AST_REG_W - NUM_HIGH_W) {1'b0}}, head_num[AST_OPNUM_W-1:AST_REG_W]};
    if (!head_valid) head_value = {AST_REG_W{1'b0}};
  end

  // The configuration registers come in as one value that is 0 unless one of
  // them is selected.
  always @(*) begin
    read_value = head_value | config_rdata;
    if (sel_id) read_value = ID_VALUE;
    if (sel_ctrl)
      read_value = {{(AST_REG_W - CTRL_TRANSP_BIT - 1) {1'b0}}, transp_q, mode_q, 4'b0000};
    if (sel_status) read_value = status_value;
    if (sel_untested) read_value = {{PORTS_PAD_W{1'b0}}, st_untested & EXIST_PORTS};
    if (sel_blocked) read_value = {{PORTS_PAD_W{1'b0}}, blocked_q};
    if (sel_skip_lo) read_value = skip_pos[POS_NUM_LSB+:AST_REG_W];
    if (sel_skip_hi)
      read_value = position_high(skip_pos[AST_POS_W-1-:NUM_HIGH_W], skip_pos[AST_PORT_W-1:0], 1'b0);
    if (sel_resume_lo) read_value = resume_pos[POS_NUM_LSB+:AST_REG_W];
    if (sel_resume_hi)
      read_value = position_high(
        resume_pos[AST_POS_W-1-:NUM_HIGH_W], resume_pos[AST_PORT_W-1:0], resume_valid
      );
    if (sel_fail_total) read_value = fail_total[count_index*TOTAL_W+:TOTAL_W];
    if (sel_fail_rows) read_value = fail_rows[count_index*TOTAL_W+:TOTAL_W];
    if (sel_misr0) read_value = misr_state[0+:AST_REG_W];
    if (sel_misr1) read_value = misr_state[AST_REG_W+:AST_REG_W];
    if (sel_misr2)
      read_value = {{(AST_REG_W - MASK_HIGH_W) {1'b0}}, misr_state[AST_DATA_W-1:2*AST_REG_W]};
    if (sel_tr_window) read_value = {{(AST_REG_W - TR_WINDOW_W) {1'b0}}, tr_window};
    if (sel_tr_status) read_value = {{(AST_REG_W - 2) {1'b0}}, st_tr_abort_held, tr_mismatch};
    if (sel_io_count)
      read_value = {{(AST_REG_W - IO_W) {1'b0}}, io_count_padded[io_index*IO_W+:IO_W]};
  end

  always @(*) begin
    bus_rdata = (bus_valid & ~bus_write) ? read_value : {AST_REG_W{1'b0}};
  end

endmodule
