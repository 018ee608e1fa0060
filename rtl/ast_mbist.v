// ============================================================================
// ast_mbist.v : memory BIST controller top level
// ============================================================================

module ast_mbist #(
    parameter integer CLUSTER = 0
) (
    clk,
    rst_n,
    por_start,
    done,
    pass,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    tck,
    trst_n,
    tdr_sel,
    tdr_capture,
    tdr_shift,
    tdr_update,
    tdi,
    tdo,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_wmask,
    func_rdata,
    mem_req,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    hold_req,
    hold_ack,
    fail_event_valid,
    fail_event_addr,
    fail_event_bits
);

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"
  `include "ast_cfg_fn.vh"

  localparam integer NUM_PORTS = AST_NUM_PORTS;
  localparam integer WORD_LSB = 2;
  localparam integer FILE_W = AST_ORDER_DEPTH * AST_ENTRY_BITS;
  localparam integer ALL_ADDR_W = AST_MAX_PORTS * AST_ADDR_W;
  localparam integer ALL_DATA_W = AST_MAX_PORTS * AST_DATA_W;
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;

  // ==========================================================================
  // Pins
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire por_start;
  output wire done;
  output wire pass;

  // APB4 completer
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AST_PADDR_W-1:0] paddr;
  input wire [AST_REG_W-1:0] pwdata;
  input wire [AST_STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [AST_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // serial test data register, tck domain
  input wire tck;
  input wire trst_n;
  input wire tdr_sel;
  input wire tdr_capture;
  input wire tdr_shift;
  input wire tdr_update;
  input wire tdi;
  output wire tdo;

  // memory ports, inputs above the cluster's port count are ignored
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_MAX_PORTS-1:0] func_req;
  input wire [AST_MAX_PORTS-1:0] func_we;
  input wire [ALL_ADDR_W-1:0] func_addr;
  input wire [ALL_DATA_W-1:0] func_wdata;
  input wire [ALL_DATA_W-1:0] func_wmask;
  input wire [ALL_DATA_W-1:0] mem_rdata;
  // verilator lint_on UNUSEDSIGNAL
  output wire [ALL_DATA_W-1:0] func_rdata;
  output wire [AST_MAX_PORTS-1:0] mem_req;
  output wire [AST_MAX_PORTS-1:0] mem_we;
  output wire [ALL_ADDR_W-1:0] mem_addr;
  output wire [ALL_DATA_W-1:0] mem_wdata;
  output wire [ALL_DATA_W-1:0] mem_wmask;
  output wire [AST_MAX_PORTS-1:0] hold_req;
  input wire [AST_MAX_PORTS-1:0] hold_ack;

  // fail events for memory repair
  output wire [AST_MAX_PORTS-1:0] fail_event_valid;
  output wire [ALL_ADDR_W-1:0] fail_event_addr;
  output wire [ALL_DATA_W-1:0] fail_event_bits;

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  ast_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Serial test data register
  // ==========================================================================
  wire tdr_req_toggle;
  wire tdr_cmd_write;
  wire [AST_PADDR_W-1:WORD_LSB] tdr_cmd_addr;
  wire [AST_REG_W-1:0] tdr_cmd_wdata;
  wire tdr_ack_toggle;
  wire [AST_REG_W-1:0] tdr_rsp_rdata;
  wire tdr_rsp_err;
  wire tdr_req;
  // the register bus takes the command after the edge instead
  // verilator lint_off UNUSEDSIGNAL
  wire tdr_write;
  wire [AST_PADDR_W-1:WORD_LSB] tdr_addr;
  wire [AST_REG_W-1:0] tdr_wdata;
  // verilator lint_on UNUSEDSIGNAL
  wire tdr_write_next;
  wire [AST_PADDR_W-1:WORD_LSB] tdr_addr_next;
  wire [AST_REG_W-1:0] tdr_wdata_next;
  wire tdr_grant;
  wire [AST_REG_W-1:0] bus_rdata;
  wire bus_err;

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
      .req_toggle (tdr_req_toggle),
      .cmd_write  (tdr_cmd_write),
      .cmd_addr   (tdr_cmd_addr),
      .cmd_wdata  (tdr_cmd_wdata),
      .ack_toggle (tdr_ack_toggle),
      .rsp_rdata  (tdr_rsp_rdata),
      .rsp_err    (tdr_rsp_err)
  );

  ast_tdr_link u_tdr_link (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .req_toggle    (tdr_req_toggle),
      .cmd_write     (tdr_cmd_write),
      .cmd_addr      (tdr_cmd_addr),
      .cmd_wdata     (tdr_cmd_wdata),
      .ack_toggle    (tdr_ack_toggle),
      .rsp_rdata     (tdr_rsp_rdata),
      .rsp_err       (tdr_rsp_err),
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
  // Register access and register file
  // ==========================================================================
  wire bus_valid;
  wire bus_write;
  wire bus_write_next;
  wire [AST_PADDR_W-1:WORD_LSB] bus_addr;
  wire [AST_PADDR_W-1:WORD_LSB] bus_addr_next;
  wire [AST_REG_W-1:0] bus_wdata;
  wire [AST_STRB_W-1:0] bus_strb;
  wire [AST_STRB_W-1:0] bus_strb_next;

  ast_access u_access (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .rst_done      (rst_sync_n),
      .bus_valid     (bus_valid),
      .bus_write     (bus_write),
      .bus_write_next(bus_write_next),
      .bus_addr      (bus_addr),
      .bus_addr_next (bus_addr_next),
      .bus_wdata     (bus_wdata),
      .bus_strb      (bus_strb),
      .bus_strb_next (bus_strb_next),
      .bus_rdata     (bus_rdata),
      .bus_err       (bus_err),
      .tdr_req       (tdr_req),
      .tdr_write_next(tdr_write_next),
      .tdr_addr_next (tdr_addr_next),
      .tdr_wdata_next(tdr_wdata_next),
      .tdr_grant     (tdr_grant)
  );

  // commands and configuration
  wire [1:0] cmd_mode;
  wire cmd_transparent;
  wire start_access;
  wire start_kept;
  wire abort_access;
  wire abort_kept;
  wire continue_access;
  wire [AST_ERR_W-1:0] start_err_access;
  wire [AST_ERR_W-1:0] start_err_kept;
  // The sequencer takes each command with and without the bus access and
  // selects with bus_valid itself.
  // verilator lint_off UNUSEDSIGNAL
  wire cmd_start;
  wire cmd_abort;
  wire cmd_continue;
  wire [AST_ERR_W-1:0] cmd_start_err;
  // verilator lint_on UNUSEDSIGNAL
  wire [FILE_W-1:0] cfg_order;
  wire [2:0] cfg_loop0_first;
  wire [3:0] cfg_loop0_count;
  wire [4:0] cfg_loop1_first;
  wire [4:0] cfg_loop1_count;
  wire [AST_REG_W-1:0] cfg_pause0;
  wire [AST_REG_W-1:0] cfg_pause1;
  wire [AST_MAX_PORTS-1:0] cfg_port_en;
  wire [AST_REG_W-1:0] cfg_grant_timeout;
  wire [AST_DATA_W-1:0] cfg_mask;
  wire [AST_ADDR_W-1:0] cfg_seed;

  // run status
  wire st_busy;
  wire st_done;
  wire st_pass;
  wire st_stopped;
  wire st_wait_drain;
  wire st_aborted;
  wire st_fail_seen;
  wire st_timeout;
  wire [AST_ERR_W-1:0] st_err;
  wire [AST_GROUP_W-1:0] st_group;
  wire [AST_MAX_PORTS-1:0] st_untested;

  // fail FIFO head and positions
  wire overflow;
  wire [AST_FIFO_CNT_W-1:0] fifo_count;
  wire head_valid;
  wire [AST_PORT_W-1:0] head_port;
  wire [AST_ADDR_W-1:0] head_addr;
  wire [AST_DATA_W-1:0] head_bits;
  wire [AST_ENTRY_W-1:0] head_entry;
  wire [AST_OPIDX_W-1:0] head_index;
  wire [AST_LOOP0_W-1:0] head_loop0;
  wire [AST_LOOP1_W-1:0] head_loop1;
  wire [AST_OPNUM_W-1:0] head_num;
  wire [AST_POS_W-1:0] skip_pos;
  wire [AST_POS_W-1:0] resume_pos;
  wire resume_valid;
  wire pop;
  wire [AST_MAX_PORTS-1:0] blocked;

  // fail counters
  localparam integer TOTAL_W = 32;
  localparam integer IO_W = 16;
  wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_total;
  wire [AST_MAX_PORTS*TOTAL_W-1:0] fail_rows;
  wire [AST_DATA_W*IO_W-1:0] io_count;
  wire count_clear;
  wire [AST_PORT_W-1:0] cfg_io_select;

  // transparent engine
  localparam integer TR_SIZE_W = 3;
  localparam integer TR_WINDOW_W = 16;
  localparam [3:0] TR_SIZE_MIN_LOG2 = 4'd4;
  wire [AST_DATA_W-1:0] misr_state;
  wire [AST_PORT_W-1:0] cfg_tr_port;
  wire [TR_SIZE_W-1:0] cfg_tr_size;
  wire [AST_ADDR_W-1:0] cfg_tr_base;
  wire tr_go;
  wire tr_end;
  wire run_transparent;
  wire [TR_WINDOW_W-1:0] tr_window;
  wire tr_mismatch;
  wire st_tr_abort_held;

  ast_apb_regs #(
      .NUM_PORTS (NUM_PORTS),
      .CLUSTER   (CLUSTER),
      .PORT_WORDS(AST_PORT_WORDS),
      .PORT_CMUX (AST_PORT_CMUX),
      .PORT_GROUP(AST_PORT_GROUP)
  ) u_apb_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .bus_valid        (bus_valid),
      .bus_write        (bus_write),
      .bus_write_next   (bus_write_next),
      .bus_addr         (bus_addr),
      .bus_addr_next    (bus_addr_next),
      .bus_wdata        (bus_wdata),
      .bus_strb         (bus_strb),
      .bus_strb_next    (bus_strb_next),
      .bus_rdata        (bus_rdata),
      .bus_err          (bus_err),
      .por_start        (por_start),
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
      .st_busy          (st_busy),
      .st_done          (st_done),
      .st_pass          (st_pass),
      .st_stopped       (st_stopped),
      .st_wait_drain    (st_wait_drain),
      .st_aborted       (st_aborted),
      .st_fail_seen     (st_fail_seen),
      .st_timeout       (st_timeout),
      .st_err           (st_err),
      .st_group         (st_group),
      .st_untested      (st_untested),
      .overflow         (overflow),
      .fifo_count       (fifo_count),
      .head_valid       (head_valid),
      .head_port        (head_port),
      .head_addr        (head_addr),
      .head_bits        (head_bits),
      .head_entry       (head_entry),
      .head_index       (head_index),
      .head_loop0       (head_loop0),
      .head_loop1       (head_loop1),
      .head_num         (head_num),
      .skip_pos         (skip_pos),
      .resume_pos       (resume_pos),
      .resume_valid     (resume_valid),
      .blocked          (blocked),
      .pop              (pop),
      .fail_total       (fail_total),
      .fail_rows        (fail_rows),
      .io_count         (io_count),
      .count_clear      (count_clear),
      .cfg_io_select    (cfg_io_select),
      .misr_state       (misr_state),
      .cfg_tr_port      (cfg_tr_port),
      .cfg_tr_size      (cfg_tr_size),
      .cfg_tr_base      (cfg_tr_base),
      .tr_advance       (tr_end),
      .tr_window        (tr_window),
      .tr_mismatch      (tr_mismatch),
      .st_tr_abort_held (st_tr_abort_held)
  );

  assign done = st_done;
  assign pass = st_pass;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire [AST_MAX_PORTS-1:0] seq_hold_req;
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_MAX_PORTS-1:0] test_mode;
  // verilator lint_on UNUSEDSIGNAL
  wire [AST_WORDS_W-1:0] geo_words;
  wire [AST_WORDS_W-1:0] geo_rows;
  wire [AST_CMUX_LOG2_W-1:0] geo_cmux_log2;
  wire [4:0] geo_abits;
  wire [2:0] ag_order;
  wire ag_down;
  wire [4:0] ag_i;
  wire ag_load;
  wire ag_step;
  wire ag_last;

  // issue stage bus
  wire op_valid_is;
  wire op_read_is;
  wire [AST_MAX_PORTS-1:0] op_ports_is;
  wire [1:0] op_cls_is;
  wire op_pa_is;
  wire op_pb_is;
  wire [2:0] op_bg_is;
  wire op_inv_is;
  wire [AST_ENTRY_W-1:0] op_entry_is;
  wire [AST_OPIDX_W-1:0] op_index_is;
  wire [AST_LOOP0_W-1:0] op_loop0_is;
  wire [AST_LOOP1_W-1:0] op_loop1_is;
  wire [AST_OPNUM_W-1:0] op_num_is;
  wire [AST_ADDR_W-1:0] addr_is;
  wire rnd_is;
  wire [AST_DATA_W-1:0] wdata_is;
  wire [AST_DATA_W-1:0] wmask_is;

  // pass control
  wire [AST_LAT_W-1:0] grp_lat;
  wire fail_any_ks;
  wire stop_run;
  wire stop_fs;
  // the sequencer takes the stop without the start terms
  // verilator lint_off UNUSEDSIGNAL
  wire stop_hit;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] run_mode;
  wire run_start;
  wire pass_start;
  wire pass_rerun;
  wire resume_set;
  wire [AST_OPNUM_W-1:0] resume_op;

  ast_sequencer #(
      .NUM_PORTS (NUM_PORTS),
      .PORT_WORDS(AST_PORT_WORDS),
      .PORT_CMUX (AST_PORT_CMUX),
      .PORT_LAT  (AST_PORT_LAT),
      .PORT_GROUP(AST_PORT_GROUP)
  ) u_sequencer (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cfg_order        (cfg_order),
      .cfg_loop0_first  (cfg_loop0_first),
      .cfg_loop0_count  (cfg_loop0_count),
      .cfg_loop1_first  (cfg_loop1_first),
      .cfg_loop1_count  (cfg_loop1_count),
      .cfg_pause0       (cfg_pause0),
      .cfg_pause1       (cfg_pause1),
      .cfg_port_en      (cfg_port_en),
      .cfg_grant_timeout(cfg_grant_timeout),
      .cmd_start        (start_kept),
      .cmd_abort        (abort_kept),
      .cmd_continue     (1'b0),
      .cmd_mode         (cmd_mode),
      .cmd_transparent  (cmd_transparent),
      .cmd_start_err    (start_err_kept),
      .bus_valid        (bus_valid),
      .access_start     (start_access),
      .access_abort     (abort_access),
      .access_continue  (continue_access),
      .access_start_err (start_err_access),
      .cfg_tr_port      (cfg_tr_port),
      .tr_go            (tr_go),
      .tr_end           (tr_end),
      .run_transparent  (run_transparent),
      .st_tr_abort_held (st_tr_abort_held),
      .hold_req         (seq_hold_req),
      .hold_ack         (hold_ack),
      .test_mode        (test_mode),
      .geo_words        (geo_words),
      .geo_rows         (geo_rows),
      .geo_cmux_log2    (geo_cmux_log2),
      .geo_abits        (geo_abits),
      .ag_order         (ag_order),
      .ag_down          (ag_down),
      .ag_i             (ag_i),
      .ag_load          (ag_load),
      .ag_step          (ag_step),
      .ag_last          (ag_last),
      .op_valid_is      (op_valid_is),
      .op_read_is       (op_read_is),
      .op_ports_is      (op_ports_is),
      .op_cls_is        (op_cls_is),
      .op_pa_is         (op_pa_is),
      .op_pb_is         (op_pb_is),
      .op_bg_is         (op_bg_is),
      .op_inv_is        (op_inv_is),
      .op_entry_is      (op_entry_is),
      .op_index_is      (op_index_is),
      .op_loop0_is      (op_loop0_is),
      .op_loop1_is      (op_loop1_is),
      .op_num_is        (op_num_is),
      .grp_lat          (grp_lat),
      .fail_any_ks      (fail_any_ks),
      .stop_hit         (stop_run),
      .stop_fs          (stop_fs),
      .fifo_count       (fifo_count),
      .run_mode         (run_mode),
      .run_start        (run_start),
      .pass_start       (pass_start),
      .pass_rerun       (pass_rerun),
      .resume_set       (resume_set),
      .resume_op        (resume_op),
      .st_busy          (st_busy),
      .st_done          (st_done),
      .st_pass          (st_pass),
      .st_stopped       (st_stopped),
      .st_wait_drain    (st_wait_drain),
      .st_aborted       (st_aborted),
      .st_fail_seen     (st_fail_seen),
      .st_timeout       (st_timeout),
      .st_err           (st_err),
      .st_group         (st_group),
      .st_untested      (st_untested)
  );

  assign hold_req = seq_hold_req & EXIST_PORTS;

  // ==========================================================================
  // Address and data generation
  // ==========================================================================
  ast_addr_gen u_addr_gen (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .geo_words    (geo_words),
      .geo_rows     (geo_rows),
      .geo_cmux_log2(geo_cmux_log2),
      .geo_abits    (geo_abits),
      .nxt_order    (ag_order),
      .nxt_down     (ag_down),
      .nxt_i        (ag_i),
      .load         (ag_load),
      .step         (ag_step),
      .addr_is      (addr_is),
      .last         (ag_last)
  );

  ast_data_gen u_data_gen (
      .addr_is  (addr_is),
      .bg       (op_bg_is),
      .cls      (op_cls_is),
      .pa       (op_pa_is),
      .pb       (op_pb_is),
      .inv      (op_inv_is),
      .cmux_log2(geo_cmux_log2),
      .mask     (cfg_mask),
      .seed     (cfg_seed),
      .rnd_is   (rnd_is),
      .wdata_is (wdata_is),
      .wmask_is (wmask_is)
  );

  // ==========================================================================
  // Collars
  // ==========================================================================
  wire [ALL_DATA_W-1:0] cap_data_cs;

  // A transparent run drives the collars from the engine, and the sequencer
  // issues nothing until it ends.
  wire tr_valid_is;
  wire tr_read_is;
  wire [AST_ADDR_W-1:0] tr_addr_is;
  wire [AST_DATA_W-1:0] tr_wdata_is;
  wire [AST_DATA_W-1:0] tr_wmask_is;

  wire col_valid_is = run_transparent ? tr_valid_is : op_valid_is;
  wire col_read_is = run_transparent ? tr_read_is : op_read_is;
  wire [AST_ADDR_W-1:0] col_addr_is = run_transparent ? tr_addr_is : addr_is;
  wire [AST_DATA_W-1:0] col_wdata_is = run_transparent ? tr_wdata_is : wdata_is;
  wire [AST_DATA_W-1:0] col_wmask_is = run_transparent ? tr_wmask_is : wmask_is;

  genvar p;
  generate
    for (p = 0; p < AST_MAX_PORTS; p = p + 1) begin : g_port
      if (p < NUM_PORTS) begin : g_collar
        localparam integer WIDTH = ast_port_width(AST_PORT_WIDTH, p);
        localparam integer LAT = ast_port_lat(AST_PORT_LAT, p);
        localparam integer GROUP_LAT = ast_group_lat(
            AST_PORT_LAT, AST_PORT_GROUP, NUM_PORTS, ast_port_group(AST_PORT_GROUP, p)
        );

        ast_collar #(
            .WIDTH    (WIDTH),
            .LAT      (LAT),
            .GROUP_LAT(GROUP_LAT)
        ) u_collar (
            .clk        (clk),
            .rst_n      (rst_sync_n),
            .test_mode  (test_mode[p]),
            .op_valid_is(col_valid_is),
            .op_read_is (col_read_is),
            .op_sel_is  (op_ports_is[p]),
            .addr_is    (col_addr_is),
            .wdata_is   (col_wdata_is),
            .wmask_is   (col_wmask_is),
            .func_req   (func_req[p]),
            .func_we    (func_we[p]),
            .func_addr  (func_addr[p*AST_ADDR_W+:AST_ADDR_W]),
            .func_wdata (func_wdata[p*AST_DATA_W+:AST_DATA_W]),
            .func_wmask (func_wmask[p*AST_DATA_W+:AST_DATA_W]),
            .func_rdata (func_rdata[p*AST_DATA_W+:AST_DATA_W]),
            .mem_req    (mem_req[p]),
            .mem_we     (mem_we[p]),
            .mem_addr   (mem_addr[p*AST_ADDR_W+:AST_ADDR_W]),
            .mem_wdata  (mem_wdata[p*AST_DATA_W+:AST_DATA_W]),
            .mem_wmask  (mem_wmask[p*AST_DATA_W+:AST_DATA_W]),
            .mem_rdata  (mem_rdata[p*AST_DATA_W+:AST_DATA_W]),
            .cap_data_cs(cap_data_cs[p*AST_DATA_W+:AST_DATA_W]),
            .blocked    (blocked[p])
        );
      end else begin : g_unused
        assign func_rdata[p*AST_DATA_W+:AST_DATA_W]  = {AST_DATA_W{1'b0}};
        assign mem_req[p]                            = 1'b0;
        assign mem_we[p]                             = 1'b0;
        assign mem_addr[p*AST_ADDR_W+:AST_ADDR_W]    = {AST_ADDR_W{1'b0}};
        assign mem_wdata[p*AST_DATA_W+:AST_DATA_W]   = {AST_DATA_W{1'b0}};
        assign mem_wmask[p*AST_DATA_W+:AST_DATA_W]   = {AST_DATA_W{1'b0}};
        assign cap_data_cs[p*AST_DATA_W+:AST_DATA_W] = {AST_DATA_W{1'b0}};
        assign blocked[p]                            = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // Compare and fail FIFO
  // ==========================================================================
  wire [AST_MAX_PORTS-1:0] fail_ports_ks;
  wire [ALL_DATA_W-1:0] fail_bits_ks;
  wire [AST_ADDR_W-1:0] tag_addr_ks;
  wire [AST_ENTRY_W-1:0] tag_entry_ks;
  wire [AST_OPIDX_W-1:0] tag_index_ks;
  wire [AST_LOOP0_W-1:0] tag_loop0_ks;
  wire [AST_LOOP1_W-1:0] tag_loop1_ks;
  wire [AST_OPNUM_W-1:0] tag_num_ks;
  wire [AST_OPNUM_W-1:0] tag_num_cs;
  wire cmp_fail_any_ks;

  ast_compare #(
      .NUM_PORTS (NUM_PORTS),
      .PORT_WIDTH(AST_PORT_WIDTH)
  ) u_compare (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .op_valid_is  (op_valid_is),
      .op_read_is   (op_read_is),
      .op_ports_is  (op_ports_is),
      .op_cls_is    (op_cls_is),
      .op_pa_is     (op_pa_is),
      .op_pb_is     (op_pb_is),
      .op_bg_is     (op_bg_is),
      .op_inv_is    (op_inv_is),
      .rnd_is       (rnd_is),
      .addr_is      (addr_is),
      .op_entry_is  (op_entry_is),
      .op_index_is  (op_index_is),
      .op_loop0_is  (op_loop0_is),
      .op_loop1_is  (op_loop1_is),
      .op_num_is    (op_num_is),
      .grp_lat      (grp_lat),
      .grp_cmux_log2(geo_cmux_log2),
      .mask         (cfg_mask),
      .cap_data_cs  (cap_data_cs),
      .fail_ports_ks(fail_ports_ks),
      .fail_bits_ks (fail_bits_ks),
      .tag_addr_ks  (tag_addr_ks),
      .tag_entry_ks (tag_entry_ks),
      .tag_index_ks (tag_index_ks),
      .tag_loop0_ks (tag_loop0_ks),
      .tag_loop1_ks (tag_loop1_ks),
      .tag_num_ks   (tag_num_ks),
      .tag_num_cs   (tag_num_cs),
      .fail_any_ks  (cmp_fail_any_ks)
  );

  wire [AST_MAX_PORTS-1:0] stored_ports_fs;

  // transparent mismatch record in place of the compare
  wire tr_fail_ks;
  wire [AST_DATA_W-1:0] tr_bits_ks;
  wire [AST_ENTRY_W-1:0] tr_entry_ks;
  wire [AST_OPNUM_W-1:0] tr_num_ks;
  wire [AST_MAX_PORTS-1:0] tr_port_bit = {{(AST_MAX_PORTS - 1) {1'b0}}, 1'b1} << cfg_tr_port;

  // TR_CTRL cannot be written while busy, so the port decode is taken from a
  // flop. It is current from the edge after a write, before any start.
  reg [AST_MAX_PORTS-1:0] tr_port_q;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) tr_port_q <= {AST_MAX_PORTS{1'b0}};
    else tr_port_q <= tr_port_bit;
  end

  // The compare finds no fail in a transparent run, which issues no march op,
  // and the engine none outside one, so the two fail sources are ORed and
  // run_transparent stays off the path to the FIFO slot enables.
  wire [AST_MAX_PORTS-1:0] fifo_ports_ks = fail_ports_ks | ({AST_MAX_PORTS{tr_fail_ks}} & tr_port_q);
  wire [ALL_DATA_W-1:0] fifo_bits_ks = run_transparent ? {AST_MAX_PORTS{tr_bits_ks}} : fail_bits_ks;
  wire [AST_ADDR_W-1:0] fifo_addr_ks = run_transparent ? cfg_tr_base : tag_addr_ks;
  wire [AST_ENTRY_W-1:0] fifo_entry_ks = run_transparent ? tr_entry_ks : tag_entry_ks;
  wire [AST_OPIDX_W-1:0] fifo_index_ks = run_transparent ? {AST_OPIDX_W{1'b0}} : tag_index_ks;
  wire [AST_LOOP0_W-1:0] fifo_loop0_ks = run_transparent ? {AST_LOOP0_W{1'b0}} : tag_loop0_ks;
  wire [AST_LOOP1_W-1:0] fifo_loop1_ks = run_transparent ? {AST_LOOP1_W{1'b0}} : tag_loop1_ks;
  wire [AST_OPNUM_W-1:0] fifo_num_ks = run_transparent ? tr_num_ks : tag_num_ks;

  assign fail_any_ks = cmp_fail_any_ks | tr_fail_ks;

  // The early SKIP compare takes the compare's stage C op number in both
  // modes. A transparent run keeps SKIP at 0, where every op number passes.

  ast_fail_fifo u_fail_fifo (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .fail_ports_ks  (fifo_ports_ks),
      .fail_bits_ks   (fifo_bits_ks),
      .tag_addr_ks    (fifo_addr_ks),
      .tag_entry_ks   (fifo_entry_ks),
      .tag_index_ks   (fifo_index_ks),
      .tag_loop0_ks   (fifo_loop0_ks),
      .tag_loop1_ks   (fifo_loop1_ks),
      .tag_num_ks     (fifo_num_ks),
      .tag_num_cs     (tag_num_cs),
      .run_mode       (run_mode),
      .run_start      (run_start),
      .pass_start     (pass_start),
      .pass_rerun     (pass_rerun),
      .resume_set     (resume_set),
      .resume_op      (resume_op),
      .pop            (pop),
      .stop_hit       (stop_hit),
      .stop_run       (stop_run),
      .stop_fs        (stop_fs),
      .overflow       (overflow),
      .fifo_count     (fifo_count),
      .head_valid     (head_valid),
      .head_port      (head_port),
      .head_addr      (head_addr),
      .head_bits      (head_bits),
      .head_entry     (head_entry),
      .head_index     (head_index),
      .head_loop0     (head_loop0),
      .head_loop1     (head_loop1),
      .head_num       (head_num),
      .skip_pos       (skip_pos),
      .resume_pos     (resume_pos),
      .resume_valid   (resume_valid),
      .stored_ports_fs(stored_ports_fs)
  );

  // ==========================================================================
  // Fail events
  // ==========================================================================
  // The events are the compare's stage K registers, so every failing read
  // appears once, unfiltered by SKIP or a full FIFO. The compare flags no port
  // during a transparent run.
  assign fail_event_valid = fail_ports_ks;
  assign fail_event_bits  = fail_bits_ks;

  genvar event_port;
  generate
    for (event_port = 0; event_port < AST_MAX_PORTS; event_port = event_port + 1) begin : g_event
      if (event_port < NUM_PORTS) begin : g_used
        assign fail_event_addr[event_port*AST_ADDR_W+:AST_ADDR_W] = tag_addr_ks;
      end else begin : g_unused
        assign fail_event_addr[event_port*AST_ADDR_W+:AST_ADDR_W] = {AST_ADDR_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Fail counters
  // ==========================================================================
  // The compare records feed the counters directly, so a transparent
  // signature record is logged but never counted as a failing read.
  ast_fail_count u_fail_count (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .run_mode       (run_mode),
      .pass_start     (pass_start),
      .count_clear    (count_clear),
      .io_select      (cfg_io_select),
      .grp_cmux_log2  (geo_cmux_log2),
      .fail_ports_ks  (fail_ports_ks),
      .fail_bits_ks   (fail_bits_ks),
      .tag_addr_ks    (tag_addr_ks),
      .tag_entry_ks   (tag_entry_ks),
      .tag_loop0_ks   (tag_loop0_ks),
      .tag_loop1_ks   (tag_loop1_ks),
      .stored_ports_fs(stored_ports_fs),
      .fail_total     (fail_total),
      .fail_rows      (fail_rows),
      .io_count       (io_count)
  );

  // ==========================================================================
  // Transparent engine
  // ==========================================================================
  wire [ALL_DATA_W-1:0] port_width_masks;

  genvar wp;
  generate
    for (wp = 0; wp < AST_MAX_PORTS; wp = wp + 1) begin : g_width
      if (wp < NUM_PORTS) begin : g_port_mask
        localparam integer WIDTH = ast_port_width(AST_PORT_WIDTH, wp);
        assign port_width_masks[wp*AST_DATA_W+:AST_DATA_W] =
            {AST_DATA_W{1'b1}} >> (AST_DATA_W - WIDTH);
      end else begin : g_no_mask
        assign port_width_masks[wp*AST_DATA_W+:AST_DATA_W] = {AST_DATA_W{1'b0}};
      end
    end
  endgenerate

  // verilator lint_off UNUSEDSIGNAL
  wire tr_busy;
  // verilator lint_on UNUSEDSIGNAL

  ast_transparent u_transparent (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .run_start  (run_start),
      .tr_go      (tr_go),
      .cfg_order  (cfg_order),
      .slice_log2 ({1'b0, cfg_tr_size} + TR_SIZE_MIN_LOG2),
      .slice_base (cfg_tr_base),
      .grp_lat    (grp_lat),
      .width_mask (port_width_masks[cfg_tr_port*AST_DATA_W+:AST_DATA_W]),
      .cap_data_cs(cap_data_cs[cfg_tr_port*AST_DATA_W+:AST_DATA_W]),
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

endmodule
