// ============================================================================
// ast_sequencer_cov.sv : sequencer cover points
// ============================================================================

module ast_sequencer_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] state,
    input logic        ag_load,
    input logic [ 2:0] ag_order,
    input logic        ag_down,
    input logic [ 1:0] grp_lat,
    input logic        op_valid_is,
    input logic        op_read_is,
    input logic [ 1:0] op_cls_is,
    input logic [ 2:0] op_bg_is,
    input logic        op_inv_is,
    input logic [ 1:0] run_mode,
    input logic        run_transparent,
    input logic        start_refused,
    input logic        start_busy,
    input logic [ 3:0] start_code,
    input logic        take_pause,
    input logic        take_element,
    input logic        head_pause_sel,
    input logic [31:0] cfg_pause0,
    input logic [31:0] cfg_pause1,
    input logic        pausing,
    input logic        timeout,
    input logic        abort_now,
    input logic        st_stopped,
    input logic        st_wait_drain,
    input logic [ 4:0] fifo_count,
    input logic        stop_hit,
    input logic        pass_stopped,
    input logic        pass_start,
    input logic        run_start,
    input logic        pass_rerun,
    input logic        st_tr_abort_held,
    input logic        pass_end_held,
    input logic        fail_any_ks
);

  `include "ast_defs.vh"

  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_HALT = 3'd3;

  localparam integer ORDERS = 6;
  localparam integer BACKGROUNDS = 5;
  localparam integer FIRST_CODE = 1;
  localparam integer LAST_CODE = 8;

  // pause lengths whose load is covered
  localparam integer PAUSE_POINTS = 3;
  localparam [PAUSE_POINTS*32-1:0] PAUSE_LENGTH = {32'hFFFF_FFFF, 32'd2, 32'd1};

  // read classes of the element ROM (no ROM element reads with class ODD)
  localparam integer READ_CLASSES = 3;
  localparam [READ_CLASSES*2-1:0] READ_CLASS = {AST_CLS_MASK, AST_CLS_EVEN, AST_CLS_ALL};

  default clocking cb @(posedge clk);
  endclocking

  wire [31:0] pause_length = head_pause_sel ? cfg_pause1 : cfg_pause0;

  // --------------------------------------------------------------------------
  // Reruns
  // --------------------------------------------------------------------------
  // A rerun in stop-on-fail mode is started by CONTINUE, in rerun-and-skip
  // mode by the FIFO running empty.
  wire continue_start = pass_start && pass_rerun && run_mode == AST_MODE_STOP;
  wire rerun_start = pass_start && pass_rerun && run_mode == AST_MODE_RERUN;
  logic in_rerun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_rerun <= 1'b0;
    else if (rerun_start) in_rerun <= 1'b1;
    else if (run_start || pass_start) in_rerun <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Hit counts, printed at the end of the run
  // --------------------------------------------------------------------------
  int order_hits  [       ORDERS] [2] [3];
  int bg_hits     [  BACKGROUNDS] [2];
  int read_hits   [ READ_CLASSES];
  int write_hits  [            4];
  int refusal_hits[LAST_CODE + 1];
  int pause_hits  [ PAUSE_POINTS];
  int named_hits  [string];

  function automatic void hit(input string name);
    if (named_hits.exists(name)) named_hits[name]++;
    else named_hits[name] = 1;
  endfunction

  // ==========================================================================
  // Address order, direction and group latency
  // ==========================================================================
  for (genvar order = 0; order < ORDERS; order++) begin : g_order
    for (genvar down = 0; down < 2; down++) begin : g_down
      for (genvar lat = 1; lat <= 3; lat++) begin : g_lat
        cov_order_dir_lat :
        cover property (disable iff (!rst_n)
            ag_load && ag_order == order && ag_down == down && grp_lat == lat)
          order_hits[order][down][lat-1]++;
      end
    end
  end

  // ==========================================================================
  // Background and random inversion
  // ==========================================================================
  for (genvar bg = 0; bg < BACKGROUNDS; bg++) begin : g_bg
    for (genvar inv = 0; inv < 2; inv++) begin : g_inv
      cov_bg_inv :
      cover property (disable iff (!rst_n) op_valid_is && op_bg_is == bg && op_inv_is == inv)
        bg_hits[bg][inv]++;
    end
  end

  // ==========================================================================
  // Bit classes
  // ==========================================================================
  for (genvar index = 0; index < READ_CLASSES; index++) begin : g_read_class
    cov_read_class :
    cover property (disable iff (!rst_n)
        op_valid_is && op_read_is && op_cls_is == READ_CLASS[index*2+:2])
      read_hits[index]++;
  end

  for (genvar cls = 0; cls < 4; cls++) begin : g_write_class
    cov_write_class :
    cover property (disable iff (!rst_n) op_valid_is && !op_read_is && op_cls_is == cls)
      write_hits[cls]++;
  end

  // ==========================================================================
  // Start refusals
  // ==========================================================================
  for (genvar code = FIRST_CODE; code <= LAST_CODE; code++) begin : g_refusal
    if (code == AST_ERR_BUSY) begin : g_busy
      cov_refusal :
      cover property (disable iff (!rst_n) start_busy) refusal_hits[code]++;
    end else begin : g_idle
      cov_refusal :
      cover property (disable iff (!rst_n) start_refused && start_code == code)
        refusal_hits[code]++;
    end
  end

  // ==========================================================================
  // Pauses and grant timeout
  // ==========================================================================
  for (genvar index = 0; index < PAUSE_POINTS; index++) begin : g_pause
    cov_pause_load :
    cover property (disable iff (!rst_n) take_pause && pause_length == PAUSE_LENGTH[index*32+:32])
      pause_hits[index]++;
  end

  // the element after a one-cycle pause is taken at the next edge
  cov_pause_one_cycle :
  cover property (disable iff (!rst_n) take_pause && pause_length == 32'd1 ##1 take_element)
    hit("cov_pause_one_cycle");

  cov_grant_timeout :
  cover property (disable iff (!rst_n) timeout) hit("cov_grant_timeout");

  // ==========================================================================
  // ABORT in each busy state
  // ==========================================================================
  cov_abort_wait :
  cover property (disable iff (!rst_n) abort_now && state == ST_WAIT && !run_transparent)
    hit("cov_abort_wait");

  cov_abort_run :
  cover property (disable iff (!rst_n) abort_now && state == ST_RUN && !run_transparent && !pausing)
    hit("cov_abort_run");

  cov_abort_pause :
  cover property (disable iff (!rst_n) abort_now && state == ST_RUN && pausing)
    hit("cov_abort_pause");

  cov_abort_stopped :
  cover property (disable iff (!rst_n) abort_now && state == ST_HALT && st_stopped)
    hit("cov_abort_stopped");

  cov_abort_drain :
  cover property (disable iff (!rst_n) abort_now && state == ST_HALT && st_wait_drain)
    hit("cov_abort_drain");

  cov_abort_tr_wait :
  cover property (disable iff (!rst_n) abort_now && state == ST_WAIT && run_transparent)
    hit("cov_abort_tr_wait");

  cov_abort_tr_held :
  cover property (disable iff (!rst_n) $rose(st_tr_abort_held)) hit("cov_abort_tr_held");

  // ==========================================================================
  // Stop-on-fail and rerun-and-skip
  // ==========================================================================
  cov_stop_on_fail :
  cover property (disable iff (!rst_n) pass_stopped && run_mode == AST_MODE_STOP)
    hit("cov_stop_on_fail");

  cov_continue :
  cover property (disable iff (!rst_n) continue_start) hit("cov_continue");

  cov_continue_full :
  cover property (disable iff (!rst_n) continue_start && fifo_count == AST_FIFO_CNT_W'(AST_FIFO_DEPTH))
    hit("cov_continue_full");

  cov_rerun_start :
  cover property (disable iff (!rst_n) rerun_start) hit("cov_rerun_start");

  // a rerun that overflows the FIFO again and stops
  cov_rerun_refill :
  cover property (disable iff (!rst_n) in_rerun && stop_hit && run_mode == AST_MODE_RERUN)
    hit("cov_rerun_refill");

  // ==========================================================================
  // Fail on the last read of a pass
  // ==========================================================================
  // Stage K holds the pass's last op in the cycle before the release edge.
  for (genvar lat = 1; lat <= 3; lat++) begin : g_final_read
    cov_final_read_fail :
    cover property (disable iff (!rst_n)
        pass_end_held && fail_any_ks && !run_transparent && grp_lat == lat)
      hit($sformatf("cov_final_read_fail[%0d]", lat));
  end

  // ==========================================================================
  // Report
  // ==========================================================================
  final begin
    foreach (order_hits[order, down, lat])
    $display(
        "cover cov_order_dir_lat[%0d][%0d][%0d] %0d",
        order,
        down,
        lat + 1,
        order_hits[order][down][lat]
    );
    foreach (bg_hits[bg, inv])
    $display("cover cov_bg_inv[%0d][%0d] %0d", bg, inv, bg_hits[bg][inv]);
    for (int index = 0; index < READ_CLASSES; index++)
    $display("cover cov_read_class[%0d] %0d", READ_CLASS[index*2+:2], read_hits[index]);
    foreach (write_hits[cls]) $display("cover cov_write_class[%0d] %0d", cls, write_hits[cls]);
    for (int code = FIRST_CODE; code <= LAST_CODE; code++)
    $display("cover cov_refusal[%0d] %0d", code, refusal_hits[code]);
    for (int index = 0; index < PAUSE_POINTS; index++)
    $display("cover cov_pause_load[%0d] %0d", PAUSE_LENGTH[index*32+:32], pause_hits[index]);
    foreach (named_hits[name]) $display("cover %s %0d", name, named_hits[name]);
  end

endmodule

bind ast_sequencer ast_sequencer_cov u_sequencer_cov (.*);
