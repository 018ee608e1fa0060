// ============================================================================
// ast_apb_regs.v : register file, commands and program check
// ============================================================================

module ast_apb_regs #(
    parameter integer NUM_PORTS = 1,
    parameter integer CLUSTER = 0,
    parameter PORT_WORDS = {8{17'd16}},
    parameter PORT_CMUX = {8{6'd1}},
    parameter PORT_GROUP = {8{3'd0}}
) (
    clk,
    rst_n,
    bus_valid,
    bus_write,
    bus_write_next,
    bus_addr,
    bus_addr_next,
    bus_wdata,
    bus_strb,
    bus_strb_next,
    bus_rdata,
    bus_err,
    por_start,
    cmd_start,
    cmd_abort,
    cmd_continue,
    cmd_mode,
    cmd_transparent,
    cmd_start_err,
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
    blocked,
    pop,
    fail_total,
    fail_rows,
    io_count,
    count_clear,
    cfg_io_select,
    misr_state,
    cfg_tr_port,
    cfg_tr_size,
    cfg_tr_base,
    tr_advance,
    tr_window,
    tr_mismatch,
    st_tr_abort_held
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam integer WORD_LSB = 2;
  localparam integer WORD_W = AST_PADDR_W - WORD_LSB;
  localparam integer FILE_W = AST_ORDER_DEPTH * AST_ENTRY_BITS;
  localparam integer ORDER_SEL_LSB = AST_ENTRY_W + WORD_LSB;

  // CTRL fields
  localparam integer CTRL_START_BIT = 0;
  localparam integer CTRL_ABORT_BIT = 1;
  localparam integer CTRL_CONTINUE_BIT = 2;
  localparam integer CTRL_MODE_LSB = 4;
  localparam integer CTRL_TRANSP_BIT = 6;
  localparam [1:0] MODE_REFUSED = 2'd3;

  // LOOP0 and LOOP1 fields
  localparam integer LOOP_FIRST_LSB = 0;
  localparam integer LOOP_COUNT_LSB = 8;
  localparam integer LOOP0_FIRST_W = 3;
  localparam integer LOOP0_COUNT_W = 4;
  localparam integer LOOP1_FIRST_W = 5;
  localparam integer LOOP1_COUNT_W = 5;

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
  localparam integer TR_PORT_LSB = 0;
  localparam integer TR_SIZE_LSB = 4;
  localparam integer TR_SIZE_W = 3;
  localparam integer TR_SIZE_MIN_LOG2 = 4;
  localparam [AST_REG_W-1:0] IO_SELECT_BITS = 32'h0000_0007;
  localparam [AST_REG_W-1:0] TR_CTRL_BITS = 32'h0000_0077;
  localparam [AST_REG_W-1:0] TR_BASE_BITS = 32'h0000_FFFF;
  localparam integer COUNT_SEL_LSB = 5;
  localparam integer IO_INDEX_W = 7;
  localparam [WORD_W-1:0] IO_COUNT_WORD0 = AST_REG_IO_COUNT0[AST_PADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] IO_COUNT_WORDS = AST_DATA_W[WORD_W-1:0];
  localparam [TR_SIZE_W:0] TR_SIZE_SHIFT0 = TR_SIZE_MIN_LOG2[TR_SIZE_W:0];

  // ports that exist in this cluster
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;

  // implemented bits
  localparam [AST_REG_W-1:0] PORT_EN_BITS = {{(AST_REG_W - AST_MAX_PORTS) {1'b0}}, EXIST_PORTS};
  localparam [AST_REG_W-1:0] LOOP0_BITS = 32'h0000_0F07;
  localparam [AST_REG_W-1:0] LOOP1_BITS = 32'h0000_1F1F;
  localparam [AST_REG_W-1:0] MASK2_BITS = 32'h0000_00FF;
  localparam [AST_REG_W-1:0] SEED_BITS = 32'h0000_FFFF;

  // reset values
  localparam [AST_REG_W-1:0] LOOP_RST = 32'h0000_0100;
  localparam [AST_REG_W-1:0] SEED_RST = {16'h0000, AST_SEED_RST};
  localparam [AST_REG_W-1:0] ID_VALUE = {AST_ID_TAG, CLUSTER[3:0], NUM_PORTS[3:0], AST_ID_VERSION};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register bus
  input wire bus_valid;
  input wire bus_write;
  input wire bus_write_next;
  // the selects come from bus_addr_next, and bus_addr only indexes within one
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:WORD_LSB] bus_addr_next;
  input wire [AST_REG_W-1:0] bus_wdata;
  input wire [AST_STRB_W-1:0] bus_strb;
  input wire [AST_STRB_W-1:0] bus_strb_next;
  output reg [AST_REG_W-1:0] bus_rdata;
  output wire bus_err;

  // commands
  input wire por_start;
  output wire cmd_start;
  output wire cmd_abort;
  output wire cmd_continue;
  output wire [1:0] cmd_mode;
  output wire cmd_transparent;
  output reg [AST_ERR_W-1:0] cmd_start_err;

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
  output wire pop;

  // collars
  input wire [AST_MAX_PORTS-1:0] blocked;

  // fail counters
  input wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_total;
  input wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_rows;
  input wire [AST_DATA_W*IO_W-1:0] io_count;
  output wire count_clear;
  output wire [AST_PORT_W-1:0] cfg_io_select;

  // transparent engine
  input wire [AST_DATA_W-1:0] misr_state;
  output wire [AST_PORT_W-1:0] cfg_tr_port;
  output wire [TR_SIZE_W-1:0] cfg_tr_size;
  output wire [AST_ADDR_W-1:0] cfg_tr_base;
  input wire tr_advance;
  input wire [TR_WINDOW_W-1:0] tr_window;
  input wire tr_mismatch;
  input wire st_tr_abort_held;

  // ==========================================================================
  // Address decode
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

  function is_word;
    input [WORD_W-1:0] word;
    input [AST_PADDR_W-1:0] offset;
    begin
      is_word = ({word, {WORD_LSB{1'b0}}} == offset);
    end
  endfunction

  // The selects are decoded from the address the bus fields load, so they
  // are flops that change with addr_q and the access cycle starts from them.
  // Like the bus fields they have no reset, because an access that waited
  // through reset completes in the first cycle after it.
  reg sel_id;
  reg sel_ctrl;
  reg sel_status;
  reg sel_port_en;
  reg sel_untested;
  reg sel_blocked;
  reg sel_timeout;
  reg sel_pause0;
  reg sel_pause1;
  reg sel_loop0;
  reg sel_loop1;
  reg sel_mask0;
  reg sel_mask1;
  reg sel_mask2;
  reg sel_seed;
  reg sel_order;
  reg sel_skip_lo;
  reg sel_skip_hi;
  reg sel_resume_lo;
  reg sel_resume_hi;
  reg sel_fail_info;
  reg sel_fail_addr;
  reg sel_fail_bits0;
  reg sel_fail_bits1;
  reg sel_fail_bits2;
  reg sel_fail_pos_lo;
  reg sel_fail_pos_hi;
  reg sel_fail_pop;
  reg sel_fail_total;
  reg sel_fail_rows;
  reg sel_io_select;
  reg sel_count_clear;
  reg sel_misr0;
  reg sel_misr1;
  reg sel_misr2;
  reg sel_tr_ctrl;
  reg sel_tr_base;
  reg sel_tr_window;
  reg sel_tr_status;
  reg sel_io_count;
  reg [AST_ORDER_DEPTH-1:0] write_entry;
  reg [AST_ORDER_DEPTH*AST_STRB_W-1:0] write_entry_bytes;
  reg [AST_STRB_W-1:0] write_port_en;
  reg [AST_STRB_W-1:0] write_pause0;
  reg [AST_STRB_W-1:0] write_pause1;
  reg [AST_STRB_W-1:0] write_loop0;
  reg [AST_STRB_W-1:0] write_loop1;
  reg [AST_STRB_W-1:0] write_tr_ctrl;

  // IO_COUNT0 to IO_COUNT71 at word offsets 0x80 to 0xC7
  wire [WORD_W-1:0] io_word_next = bus_addr_next - IO_COUNT_WORD0;
  // IO_COUNT0 is word 128, so the counter index is the low word address bits
  wire [IO_INDEX_W-1:0] io_index = bus_addr[WORD_LSB+:IO_INDEX_W];
  wire next_in_order = (bus_addr_next[AST_PADDR_W-1:ORDER_SEL_LSB] ==
                        AST_REG_ORDER0[AST_PADDR_W-1:ORDER_SEL_LSB]);
  integer sel_index;
  reg [AST_ORDER_DEPTH-1:0] next_entry;

  always @(*) begin
    for (sel_index = 0; sel_index < AST_ORDER_DEPTH; sel_index = sel_index + 1) begin
      next_entry[sel_index] = next_in_order &&
          (bus_addr_next[ORDER_SEL_LSB-1:WORD_LSB] == sel_index[AST_ENTRY_W-1:0]);
    end
  end

  function [AST_STRB_W-1:0] write_bytes;
    input write;
    input selected;
    input [AST_STRB_W-1:0] strb;
    begin
      write_bytes = (write && selected) ? strb : {AST_STRB_W{1'b0}};
    end
  endfunction

  always @(posedge clk) begin
    sel_id <= is_word(bus_addr_next, AST_REG_ID);
    sel_ctrl <= is_word(bus_addr_next, AST_REG_CTRL);
    sel_status <= is_word(bus_addr_next, AST_REG_STATUS);
    sel_port_en <= is_word(bus_addr_next, AST_REG_PORT_EN);
    sel_untested <= is_word(bus_addr_next, AST_REG_UNTESTED);
    sel_blocked <= is_word(bus_addr_next, AST_REG_BLOCKED);
    sel_timeout <= is_word(bus_addr_next, AST_REG_GRANT_TIMEOUT);
    sel_pause0 <= is_word(bus_addr_next, AST_REG_PAUSE0);
    sel_pause1 <= is_word(bus_addr_next, AST_REG_PAUSE1);
    sel_loop0 <= is_word(bus_addr_next, AST_REG_LOOP0);
    sel_loop1 <= is_word(bus_addr_next, AST_REG_LOOP1);
    sel_mask0 <= is_word(bus_addr_next, AST_REG_MASK0);
    sel_mask1 <= is_word(bus_addr_next, AST_REG_MASK1);
    sel_mask2 <= is_word(bus_addr_next, AST_REG_MASK2);
    sel_seed <= is_word(bus_addr_next, AST_REG_SEED);
    sel_order <= next_in_order;
    sel_skip_lo <= is_word(bus_addr_next, AST_REG_SKIP_LO);
    sel_skip_hi <= is_word(bus_addr_next, AST_REG_SKIP_HI);
    sel_resume_lo <= is_word(bus_addr_next, AST_REG_RESUME_LO);
    sel_resume_hi <= is_word(bus_addr_next, AST_REG_RESUME_HI);
    sel_fail_info <= is_word(bus_addr_next, AST_REG_FAIL_INFO);
    sel_fail_addr <= is_word(bus_addr_next, AST_REG_FAIL_ADDR);
    sel_fail_bits0 <= is_word(bus_addr_next, AST_REG_FAIL_BITS0);
    sel_fail_bits1 <= is_word(bus_addr_next, AST_REG_FAIL_BITS1);
    sel_fail_bits2 <= is_word(bus_addr_next, AST_REG_FAIL_BITS2);
    sel_fail_pos_lo <= is_word(bus_addr_next, AST_REG_FAIL_POS_LO);
    sel_fail_pos_hi <= is_word(bus_addr_next, AST_REG_FAIL_POS_HI);
    sel_fail_pop <= is_word(bus_addr_next, AST_REG_FAIL_POP);
    sel_fail_total <= (bus_addr_next[AST_PADDR_W-1:COUNT_SEL_LSB] == AST_REG_FAIL_TOTAL0[AST_PADDR_W-1:COUNT_SEL_LSB]);
    sel_fail_rows <= (bus_addr_next[AST_PADDR_W-1:COUNT_SEL_LSB] == AST_REG_FAIL_ROWS0[AST_PADDR_W-1:COUNT_SEL_LSB]);
    sel_io_select <= is_word(bus_addr_next, AST_REG_IO_SELECT);
    sel_count_clear <= is_word(bus_addr_next, AST_REG_COUNT_CLEAR);
    sel_misr0 <= is_word(bus_addr_next, AST_REG_MISR0);
    sel_misr1 <= is_word(bus_addr_next, AST_REG_MISR1);
    sel_misr2 <= is_word(bus_addr_next, AST_REG_MISR2);
    sel_tr_ctrl <= is_word(bus_addr_next, AST_REG_TR_CTRL);
    sel_tr_base <= is_word(bus_addr_next, AST_REG_TR_BASE);
    sel_tr_window <= is_word(bus_addr_next, AST_REG_TR_WINDOW);
    sel_tr_status <= is_word(bus_addr_next, AST_REG_TR_STATUS);
    sel_io_count <= (bus_addr_next >= IO_COUNT_WORD0) && (io_word_next < IO_COUNT_WORDS);

    // byte writes to the program check's inputs
    write_port_en <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_PORT_EN), bus_strb_next
    );
    write_pause0 <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_PAUSE0), bus_strb_next
    );
    write_pause1 <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_PAUSE1), bus_strb_next
    );
    write_loop0 <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_LOOP0), bus_strb_next
    );
    write_loop1 <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_LOOP1), bus_strb_next
    );
    write_tr_ctrl <= write_bytes(
        bus_write_next, is_word(bus_addr_next, AST_REG_TR_CTRL), bus_strb_next
    );
    for (sel_index = 0; sel_index < AST_ORDER_DEPTH; sel_index = sel_index + 1) begin
      write_entry[sel_index] <= bus_write_next && next_entry[sel_index];
      write_entry_bytes[sel_index*AST_STRB_W+:AST_STRB_W] <= write_bytes(
          bus_write_next, next_entry[sel_index], bus_strb_next
      );
    end
  end

  wire sel_read_only = sel_id | sel_status | sel_untested |
      sel_skip_lo | sel_skip_hi | sel_resume_lo | sel_resume_hi |
      sel_fail_info | sel_fail_addr | sel_fail_bits0 | sel_fail_bits1 |
      sel_fail_bits2 | sel_fail_pos_lo | sel_fail_pos_hi |
      sel_fail_total | sel_fail_rows | sel_misr0 | sel_misr1 | sel_misr2 |
      sel_tr_window | sel_tr_status | sel_io_count;

  wire sel_config = sel_port_en | sel_timeout | sel_pause0 | sel_pause1 |
      sel_loop0 | sel_loop1 | sel_mask0 | sel_mask1 | sel_mask2 | sel_seed |
      sel_order | sel_io_select | sel_tr_ctrl | sel_tr_base;

  wire sel_mapped = sel_read_only | sel_config | sel_ctrl | sel_blocked | sel_fail_pop |
      sel_count_clear;

  // ==========================================================================
  // Write qualification
  // ==========================================================================
  // The bus fields come from flops and bus_valid arrives late, so every
  // next-state value is computed as if the access takes place and bus_valid
  // only selects it at the register inputs.
  wire write_access = bus_valid & bus_write;
  wire config_refused = sel_config & st_busy;

  assign bus_err = bus_valid & (~sel_mapped | (bus_write & (sel_read_only | config_refused)));

  // A configuration write while busy is refused. The next-state values and
  // the program check below ignore that, and busy is applied only at the
  // register enables and at the check's output, away from the long paths.
  wire config_write = bus_write & ~st_busy;
  wire config_load = bus_valid & ~st_busy;
  wire ctrl_write_field = bus_write & sel_ctrl & bus_strb[0];
  wire ctrl_write = bus_valid & ctrl_write_field;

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
  assign count_clear   = write_access & sel_count_clear & bus_strb[0] & bus_wdata[0];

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
    port_en_next = merge_bytes(port_en_q, bus_wdata, write_port_en) & PORT_EN_BITS;
    pause0_next = merge_bytes(pause0_q, bus_wdata, write_pause0);
    pause1_next = merge_bytes(pause1_q, bus_wdata, write_pause1);
    loop0_next = merge_bytes(loop0_q, bus_wdata, write_loop0) & LOOP0_BITS;
    loop1_next = merge_bytes(loop1_q, bus_wdata, write_loop1) & LOOP1_BITS;
    tr_ctrl_next = merge_bytes(tr_ctrl_q, bus_wdata, write_tr_ctrl) & TR_CTRL_BITS;
    if (bus_write) begin
      if (sel_timeout) timeout_next = merge_bytes(timeout_q, bus_wdata, bus_strb);
      if (sel_mask0) mask0_next = merge_bytes(mask0_q, bus_wdata, bus_strb);
      if (sel_mask1) mask1_next = merge_bytes(mask1_q, bus_wdata, bus_strb);
      if (sel_mask2) mask2_next = merge_bytes(mask2_q, bus_wdata, bus_strb) & MASK2_BITS;
      if (sel_seed) seed_next = merge_bytes(seed_q, bus_wdata, bus_strb) & SEED_BITS;
      if (sel_io_select)
        io_select_next = merge_bytes(io_select_q, bus_wdata, bus_strb) & IO_SELECT_BITS;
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
  // verilator lint_off UNUSEDSIGNAL
  wire [FILE_W-1:0] order_file_next;
  // verilator lint_on UNUSEDSIGNAL

  ast_order_file u_order_file (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (bus_valid & config_write & sel_order),
      .wr_index    (bus_addr[ORDER_SEL_LSB-1:WORD_LSB]),
      .wr_data     (bus_wdata),
      .wr_strb     (bus_strb),
      .entries     (cfg_order),
      .entries_next(order_file_next)
  );

  // Order file after the access, rebuilt here without bus_valid. The field
  // masks must match those of the order file.
  localparam [AST_ENTRY_BITS-1:0] ENTRY_KIND_BITS = 32'hC000_0000;
  localparam [AST_ENTRY_BITS-1:0] ENTRY_ELEMENT_BITS = 32'h0000_777F;
  localparam [AST_ENTRY_BITS-1:0] ENTRY_LOOP_BITS = 32'h0000_00F1;
  localparam [AST_ENTRY_BITS-1:0] ENTRY_PAUSE_BITS = 32'h0000_0001;

  function [AST_ENTRY_BITS-1:0] entry_mask;
    input [1:0] kind;
    begin
      case (kind)
        AST_KIND_ELEMENT: entry_mask = ENTRY_KIND_BITS | ENTRY_ELEMENT_BITS;
        AST_KIND_LOOP:    entry_mask = ENTRY_KIND_BITS | ENTRY_LOOP_BITS;
        AST_KIND_PAUSE:   entry_mask = ENTRY_KIND_BITS | ENTRY_PAUSE_BITS;
        default:          entry_mask = ENTRY_KIND_BITS;
      endcase
    end
  endfunction

  // Every entry merges the written bytes on its own, and its select flop
  // picks the finished value late in the path into the program check.
  reg [FILE_W-1:0] order_next;
  reg [AST_ENTRY_BITS-1:0] order_merged;
  integer entry;

  always @(*) begin
    order_next = cfg_order;
    for (entry = 0; entry < AST_ORDER_DEPTH; entry = entry + 1) begin
      order_merged = merge_bytes(
        cfg_order[entry*AST_ENTRY_BITS+:AST_ENTRY_BITS],
        bus_wdata,
        write_entry_bytes[entry*AST_STRB_W+:AST_STRB_W]
      );
      order_merged = order_merged & entry_mask(order_merged[AST_ENT_KIND_LSB+:2]);
      if (write_entry[entry]) order_next[entry*AST_ENTRY_BITS+:AST_ENTRY_BITS] = order_merged;
    end
  end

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
  // Program check
  // ==========================================================================
  // The check runs on the values after this cycle's access and is
  // registered, so a start one cycle after a configuration write sees the new
  // program. Without an access the configuration and its check are unchanged.
  wire [AST_ERR_W-1:0] live_err_base;
  wire [AST_ERR_W-1:0] live_err_base_tr;
  wire live_rerun_ok;
  wire live_transp_ok;
  wire live_tr_size_ok;

  ast_prog_check #(
      .NUM_PORTS (NUM_PORTS),
      .PORT_WORDS(PORT_WORDS),
      .PORT_CMUX (PORT_CMUX),
      .PORT_GROUP(PORT_GROUP)
  ) u_prog_check (
      .order      (order_next),
      .loop0_first(loop0_next[LOOP_FIRST_LSB+:LOOP0_FIRST_W]),
      .loop0_count(loop0_next[LOOP_COUNT_LSB+:LOOP0_COUNT_W]),
      .loop1_first(loop1_next[LOOP_FIRST_LSB+:LOOP1_FIRST_W]),
      .loop1_count(loop1_next[LOOP_COUNT_LSB+:LOOP1_COUNT_W]),
      .pause0     (pause0_next),
      .pause1     (pause1_next),
      .port_en    (port_en_next[AST_MAX_PORTS-1:0]),
      .tr_port    (tr_ctrl_next[TR_PORT_LSB+:AST_PORT_W]),
      .tr_size    (tr_ctrl_next[TR_SIZE_LSB+:TR_SIZE_W]),
      .err_base   (live_err_base),
      .err_base_tr(live_err_base_tr),
      .rerun_ok   (live_rerun_ok),
      .transp_ok  (live_transp_ok),
      .tr_size_ok (live_tr_size_ok)
  );

  reg [AST_ERR_W-1:0] err_base_q;
  reg rerun_ok_q;
  reg transp_ok_q;
  reg [AST_ERR_W-1:0] err_base_tr_q;
  reg tr_size_ok_q;

  // The reset values are the check of the power-on configuration: the March
  // C- program passes every rule, its first entry is a plain write element,
  // and its initial write is not in transparent form.
  localparam [AST_ERR_W-1:0] POR_ERR_BASE = AST_ERR_NONE;
  localparam POR_RERUN_OK = 1'b1;
  localparam POR_TRANSP_OK = 1'b0;
  localparam [AST_ERR_W-1:0] POR_ERR_BASE_TR = AST_ERR_NONE;
  localparam                 POR_TR_SIZE_OK = (NUM_PORTS > 0) &&
      (PORT_WORDS[AST_WORDS_W-1:0] >= (1 << TR_SIZE_MIN_LOG2));

  // While busy the configuration cannot change, so its check is the one
  // already registered.
  wire [AST_ERR_W-1:0] check_err_base = st_busy ? err_base_q : live_err_base;
  wire [AST_ERR_W-1:0] check_err_base_tr = st_busy ? err_base_tr_q : live_err_base_tr;
  wire check_rerun_ok = st_busy ? rerun_ok_q : live_rerun_ok;
  wire check_transp_ok = st_busy ? transp_ok_q : live_transp_ok;
  wire check_tr_size_ok = st_busy ? tr_size_ok_q : live_tr_size_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_base_q <= POR_ERR_BASE;
      rerun_ok_q <= POR_RERUN_OK;
      transp_ok_q <= POR_TRANSP_OK;
      err_base_tr_q <= POR_ERR_BASE_TR;
      tr_size_ok_q <= POR_TR_SIZE_OK;
    end else if (bus_valid) begin
      err_base_q <= check_err_base;
      rerun_ok_q <= check_rerun_ok;
      transp_ok_q <= check_transp_ok;
      err_base_tr_q <= check_err_base_tr;
      tr_size_ok_q <= check_tr_size_ok;
    end
  end

  // ==========================================================================
  // CTRL and commands
  // ==========================================================================
  reg [1:0] mode_q;
  reg transp_q;
  reg por_sample_q;

  // MODE and TRANSPARENT keep their values while busy
  wire ctrl_fields_field = ctrl_write_field & ~st_busy;
  wire ctrl_fields_write = bus_valid & ctrl_fields_field;
  wire [1:0] mode_written = bus_wdata[CTRL_MODE_LSB+:2];
  wire transp_written = bus_wdata[CTRL_TRANSP_BIT];
  wire [1:0] mode_next = ctrl_fields_write ? mode_written : mode_q;
  wire transp_next = ctrl_fields_write ? transp_written : transp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= AST_MODE_NORMAL;
      transp_q     <= 1'b0;
      por_sample_q <= 1'b0;
    end else begin
      mode_q       <= mode_next;
      transp_q     <= transp_next;
      por_sample_q <= por_start;
    end
  end

  wire write_start = ctrl_write & bus_wdata[CTRL_START_BIT];
  wire write_abort = ctrl_write & bus_wdata[CTRL_ABORT_BIT];
  wire write_continue = ctrl_write & bus_wdata[CTRL_CONTINUE_BIT];
  wire por_rise = por_start & ~por_sample_q;

  // of the command bits written together, ABORT alone acts when busy and
  // START alone when idle
  assign cmd_start = (write_start & ~(st_busy & write_abort)) | por_rise;
  assign cmd_abort = write_abort & st_busy;
  assign cmd_continue = write_continue & st_busy & ~write_abort;
  assign cmd_mode = mode_next;
  assign cmd_transparent = transp_next;

  // start code for the written and for the kept MODE and TRANSPARENT
  function [AST_ERR_W-1:0] start_code;
    input [1:0] mode;
    input transp;
    input [AST_ERR_W-1:0] base_march;
    input [AST_ERR_W-1:0] base_transp;
    input rerun_ok;
    input transp_ok;
    reg [AST_ERR_W-1:0] base;
    begin
      base = transp ? base_transp : base_march;
      if (base != AST_ERR_NONE) start_code = base;
      else if (mode == MODE_REFUSED || (transp && mode != AST_MODE_NORMAL) ||
               (mode == AST_MODE_RERUN && !rerun_ok))
        start_code = AST_ERR_MODE;
      else if (transp && !transp_ok) start_code = AST_ERR_TRANSP;
      else start_code = AST_ERR_NONE;
    end
  endfunction

  wire transp_ready = transp_ok_q & tr_size_ok_q;
  wire [AST_ERR_W-1:0] start_code_written = start_code(
      mode_written, transp_written, err_base_q, err_base_tr_q, rerun_ok_q, transp_ready
  );
  wire [AST_ERR_W-1:0] start_code_kept = start_code(
      mode_q, transp_q, err_base_q, err_base_tr_q, rerun_ok_q, transp_ready
  );

  always @(*) begin
    cmd_start_err = ctrl_fields_write ? start_code_written : start_code_kept;
  end

  // ==========================================================================
  // BLOCKED and FAIL_POP
  // ==========================================================================
  reg [AST_MAX_PORTS-1:0] blocked_q;

  wire [AST_MAX_PORTS-1:0] blocked_clear =
      (write_access & sel_blocked & bus_strb[0]) ? bus_wdata[AST_MAX_PORTS-1:0] : {AST_MAX_PORTS{1'b0}};

  // a blocked pulse at the clearing edge stays recorded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocked_q <= {AST_MAX_PORTS{1'b0}};
    else blocked_q <= ((blocked_q & ~blocked_clear) | blocked) & EXIST_PORTS;
  end

  assign pop = write_access & sel_fail_pop & bus_strb[0] & bus_wdata[0] & head_valid;

  // ==========================================================================
  // Read data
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

  localparam integer PORTS_PAD_W = AST_REG_W - AST_MAX_PORTS;

  wire [AST_PORT_W-1:0] count_index = bus_addr[WORD_LSB+:AST_PORT_W];

  // padded to every 7-bit index, so no read passes the end of the counters
  localparam integer IO_PAD_W = ((1 << IO_INDEX_W) - AST_DATA_W) * IO_W;
  wire [(1<<IO_INDEX_W)*IO_W-1:0] io_count_padded = {{IO_PAD_W{1'b0}}, io_count};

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

  always @(*) begin
    read_value = head_value;
    if (sel_id) read_value = ID_VALUE;
    if (sel_ctrl)
      read_value = {{(AST_REG_W - CTRL_TRANSP_BIT - 1) {1'b0}}, transp_q, mode_q, 4'b0000};
    if (sel_status) read_value = status_value;
    if (sel_port_en) read_value = port_en_q;
    if (sel_untested) read_value = {{PORTS_PAD_W{1'b0}}, st_untested & EXIST_PORTS};
    if (sel_blocked) read_value = {{PORTS_PAD_W{1'b0}}, blocked_q};
    if (sel_timeout) read_value = timeout_q;
    if (sel_pause0) read_value = pause0_q;
    if (sel_pause1) read_value = pause1_q;
    if (sel_loop0) read_value = loop0_q;
    if (sel_loop1) read_value = loop1_q;
    if (sel_mask0) read_value = mask0_q;
    if (sel_mask1) read_value = mask1_q;
    if (sel_mask2) read_value = mask2_q;
    if (sel_seed) read_value = seed_q;
    if (sel_order)
      read_value = cfg_order[bus_addr[ORDER_SEL_LSB-1:WORD_LSB]*AST_ENTRY_BITS+:AST_ENTRY_BITS];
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
    if (sel_io_select) read_value = io_select_q;
    if (sel_misr0) read_value = misr_state[0+:AST_REG_W];
    if (sel_misr1) read_value = misr_state[AST_REG_W+:AST_REG_W];
    if (sel_misr2)
      read_value = {{(AST_REG_W - MASK_HIGH_W) {1'b0}}, misr_state[AST_DATA_W-1:2*AST_REG_W]};
    if (sel_tr_ctrl) read_value = tr_ctrl_q;
    if (sel_tr_base) read_value = {{(AST_REG_W - AST_ADDR_W) {1'b0}}, tr_base_value};
    if (sel_tr_window) read_value = {{(AST_REG_W - TR_WINDOW_W) {1'b0}}, tr_window};
    if (sel_tr_status) read_value = {{(AST_REG_W - 2) {1'b0}}, st_tr_abort_held, tr_mismatch};
    if (sel_io_count)
      read_value = {{(AST_REG_W - IO_W) {1'b0}}, io_count_padded[io_index*IO_W+:IO_W]};
  end

  always @(*) begin
    bus_rdata = (bus_valid & ~bus_write) ? read_value : {AST_REG_W{1'b0}};
  end

endmodule
