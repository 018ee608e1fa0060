// ============================================================================
// ast_sequencer.v : run control, group stepping and op issue
// ============================================================================

module ast_sequencer #(
    parameter integer NUM_PORTS  = 1,
    parameter         PORT_WORDS = {8{17'd16}},
    parameter         PORT_CMUX  = {8{6'd1}},
    parameter         PORT_LAT   = {8{2'd1}},
    parameter         PORT_GROUP = {8{3'd0}}
) (
    input  wire         clk,
    input  wire         rst_n,
    // configuration
    input  wire [511:0] cfg_order,
    input  wire [  2:0] cfg_loop0_first,
    input  wire [  3:0] cfg_loop0_count,
    input  wire [  4:0] cfg_loop1_first,
    input  wire [  4:0] cfg_loop1_count,
    input  wire [ 31:0] cfg_pause0,
    input  wire [ 31:0] cfg_pause1,
    input  wire [  7:0] cfg_port_en,
    input  wire [ 31:0] cfg_grant_timeout,
    // commands, START, ABORT and CONTINUE and the start code split into
    // cmd_* without and access_* with the register access of this cycle,
    // which bus_valid selects
    input  wire         cmd_start,
    input  wire         cmd_abort,
    input  wire         cmd_continue,
    input  wire [  1:0] cmd_mode,
    input  wire         cmd_transparent,
    input  wire [  3:0] cmd_start_err,
    input  wire         bus_valid,
    input  wire         access_start,
    input  wire         access_abort,
    input  wire         access_continue,
    input  wire [  3:0] access_start_err,
    // transparent engine
    input  wire [  2:0] cfg_tr_port,
    output wire         tr_go,
    input  wire         tr_end,
    output reg          run_transparent,
    output reg          st_tr_abort_held,
    // hold handshake
    output reg  [  7:0] hold_req,
    input  wire [  7:0] hold_ack,
    output reg  [  7:0] test_mode,
    // group geometry
    output reg  [ 16:0] geo_words,
    output reg  [ 16:0] geo_rows,
    output reg  [  2:0] geo_cmux_log2,
    output reg  [  4:0] geo_abits,
    // address generator
    output wire [  2:0] ag_order,
    output wire         ag_down,
    output wire [  4:0] ag_i,
    output wire         ag_load,
    output wire         ag_step,
    input  wire         ag_last,
    // issue stage
    output reg          op_valid_is,
    output reg          op_read_is,
    output wire [  7:0] op_ports_is,
    output reg  [  1:0] op_cls_is,
    output reg          op_pa_is,
    output reg          op_pb_is,
    output reg  [  2:0] op_bg_is,
    output reg          op_inv_is,
    output reg  [  3:0] op_entry_is,
    output reg  [  2:0] op_index_is,
    output reg  [  3:0] op_loop0_is,
    output reg  [  4:0] op_loop1_is,
    output reg  [ 39:0] op_num_is,
    output reg  [  1:0] grp_lat,
    // fail path
    input  wire         fail_any_ks,
    input  wire         stop_hit,
    input  wire         stop_fs,
    input  wire [  4:0] fifo_count,
    output reg  [  1:0] run_mode,
    output wire         run_start,
    output wire         pass_start,
    output wire         pass_rerun,
    output wire         resume_set,
    output wire [ 39:0] resume_op,
    // status
    output wire         st_busy,
    output reg          st_done,
    output reg          st_pass,
    output reg          st_stopped,
    output reg          st_wait_drain,
    output reg          st_aborted,
    output reg          st_fail_seen,
    output reg          st_timeout,
    output reg  [  3:0] st_err,
    output reg  [  2:0] st_group,
    output reg  [  7:0] st_untested
);

  `include "ast_defs.vh"
  `include "ast_cfg_fn.vh"

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_RUN = 3'd2;
  localparam [STATE_W-1:0] ST_HALT = 3'd3;
  localparam [STATE_W-1:0] ST_ABORT = 3'd4;

  localparam integer DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_BASE = 3'd3;
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;

  localparam integer COUNT_W = 32;

  // --------------------------------------------------------------------------
  // Group constants
  // --------------------------------------------------------------------------
  wire [AST_MAX_GROUPS*AST_MAX_PORTS-1:0] tab_ports;
  wire [AST_MAX_GROUPS*AST_LAT_W-1:0] tab_lat;
  wire [AST_MAX_GROUPS*AST_WORDS_W-1:0] tab_words;
  wire [AST_MAX_GROUPS*AST_WORDS_W-1:0] tab_rows;
  wire [AST_MAX_GROUPS*AST_CMUX_LOG2_W-1:0] tab_cmux_log2;
  wire [AST_MAX_GROUPS*5-1:0] tab_abits;

  genvar gi;
  generate
    for (gi = 0; gi < AST_MAX_GROUPS; gi = gi + 1) begin : g_group
      localparam integer WORDS = ast_group_words(PORT_WORDS, PORT_GROUP, NUM_PORTS, gi);
      localparam integer CMUX = ast_group_cmux(PORT_CMUX, PORT_GROUP, NUM_PORTS, gi);
      localparam integer ROWS = (CMUX > 0) ? WORDS / CMUX : WORDS;
      localparam integer LAT = ast_group_lat(PORT_LAT, PORT_GROUP, NUM_PORTS, gi);
      localparam integer CMUX_LOG2 = ast_clog2(CMUX);
      localparam integer ABITS = ast_clog2(WORDS);
      assign tab_ports[gi*AST_MAX_PORTS+:AST_MAX_PORTS] = ast_group_ports(
          PORT_GROUP, NUM_PORTS, gi
      );
      assign tab_lat[gi*AST_LAT_W+:AST_LAT_W] = LAT[AST_LAT_W-1:0];
      assign tab_words[gi*AST_WORDS_W+:AST_WORDS_W] = WORDS[AST_WORDS_W-1:0];
      assign tab_rows[gi*AST_WORDS_W+:AST_WORDS_W] = ROWS[AST_WORDS_W-1:0];
      assign tab_cmux_log2[gi*AST_CMUX_LOG2_W+:AST_CMUX_LOG2_W] = CMUX_LOG2[AST_CMUX_LOG2_W-1:0];
      assign tab_abits[gi*5+:5] = ABITS[4:0];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] state;
  reg [AST_MAX_PORTS-1:0] run_ports;
  reg [AST_MAX_PORTS-1:0] grp_ports;
  reg [AST_MAX_PORTS-1:0] done_ports;
  wire grant_count_one;
  reg [DRAIN_W-1:0] drain_count;
  reg [DRAIN_W-1:0] abort_count;
  reg stopping;
  reg issue_done;
  reg pausing;
  wire pause_count_one;

  // full counts, read only by the checkers
  // verilator lint_off UNUSEDSIGNAL
  wire [COUNT_W-1:0] grant_count;
  wire [COUNT_W-1:0] pause_count;
  // verilator lint_on UNUSEDSIGNAL
  reg cur_valid;
  reg [AST_ROM_W-1:0] cur_element;
  wire [AST_OPNUM_W-1:0] op_count;

  // --------------------------------------------------------------------------
  // Group selection
  // --------------------------------------------------------------------------
  reg [AST_MAX_GROUPS-1:0] march_groups;
  reg [AST_MAX_GROUPS-1:0] tr_groups;
  reg [AST_MAX_GROUPS-1:0] run_groups;
  reg [AST_GROUP_W-1:0] march_first;
  reg [AST_GROUP_W-1:0] tr_first;
  reg [AST_GROUP_W-1:0] next_group;
  reg next_exists;
  integer g;

  // a transparent run holds the TR_CTRL port alone
  wire [AST_MAX_PORTS-1:0] tr_port_bit = {{(AST_MAX_PORTS - 1) {1'b0}}, 1'b1} << cfg_tr_port;
  wire [AST_MAX_PORTS-1:0] march_ports = cfg_port_en & EXIST_PORTS;
  wire [AST_MAX_PORTS-1:0] tr_ports = tr_port_bit & EXIST_PORTS;
  wire [AST_MAX_PORTS-1:0] start_ports = cmd_transparent ? tr_ports : march_ports;

  // The first group is found for both kinds of run, so the TRANSPARENT value
  // of a start write, which arrives late, only selects between them.
  always @* begin
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      march_groups[g] = |(march_ports & tab_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
      tr_groups[g]    = |(tr_ports & tab_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
      run_groups[g]   = |(run_ports & tab_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
    end
    march_first = {AST_GROUP_W{1'b0}};
    tr_first    = {AST_GROUP_W{1'b0}};
    for (g = AST_MAX_GROUPS - 1; g >= 0; g = g - 1) begin
      if (march_groups[g]) march_first = g[AST_GROUP_W-1:0];
      if (tr_groups[g]) tr_first = g[AST_GROUP_W-1:0];
    end
    next_group  = {AST_GROUP_W{1'b0}};
    next_exists = 1'b0;
    for (g = AST_MAX_GROUPS - 1; g >= 0; g = g - 1) begin
      if (run_groups[g] && g > st_group) begin
        next_group  = g[AST_GROUP_W-1:0];
        next_exists = 1'b1;
      end
    end
  end

  wire [AST_GROUP_W-1:0] first_group = cmd_transparent ? tr_first : march_first;
  wire [AST_MAX_PORTS-1:0] march_load = tab_ports[march_first*AST_MAX_PORTS+:AST_MAX_PORTS] &
      march_ports;
  wire [AST_MAX_PORTS-1:0] tr_load = tab_ports[tr_first*AST_MAX_PORTS+:AST_MAX_PORTS] & tr_ports;
  wire [AST_MAX_PORTS-1:0] next_load = tab_ports[next_group*AST_MAX_PORTS+:AST_MAX_PORTS] &
      run_ports;

  wire [AST_GROUP_W-1:0] load_group = (state == ST_IDLE) ? first_group : next_group;
  wire [AST_MAX_PORTS-1:0] load_ports =
      (state == ST_IDLE) ? (cmd_transparent ? tr_load : march_load) : next_load;

  // --------------------------------------------------------------------------
  // Look-ahead
  // --------------------------------------------------------------------------
  wire head_valid;
  wire head_end;
  wire [AST_ENTRY_W-1:0] head_entry;
  wire [AST_ROM_W-1:0] head_element;
  wire [2:0] head_bg;
  wire head_inv;
  wire [AST_LOOP0_W-1:0] head_loop0;
  wire [AST_LOOP1_W-1:0] head_loop1;
  wire head_pause;
  wire head_pause_sel;
  wire restart;
  wire take_element;

  ast_lookahead u_lookahead (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (restart),
      .pop            (take_element),
      .cfg_order      (cfg_order),
      .cfg_loop0_first(cfg_loop0_first),
      .cfg_loop0_count(cfg_loop0_count),
      .cfg_loop1_first(cfg_loop1_first),
      .cfg_loop1_count(cfg_loop1_count),
      .abits          (geo_abits),
      .head_valid     (head_valid),
      .head_end       (head_end),
      .head_entry     (head_entry),
      .head_element   (head_element),
      .head_order     (ag_order),
      .head_down      (ag_down),
      .head_i         (ag_i),
      .head_bg        (head_bg),
      .head_inv       (head_inv),
      .head_loop0     (head_loop0),
      .head_loop1     (head_loop1),
      .head_pause     (head_pause),
      .head_pause_sel (head_pause_sel)
  );

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  wire idle = (state == ST_IDLE);
  wire held = (state == ST_WAIT) || (state == ST_RUN) || (state == ST_HALT);

  // An ABORT after a transparent grant waits for the engine to end, because
  // stopping mid-march would leave inverted words in the slice.
  wire tr_holding = run_transparent && (state == ST_RUN);
  wire start_command = bus_valid ? access_start : cmd_start;
  wire abort_command = bus_valid ? access_abort : cmd_abort;
  wire continue_command = bus_valid ? access_continue : cmd_continue;
  wire [AST_ERR_W-1:0] start_code = bus_valid ? access_start_err : cmd_start_err;
  wire start_refused = start_command && idle && (start_code != AST_ERR_NONE);
  wire start_busy = start_command && !idle && !abort_command;

  // The run and pass starts reach hundreds of flops, so they are decided for
  // both values of bus_valid from flops, and the late bus_valid only selects.
  wire start_ok_access = access_start && idle && (access_start_err == AST_ERR_NONE);
  wire start_ok_kept = cmd_start && idle && (cmd_start_err == AST_ERR_NONE);
  wire start_ok = bus_valid ? start_ok_access : start_ok_kept;

  wire abort_able = held && !tr_holding;
  wire abort_now_access = access_abort && abort_able;
  wire abort_now_kept = cmd_abort && abort_able;
  wire abort_now = bus_valid ? abort_now_access : abort_now_kept;

  wire grant_held = (state == ST_WAIT) && ((hold_ack & grp_ports) == grp_ports);
  wire halt_stopped = (state == ST_HALT) && st_stopped;
  wire rerun_ready = (state == ST_HALT) && st_wait_drain && (fifo_count == 5'd0);
  wire rerun_access = ((halt_stopped && access_continue) || rerun_ready) && !abort_now_access;
  wire rerun_kept = ((halt_stopped && cmd_continue) || rerun_ready) && !abort_now_kept;
  wire pass_go_access = (grant_held && !abort_now_access) || rerun_access;
  wire pass_go_kept = (grant_held && !abort_now_kept) || rerun_kept;
  wire pass_go = bus_valid ? pass_go_access : pass_go_kept;

  wire grant = bus_valid ? (grant_held && !abort_now_access) : (grant_held && !abort_now_kept);
  wire timeout = (state == ST_WAIT) && !grant && !abort_now &&
      (cfg_grant_timeout != 32'd0) && grant_count_one;

  // --------------------------------------------------------------------------
  // Pause lengths
  // --------------------------------------------------------------------------
  // The non-zero tests of the pause registers are copied here one cycle late.
  // The copy is current whenever it is used, because a pause is taken at least
  // one cycle after the start edge and PAUSE0 and PAUSE1 cannot be written
  // while busy.
  reg pause0_set;
  reg pause1_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause0_set <= 1'b0;
      pause1_set <= 1'b0;
    end else begin
      pause0_set <= (cfg_pause0 != 32'd0);
      pause1_set <= (cfg_pause1 != 32'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Issue decision
  // --------------------------------------------------------------------------
  wire running = (state == ST_RUN);
  wire halt_issue = running && (stopping || (stop_fs && run_mode != AST_MODE_NORMAL));
  wire issue_en = running && !halt_issue && !run_transparent;

  wire [AST_OPCNT_W-1:0] cur_ops = cur_element[0+:AST_OPCNT_W];
  wire [AST_OPIDX_W-1:0] op_next_index = op_index_is + 3'd1;
  wire cur_addr_done = cur_valid && (op_next_index == cur_ops);
  wire [COUNT_W-1:0] head_pause_len = head_pause_sel ? cfg_pause1 : cfg_pause0;
  wire head_pauses = head_pause && (head_pause_sel ? pause1_set : pause0_set);
  wire want_head = !issue_done && (cur_valid ? (cur_addr_done && ag_last) : !pausing);
  wire pause_over = pausing && pause_count_one;

  assign take_element = issue_en &&
      ((want_head && head_valid && !head_end && !head_pauses) || pause_over);
  wire take_pause = issue_en && want_head && head_valid && !head_end && head_pauses;
  wire take_end = issue_en && want_head && head_valid && head_end;
  wire step_addr = issue_en && cur_addr_done && !ag_last;
  wire next_op = issue_en && cur_valid && !cur_addr_done;
  wire issue = take_element || step_addr || next_op;

  // A stopping record of the last op logs at the release edge, a cycle before
  // stop_fs, so stop_hit from the FIFO turns that release into a stop.
  wire pass_end = running && issue_done && !halt_issue && (drain_count == 3'd0) && !abort_now;
  wire end_stop = pass_end && stop_hit && (run_mode != AST_MODE_NORMAL);
  wire pass_complete = (pass_end && !end_stop) || (tr_holding && tr_end);
  wire pass_stopped = (halt_issue && (drain_count == 3'd0) && !abort_now) || end_stop;
  wire group_end = pass_complete || timeout;

  assign ag_load = take_element;
  assign ag_step = step_addr;
  assign run_start = start_ok;
  assign pass_start = pass_go;
  assign pass_rerun = bus_valid ? rerun_access : rerun_kept;
  assign resume_set = pass_stopped;
  assign resume_op = op_count;
  assign op_ports_is = grp_ports;
  assign st_busy = !idle;
  assign tr_go = grant && run_transparent;

  // --------------------------------------------------------------------------
  // Op selection
  // --------------------------------------------------------------------------
  localparam integer PADDED_W = AST_OPCNT_W + 8 * AST_OP_W;

  // padded so that every 3-bit op index selects a defined slot
  wire [PADDED_W-1:0] cur_padded = {{(PADDED_W - AST_ROM_W) {1'b0}}, cur_element};
  reg  [AST_OP_W-1:0] op_word;

  always @* begin
    if (take_element) op_word = head_element[AST_OPCNT_W+:AST_OP_W];
    else if (step_addr) op_word = cur_element[AST_OPCNT_W+:AST_OP_W];
    else op_word = cur_padded[AST_OPCNT_W+op_next_index*AST_OP_W+:AST_OP_W];
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------
  wire fail_seen_next = st_fail_seen || fail_any_ks;

  // Decisions as they are when no ABORT acts in this cycle. The run control
  // below takes them after ABORT, so the late command path meets only the
  // last selection.
  wire timeout_held = (state == ST_WAIT) && !grant_held &&
      (cfg_grant_timeout != 32'd0) && grant_count_one;
  wire pass_end_held = running && issue_done && !halt_issue && (drain_count == 3'd0);
  wire pass_complete_held = (pass_end_held && !(stop_hit && (run_mode != AST_MODE_NORMAL))) ||
      (tr_holding && tr_end);
  wire run_end_held = ((pass_complete_held || timeout_held) && !next_exists) ||
      ((state == ST_ABORT) && (abort_count == 3'd0));
  wire [AST_MAX_PORTS-1:0] done_ports_next =
      pass_complete_held ? (done_ports | grp_ports) : done_ports;
  wire [AST_MAX_PORTS-1:0] untested_next = run_ports & ~done_ports_next;
  wire resume_held = (state == ST_HALT) &&
      ((st_stopped && continue_command) || (st_wait_drain && (fifo_count == 5'd0)));

  wire group_next_held = (pass_complete_held || timeout_held) && next_exists;
  wire pass_stopped_held = (halt_issue && (drain_count == 3'd0)) ||
      (pass_end_held && stop_hit && (run_mode != AST_MODE_NORMAL));

  // The look-ahead restarts in every idle cycle and at every edge that ends a
  // pass or a wait, before the stop, ABORT and next-group decisions, so the
  // late command and stop_hit paths do not reach it. Each such edge leaves
  // the pass, and a restart where the run then ends is never seen.
  assign restart = idle || pass_end_held || (halt_issue && (drain_count == 3'd0)) ||
      timeout_held || (tr_holding && tr_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= ST_IDLE;
      run_ports        <= {AST_MAX_PORTS{1'b0}};
      grp_ports        <= {AST_MAX_PORTS{1'b0}};
      done_ports       <= {AST_MAX_PORTS{1'b0}};
      hold_req         <= {AST_MAX_PORTS{1'b0}};
      test_mode        <= {AST_MAX_PORTS{1'b0}};
      abort_count      <= {DRAIN_W{1'b0}};
      run_mode         <= AST_MODE_NORMAL;
      geo_words        <= {AST_WORDS_W{1'b0}};
      geo_rows         <= {AST_WORDS_W{1'b0}};
      geo_cmux_log2    <= {AST_CMUX_LOG2_W{1'b0}};
      geo_abits        <= 5'd0;
      grp_lat          <= {AST_LAT_W{1'b0}};
      st_done          <= 1'b0;
      st_pass          <= 1'b0;
      st_stopped       <= 1'b0;
      st_wait_drain    <= 1'b0;
      st_aborted       <= 1'b0;
      st_fail_seen     <= 1'b0;
      st_timeout       <= 1'b0;
      st_err           <= AST_ERR_NONE;
      st_group         <= {AST_GROUP_W{1'b0}};
      st_untested      <= {AST_MAX_PORTS{1'b0}};
      run_transparent  <= 1'b0;
      st_tr_abort_held <= 1'b0;
    end else begin
      // start
      if (start_ok) begin
        run_ports        <= start_ports;
        run_transparent  <= cmd_transparent;
        st_tr_abort_held <= 1'b0;
        done_ports       <= {AST_MAX_PORTS{1'b0}};
        run_mode         <= cmd_mode;
        st_done          <= 1'b0;
        st_pass          <= 1'b0;
        st_stopped       <= 1'b0;
        st_wait_drain    <= 1'b0;
        st_aborted       <= 1'b0;
        st_timeout       <= 1'b0;
        st_err           <= AST_ERR_NONE;
      end else if (start_refused) begin
        st_done <= 1'b1;
        st_pass <= 1'b0;
        st_err  <= start_code;
      end else if (start_busy) begin
        st_err <= AST_ERR_BUSY;
      end

      if (start_ok) st_fail_seen <= 1'b0;
      else if (fail_any_ks) st_fail_seen <= 1'b1;

      // group load at the start edge and at every move to the next group
      if (start_ok || (group_next_held && !abort_now)) begin
        state         <= ST_WAIT;
        st_group      <= load_group;
        grp_ports     <= load_ports;
        hold_req      <= load_ports;
        geo_words     <= tab_words[load_group*AST_WORDS_W+:AST_WORDS_W];
        geo_rows      <= tab_rows[load_group*AST_WORDS_W+:AST_WORDS_W];
        geo_cmux_log2 <= tab_cmux_log2[load_group*AST_CMUX_LOG2_W+:AST_CMUX_LOG2_W];
        geo_abits     <= tab_abits[load_group*5+:5];
        grp_lat       <= tab_lat[load_group*AST_LAT_W+:AST_LAT_W];
      end else if (abort_now) begin
        state         <= ST_ABORT;
        st_stopped    <= 1'b0;
        st_wait_drain <= 1'b0;
      end else if (run_end_held) begin
        state <= ST_IDLE;
        hold_req <= {AST_MAX_PORTS{1'b0}};
        st_done <= 1'b1;
        st_aborted <= (state == ST_ABORT) || st_tr_abort_held || (tr_holding && abort_command);
        st_pass     <= (state != ST_ABORT) && !st_tr_abort_held && !(tr_holding && abort_command) &&
            !fail_seen_next && (untested_next == 0);
      end else if (grant_held) begin
        state <= ST_RUN;
      end else if (pass_stopped_held) begin
        state <= ST_HALT;
        if (run_mode == AST_MODE_RERUN) st_wait_drain <= 1'b1;
        else st_stopped <= 1'b1;
      end else if (resume_held) begin
        state         <= ST_RUN;
        st_stopped    <= 1'b0;
        st_wait_drain <= 1'b0;
      end

      // Test mode is set by the grant and cleared by the release, written
      // per state so that the late stop_hit path meets only the clear.
      // Test mode is always low while waiting for a grant.
      if (state == ST_WAIT) test_mode <= grant ? grp_ports : {AST_MAX_PORTS{1'b0}};
      else if (idle || pass_complete || (state == ST_ABORT && abort_count == 3'd0))
        test_mode <= {AST_MAX_PORTS{1'b0}};

      // The drain after an ABORT is loaded in every cycle before it, so the
      // late command path does not reach it. grp_lat only changes at a group
      // load, which an ABORT never meets in the same cycle.
      if (state != ST_ABORT) abort_count <= grp_lat + DRAIN_BASE;
      else if (abort_count != 3'd0) abort_count <= abort_count - 3'd1;
      if (group_end) done_ports <= done_ports_next;
      if (timeout) st_timeout <= 1'b1;

      // the same as the run_end branch above, with ABORT taken last
      if (start_ok) st_untested <= {AST_MAX_PORTS{1'b0}};
      else if (run_end_held && !abort_now) st_untested <= untested_next;
      if (tr_holding && abort_command) st_tr_abort_held <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid   <= 1'b0;
      cur_element <= {AST_ROM_W{1'b0}};
      issue_done  <= 1'b0;
      pausing     <= 1'b0;
      stopping    <= 1'b0;
      drain_count <= {DRAIN_W{1'b0}};
    end else if (pass_go) begin
      cur_valid   <= 1'b0;
      issue_done  <= 1'b0;
      pausing     <= 1'b0;
      stopping    <= 1'b0;
      drain_count <= grp_lat + DRAIN_BASE;
    end else begin
      if (halt_issue) stopping <= 1'b1;

      if (take_element) begin
        cur_valid   <= 1'b1;
        cur_element <= head_element;
        pausing     <= 1'b0;
      end else if (take_pause || take_end) begin
        cur_valid <= 1'b0;
      end

      if (take_pause) begin
        pausing <= 1'b1;
      end

      if (take_end) issue_done <= 1'b1;

      if (issue) begin
        drain_count <= grp_lat + DRAIN_BASE;
      end else if (drain_count != 3'd0) begin
        drain_count <= drain_count - 3'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant timeout and pause counts
  // --------------------------------------------------------------------------
  // The timeout count is loaded in every cycle outside the wait and at its
  // last count, which covers each load of a group without the late stop_hit
  // and command paths behind group_next. A grant or ABORT that overrides the
  // timeout leaves the wait, so that load is never seen.
  ast_down_count #(
      .WIDTH(COUNT_W)
  ) u_grant_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      ((state != ST_WAIT) || grant_count_one),
      .load_value(cfg_grant_timeout),
      .dec       (1'b1),
      .count     (grant_count),
      .at_one    (grant_count_one)
  );

  // The head's pause length is loaded in every cycle outside a pause, so the
  // load is free of the issue decision. A pause of P starts at P and ends at
  // a count of 1, which needs no decrement at the load.
  ast_down_count #(
      .WIDTH(COUNT_W)
  ) u_pause_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (!pausing),
      .load_value(head_pause_len),
      .dec       (issue_en && pausing && !pause_count_one),
      .count     (pause_count),
      .at_one    (pause_count_one)
  );

  // --------------------------------------------------------------------------
  // Op counter
  // --------------------------------------------------------------------------
  // The op number is two halves. The carry into the upper half is registered
  // as the lower half being all ones, so no edge sees a 40-bit carry chain.
  localparam integer COUNT_LOW_W = AST_OPNUM_W / 2;
  localparam integer COUNT_HIGH_W = AST_OPNUM_W - COUNT_LOW_W;
  localparam [COUNT_LOW_W-1:0] COUNT_LOW_LAST = {COUNT_LOW_W{1'b1}};

  reg [COUNT_LOW_W-1:0] count_low;
  reg [COUNT_HIGH_W-1:0] count_high;
  reg count_low_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low      <= {COUNT_LOW_W{1'b0}};
      count_high     <= {COUNT_HIGH_W{1'b0}};
      count_low_full <= 1'b0;
    end else if (pass_go) begin
      count_low      <= {COUNT_LOW_W{1'b0}};
      count_high     <= {COUNT_HIGH_W{1'b0}};
      count_low_full <= 1'b0;
    end else if (issue) begin
      count_low      <= count_low + 1'b1;
      count_low_full <= (count_low == COUNT_LOW_LAST - 1'b1);
      if (count_low_full) count_high <= count_high + 1'b1;
    end
  end

  assign op_count = {count_high, count_low};

  // --------------------------------------------------------------------------
  // Issue stage registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_is <= 1'b0;
      op_read_is  <= 1'b0;
      op_cls_is   <= AST_CLS_ALL;
      op_pa_is    <= 1'b0;
      op_pb_is    <= 1'b0;
      op_bg_is    <= AST_BG_SOLID;
      op_inv_is   <= 1'b0;
      op_entry_is <= {AST_ENTRY_W{1'b0}};
      op_index_is <= {AST_OPIDX_W{1'b0}};
      op_loop0_is <= {AST_LOOP0_W{1'b0}};
      op_loop1_is <= {AST_LOOP1_W{1'b0}};
      op_num_is   <= {AST_OPNUM_W{1'b0}};
    end else begin
      op_valid_is <= issue;
      if (issue) begin
        op_read_is  <= op_word[AST_OP_RD_BIT];
        op_cls_is   <= op_word[AST_OP_CLS_LSB+:2];
        op_pa_is    <= op_word[AST_OP_PA_BIT];
        op_pb_is    <= op_word[AST_OP_PB_BIT];
        op_index_is <= next_op ? op_next_index : {AST_OPIDX_W{1'b0}};
        op_num_is   <= op_count;
      end
      if (take_element) begin
        op_bg_is    <= head_bg;
        op_inv_is   <= head_inv;
        op_entry_is <= head_entry;
        op_loop0_is <= head_loop0;
        op_loop1_is <= head_loop1;
      end
    end
  end

endmodule
