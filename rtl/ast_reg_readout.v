// ============================================================================
// ast_reg_readout.v : register read data multiplexer
// ============================================================================

module ast_reg_readout #(
    parameter integer NUM_PORTS = 1,
    parameter integer CLUSTER   = 0
) (
    bus_write,
    count_word,
    io_word,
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

  // ports that exist in this cluster
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;
  localparam integer PORTS_PAD_W = AST_REG_W - AST_MAX_PORTS;

  localparam [AST_REG_W-1:0] ID_VALUE = {AST_ID_TAG, CLUSTER[3:0], NUM_PORTS[3:0], AST_ID_VERSION};

  // ==========================================================================
  // Ports
  // ==========================================================================
  // register bus
  input wire bus_write;
  // word within the counter arrays, one-hot
  input wire [AST_MAX_PORTS-1:0] count_word;
  input wire [AST_DATA_W-1:0] io_word;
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

  // The counter words are picked by one-hot flops decoded with the address,
  // so no address bit fans out into a wide multiplexer before prdata.
  reg [TOTAL_W-1:0] fail_total_word;
  reg [TOTAL_W-1:0] fail_rows_word;
  reg [IO_W-1:0] io_count_word;
  integer index;

  always @(*) begin
    fail_total_word = {TOTAL_W{1'b0}};
    fail_rows_word  = {TOTAL_W{1'b0}};
    io_count_word   = {IO_W{1'b0}};
    for (index = 0; index < AST_MAX_PORTS; index = index + 1) begin
      fail_total_word = fail_total_word |
          ({TOTAL_W{count_word[index]}} & fail_total[index*TOTAL_W+:TOTAL_W]);
      fail_rows_word = fail_rows_word |
          ({TOTAL_W{count_word[index]}} & fail_rows[index*TOTAL_W+:TOTAL_W]);
    end
    for (index = 0; index < AST_DATA_W; index = index + 1) begin
      io_count_word = io_count_word | ({IO_W{io_word[index]}} & io_count[index*IO_W+:IO_W]);
    end
  end

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  // The selects are decoded from one address, so at most one is set and the
  // read data is an OR of masked values. Every register is then a few gates
  // from prdata, which has a short output budget.
  wire [AST_REG_W-1:0] ctrl_value = {
    {(AST_REG_W - CTRL_TRANSP_BIT - 1) {1'b0}}, transp_q, mode_q, 4'b0000
  };
  wire [AST_REG_W-1:0] skip_hi_value = position_high(
      skip_pos[AST_POS_W-1-:NUM_HIGH_W], skip_pos[AST_PORT_W-1:0], 1'b0
  );
  wire [AST_REG_W-1:0] resume_hi_value = position_high(
      resume_pos[AST_POS_W-1-:NUM_HIGH_W], resume_pos[AST_PORT_W-1:0], resume_valid
  );

  // fields and padded values
  wire [AST_REG_W-1:0] fail_bits0_value = head_bits[0+:AST_REG_W];
  wire [AST_REG_W-1:0] fail_bits1_value = head_bits[AST_REG_W+:AST_REG_W];
  wire [AST_REG_W-1:0] fail_pos_lo_value = head_num[0+:AST_REG_W];
  wire [AST_REG_W-1:0] skip_lo_value = skip_pos[POS_NUM_LSB+:AST_REG_W];
  wire [AST_REG_W-1:0] resume_lo_value = resume_pos[POS_NUM_LSB+:AST_REG_W];
  wire [AST_REG_W-1:0] fail_addr_value = {{(AST_REG_W - AST_ADDR_W) {1'b0}}, head_addr};
  wire [AST_REG_W-1:0] fail_bits2_value = {
    {(AST_REG_W - MASK_HIGH_W) {1'b0}}, head_bits[AST_DATA_W-1:2*AST_REG_W]
  };
  wire [AST_REG_W-1:0] fail_pos_hi_value = {
    {(AST_REG_W - NUM_HIGH_W) {1'b0}}, head_num[AST_OPNUM_W-1:AST_REG_W]
  };
  wire [AST_REG_W-1:0] untested_value = {{PORTS_PAD_W{1'b0}}, st_untested & EXIST_PORTS};
  wire [AST_REG_W-1:0] blocked_value = {{PORTS_PAD_W{1'b0}}, blocked_q};
  wire [AST_REG_W-1:0] fail_total_value = fail_total_word;
  wire [AST_REG_W-1:0] fail_rows_value = fail_rows_word;
  wire [AST_REG_W-1:0] misr2_value = {
    {(AST_REG_W - MASK_HIGH_W) {1'b0}}, misr_state[AST_DATA_W-1:2*AST_REG_W]
  };
  wire [AST_REG_W-1:0] tr_window_value = {{(AST_REG_W - TR_WINDOW_W) {1'b0}}, tr_window};
  wire [AST_REG_W-1:0] tr_status_value = {{(AST_REG_W - 2) {1'b0}}, st_tr_abort_held, tr_mismatch};
  wire [AST_REG_W-1:0] io_count_value = {{(AST_REG_W - IO_W) {1'b0}}, io_count_word};

  // FIFO head
  wire [AST_REG_W-1:0] fail_info_read = {AST_REG_W{sel_fail_info}} & fail_info_value;
  wire [AST_REG_W-1:0] fail_addr_read = {AST_REG_W{sel_fail_addr}} & fail_addr_value;
  wire [AST_REG_W-1:0] fail_bits0_read = {AST_REG_W{sel_fail_bits0}} & fail_bits0_value;
  wire [AST_REG_W-1:0] fail_bits1_read = {AST_REG_W{sel_fail_bits1}} & fail_bits1_value;
  wire [AST_REG_W-1:0] fail_bits2_read = {AST_REG_W{sel_fail_bits2}} & fail_bits2_value;
  wire [AST_REG_W-1:0] fail_pos_lo_read = {AST_REG_W{sel_fail_pos_lo}} & fail_pos_lo_value;
  wire [AST_REG_W-1:0] fail_pos_hi_read = {AST_REG_W{sel_fail_pos_hi}} & fail_pos_hi_value;

  // FIFO head fields read 0 while the FIFO is empty
  wire [AST_REG_W-1:0] head_read = {AST_REG_W{head_valid}} & (
      fail_info_read | fail_addr_read | fail_bits0_read | fail_bits1_read |
      fail_bits2_read | fail_pos_lo_read | fail_pos_hi_read);

  // other registers
  wire [AST_REG_W-1:0] id_read = {AST_REG_W{sel_id}} & ID_VALUE;
  wire [AST_REG_W-1:0] ctrl_read = {AST_REG_W{sel_ctrl}} & ctrl_value;
  wire [AST_REG_W-1:0] status_read = {AST_REG_W{sel_status}} & status_value;
  wire [AST_REG_W-1:0] untested_read = {AST_REG_W{sel_untested}} & untested_value;
  wire [AST_REG_W-1:0] blocked_read = {AST_REG_W{sel_blocked}} & blocked_value;
  wire [AST_REG_W-1:0] skip_lo_read = {AST_REG_W{sel_skip_lo}} & skip_lo_value;
  wire [AST_REG_W-1:0] skip_hi_read = {AST_REG_W{sel_skip_hi}} & skip_hi_value;
  wire [AST_REG_W-1:0] resume_lo_read = {AST_REG_W{sel_resume_lo}} & resume_lo_value;
  wire [AST_REG_W-1:0] resume_hi_read = {AST_REG_W{sel_resume_hi}} & resume_hi_value;
  wire [AST_REG_W-1:0] fail_total_read = {AST_REG_W{sel_fail_total}} & fail_total_value;
  wire [AST_REG_W-1:0] fail_rows_read = {AST_REG_W{sel_fail_rows}} & fail_rows_value;
  wire [AST_REG_W-1:0] misr0_read = {AST_REG_W{sel_misr0}} & misr_state[0+:AST_REG_W];
  wire [AST_REG_W-1:0] misr1_read = {AST_REG_W{sel_misr1}} & misr_state[AST_REG_W+:AST_REG_W];
  wire [AST_REG_W-1:0] misr2_read = {AST_REG_W{sel_misr2}} & misr2_value;
  wire [AST_REG_W-1:0] tr_window_read = {AST_REG_W{sel_tr_window}} & tr_window_value;
  wire [AST_REG_W-1:0] tr_status_read = {AST_REG_W{sel_tr_status}} & tr_status_value;
  wire [AST_REG_W-1:0] io_count_read = {AST_REG_W{sel_io_count}} & io_count_value;

  // The configuration registers come in as one value that is 0 unless one of
  // them is selected.
  wire [AST_REG_W-1:0] read_value =
      config_rdata | head_read | id_read | ctrl_read | status_read | untested_read |
      blocked_read | skip_lo_read | skip_hi_read | resume_lo_read | resume_hi_read |
      fail_total_read | fail_rows_read | misr0_read | misr1_read | misr2_read |
      tr_window_read | tr_status_read | io_count_read;

  // The read data is not gated by bus_valid, so no late pin reaches it
  always @(*) begin
    bus_rdata = bus_write ? {AST_REG_W{1'b0}} : read_value;
  end

endmodule
