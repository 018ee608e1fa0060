// ============================================================================
// ast_apb_regs.v : register file decode and its blocks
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
    start_access,
    start_kept,
    abort_access,
    abort_kept,
    continue_access,
    start_err_access,
    start_err_kept,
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
  localparam integer LOOP0_FIRST_W = 3;
  localparam integer LOOP0_COUNT_W = 4;
  localparam integer LOOP1_FIRST_W = 5;
  localparam integer LOOP1_COUNT_W = 5;
  localparam integer TOTAL_W = 32;
  localparam integer IO_W = 16;
  localparam integer TR_WINDOW_W = 16;
  localparam integer TR_SIZE_W = 3;
  localparam integer COUNT_SEL_LSB = 5;
  localparam integer IO_INDEX_W = 7;
  localparam integer LANE_W = 8;
  localparam [WORD_W-1:0] IO_COUNT_WORD0 = AST_REG_IO_COUNT0[AST_PADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] IO_COUNT_WORDS = AST_DATA_W[WORD_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // register bus
  input wire bus_valid;
  input wire bus_write;
  input wire bus_write_next;
  // only the order entry index is read here, the selects come from bus_addr_next
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AST_PADDR_W-1:WORD_LSB] bus_addr_next;
  input wire [AST_REG_W-1:0] bus_wdata;
  input wire [AST_STRB_W-1:0] bus_strb;
  input wire [AST_STRB_W-1:0] bus_strb_next;
  output wire [AST_REG_W-1:0] bus_rdata;
  output wire bus_err;

  // commands
  input wire por_start;
  output wire cmd_start;
  output wire cmd_abort;
  output wire cmd_continue;
  output wire [1:0] cmd_mode;
  output wire cmd_transparent;
  output wire [AST_ERR_W-1:0] cmd_start_err;
  output wire start_access;
  output wire start_kept;
  output wire abort_access;
  output wire abort_kept;
  output wire continue_access;
  output wire [AST_ERR_W-1:0] start_err_access;
  output wire [AST_ERR_W-1:0] start_err_kept;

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
  reg [AST_MAX_PORTS-1:0] count_word;
  reg [AST_DATA_W-1:0] io_word;
  reg [AST_ORDER_DEPTH-1:0] write_entry;
  reg [AST_ORDER_DEPTH*AST_STRB_W-1:0] write_entry_bytes;

  // IO_COUNT0 to IO_COUNT71 at word offsets 0x80 to 0xC7
  wire [WORD_W-1:0] io_word_next = bus_addr_next - IO_COUNT_WORD0;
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

    // word within the counter arrays, one-hot for the read data
    for (sel_index = 0; sel_index < AST_MAX_PORTS; sel_index = sel_index + 1) begin
      count_word[sel_index] <= (bus_addr_next[WORD_LSB+:AST_PORT_W] == sel_index[AST_PORT_W-1:0]);
    end
    for (sel_index = 0; sel_index < AST_DATA_W; sel_index = sel_index + 1) begin
      io_word[sel_index] <= (bus_addr_next[WORD_LSB+:IO_INDEX_W] == sel_index[IO_INDEX_W-1:0]);
    end

    // per-entry byte writes of the order file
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
  // only selects it at the register inputs. A configuration write is refused
  // while busy and while a start waits for the program check.
  wire start_pending;
  wire config_blocked = st_busy | start_pending;
  wire config_refused = sel_config & config_blocked;

  // bus_err is the response the access would get and is not gated by
  // bus_valid. The completer and the TDR side sample it in an access only.
  assign bus_err = ~sel_mapped | (bus_write & (sel_read_only | config_refused));

  // ==========================================================================
  // Configuration registers and program check
  // ==========================================================================
  wire [AST_REG_W-1:0] config_rdata;
  wire [AST_ERR_W-1:0] check_err_base;
  wire [AST_ERR_W-1:0] check_err_base_tr;
  wire check_rerun_ok;
  wire check_transp_ok;
  wire check_tr_size_ok;

  ast_reg_config #(
      .NUM_PORTS (NUM_PORTS),
      .PORT_WORDS(PORT_WORDS),
      .PORT_CMUX (PORT_CMUX),
      .PORT_GROUP(PORT_GROUP)
  ) u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .bus_valid        (bus_valid),
      .bus_write        (bus_write),
      .bus_wdata        (bus_wdata),
      .bus_strb         (bus_strb),
      .sel_port_en      (sel_port_en),
      .sel_timeout      (sel_timeout),
      .sel_pause0       (sel_pause0),
      .sel_pause1       (sel_pause1),
      .sel_loop0        (sel_loop0),
      .sel_loop1        (sel_loop1),
      .sel_mask0        (sel_mask0),
      .sel_mask1        (sel_mask1),
      .sel_mask2        (sel_mask2),
      .sel_seed         (sel_seed),
      .sel_io_select    (sel_io_select),
      .sel_tr_ctrl      (sel_tr_ctrl),
      .sel_tr_base      (sel_tr_base),
      .sel_order        (sel_order),
      .order_index      (bus_addr[ORDER_SEL_LSB-1:WORD_LSB]),
      .write_entry      (write_entry),
      .write_entry_bytes(write_entry_bytes),
      .config_blocked   (config_blocked),
      .tr_advance       (tr_advance),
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
      .cfg_io_select    (cfg_io_select),
      .cfg_tr_port      (cfg_tr_port),
      .cfg_tr_size      (cfg_tr_size),
      .cfg_tr_base      (cfg_tr_base),
      .config_rdata     (config_rdata),
      .check_err_base   (check_err_base),
      .check_err_base_tr(check_err_base_tr),
      .check_rerun_ok   (check_rerun_ok),
      .check_transp_ok  (check_transp_ok),
      .check_tr_size_ok (check_tr_size_ok)
  );

  // ==========================================================================
  // Commands
  // ==========================================================================
  wire [1:0] mode_q;
  wire transp_q;
  wire [AST_MAX_PORTS-1:0] blocked_q;

  ast_reg_command #(
      .NUM_PORTS(NUM_PORTS)
  ) u_command (
      .clk              (clk),
      .rst_n            (rst_n),
      .bus_valid        (bus_valid),
      .bus_write        (bus_write),
      .lane0_data       (bus_wdata[LANE_W-1:0]),
      .lane0_strb       (bus_strb[0]),
      .sel_ctrl         (sel_ctrl),
      .sel_config       (sel_config),
      .sel_blocked      (sel_blocked),
      .sel_fail_pop     (sel_fail_pop),
      .sel_count_clear  (sel_count_clear),
      .por_start        (por_start),
      .st_busy          (st_busy),
      .check_err_base   (check_err_base),
      .check_err_base_tr(check_err_base_tr),
      .check_rerun_ok   (check_rerun_ok),
      .check_transp_ok  (check_transp_ok),
      .check_tr_size_ok (check_tr_size_ok),
      .cmd_start        (cmd_start),
      .cmd_abort        (cmd_abort),
      .cmd_continue     (cmd_continue),
      .cmd_mode         (cmd_mode),
      .cmd_transparent  (cmd_transparent),
      .cmd_start_err    (cmd_start_err),
      .start_access     (start_access),
      .start_kept       (start_kept),
      .abort_access     (abort_access),
      .abort_kept       (abort_kept),
      .continue_access  (continue_access),
      .start_err_access (start_err_access),
      .start_err_kept   (start_err_kept),
      .start_pending    (start_pending),
      .mode_q           (mode_q),
      .transp_q         (transp_q),
      .head_valid       (head_valid),
      .pop              (pop),
      .blocked          (blocked),
      .blocked_q        (blocked_q),
      .count_clear      (count_clear)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  ast_reg_readout #(
      .NUM_PORTS(NUM_PORTS),
      .CLUSTER  (CLUSTER)
  ) u_readout (
      .bus_write       (bus_write),
      .count_word      (count_word),
      .io_word         (io_word),
      .bus_rdata       (bus_rdata),
      .sel_id          (sel_id),
      .sel_ctrl        (sel_ctrl),
      .sel_status      (sel_status),
      .sel_untested    (sel_untested),
      .sel_blocked     (sel_blocked),
      .sel_skip_lo     (sel_skip_lo),
      .sel_skip_hi     (sel_skip_hi),
      .sel_resume_lo   (sel_resume_lo),
      .sel_resume_hi   (sel_resume_hi),
      .sel_fail_info   (sel_fail_info),
      .sel_fail_addr   (sel_fail_addr),
      .sel_fail_bits0  (sel_fail_bits0),
      .sel_fail_bits1  (sel_fail_bits1),
      .sel_fail_bits2  (sel_fail_bits2),
      .sel_fail_pos_lo (sel_fail_pos_lo),
      .sel_fail_pos_hi (sel_fail_pos_hi),
      .sel_fail_total  (sel_fail_total),
      .sel_fail_rows   (sel_fail_rows),
      .sel_misr0       (sel_misr0),
      .sel_misr1       (sel_misr1),
      .sel_misr2       (sel_misr2),
      .sel_tr_window   (sel_tr_window),
      .sel_tr_status   (sel_tr_status),
      .sel_io_count    (sel_io_count),
      .config_rdata    (config_rdata),
      .mode_q          (mode_q),
      .transp_q        (transp_q),
      .blocked_q       (blocked_q),
      .st_busy         (st_busy),
      .st_done         (st_done),
      .st_pass         (st_pass),
      .st_stopped      (st_stopped),
      .st_wait_drain   (st_wait_drain),
      .st_aborted      (st_aborted),
      .st_fail_seen    (st_fail_seen),
      .st_timeout      (st_timeout),
      .st_err          (st_err),
      .st_group        (st_group),
      .st_untested     (st_untested),
      .overflow        (overflow),
      .fifo_count      (fifo_count),
      .head_valid      (head_valid),
      .head_port       (head_port),
      .head_addr       (head_addr),
      .head_bits       (head_bits),
      .head_entry      (head_entry),
      .head_index      (head_index),
      .head_loop0      (head_loop0),
      .head_loop1      (head_loop1),
      .head_num        (head_num),
      .skip_pos        (skip_pos),
      .resume_pos      (resume_pos),
      .resume_valid    (resume_valid),
      .fail_total      (fail_total),
      .fail_rows       (fail_rows),
      .io_count        (io_count),
      .misr_state      (misr_state),
      .tr_window       (tr_window),
      .tr_mismatch     (tr_mismatch),
      .st_tr_abort_held(st_tr_abort_held)
  );

endmodule
