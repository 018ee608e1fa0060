// ============================================================================
// seq_issue_top.sv : bubble-free issue proof harness
// ============================================================================

module seq_issue_top #(
    parameter integer CLUSTER = 0,
    parameter integer PASS_COVER = 0
) (
    input wire       clk,
    input wire       rst_n,
    input wire       cmd_start,
    input wire [7:0] hold_ack,
    input wire       fail_any_ks,
    input wire [4:0] fifo_count
);

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  // --------------------------------------------------------------------------
  // Program: w0, {{r0 BG v0} x2, r1w0 2^i} x2, PAUSE0, r0 down, END
  // --------------------------------------------------------------------------
  localparam [31:0] END = 32'hC000_0000;
  localparam [511:0] PROGRAM = {
    {8{END}},
    END,
    32'h0000_0022,
    32'h8000_0000,
    32'h4000_0011,
    32'h0000_0305,
    32'h4000_0010,
    32'h0000_7002,
    32'h0000_0000
  };
  localparam [31:0] PAUSE_LEN = 32'd2;

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;

  always @* begin
    if (initial_cycle) assume (!rst_n);
  end

  // One start, an immediate grant and no fails. These only narrow the
  // environment of the proofs, so a cover reached under them is reachable
  // there too, and the solver meets no free input on the way.
  reg start_sent = 1'b0;
  always @(posedge clk) if (!initial_cycle) start_sent <= 1'b1;

  always @* begin
    if (PASS_COVER != 0 && !initial_cycle) begin
      assume (rst_n);
      assume (cmd_start == !start_sent);
      assume (hold_ack == 8'hFF);
      assume (!fail_any_ks);
      assume (fifo_count == 5'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer and abstract address counter
  // --------------------------------------------------------------------------
  wire [ 7:0] hold_req;
  wire [ 7:0] test_mode;
  wire [16:0] geo_words;
  wire [16:0] geo_rows;
  wire [ 2:0] geo_cmux_log2;
  wire [ 4:0] geo_abits;
  wire [ 2:0] ag_order;
  wire        ag_down;
  wire [ 4:0] ag_i;
  wire        ag_load;
  wire        ag_step;
  reg         ag_last;
  wire        op_valid_is;
  wire        op_read_is;
  wire [ 7:0] op_ports_is;
  wire [ 1:0] op_cls_is;
  wire        op_pa_is;
  wire        op_pb_is;
  wire [ 2:0] op_bg_is;
  wire        op_inv_is;
  wire [ 3:0] op_entry_is;
  wire [ 2:0] op_index_is;
  wire [ 3:0] op_loop0_is;
  wire [ 4:0] op_loop1_is;
  wire [39:0] op_num_is;
  wire [ 1:0] grp_lat;
  wire [ 1:0] run_mode;
  wire        run_start;
  wire        pass_start;
  wire        pass_rerun;
  wire        resume_set;
  wire [39:0] resume_op;
  wire        st_busy;
  wire        st_done;
  wire        st_pass;
  wire        st_stopped;
  wire        st_wait_drain;
  wire        st_aborted;
  wire        st_fail_seen;
  wire        st_timeout;
  wire [ 3:0] st_err;
  wire [ 2:0] st_group;
  wire [ 7:0] st_untested;

  ast_sequencer #(
      .NUM_PORTS (AST_NUM_PORTS),
      .PORT_WORDS(AST_PORT_WORDS),
      .PORT_CMUX (AST_PORT_CMUX),
      .PORT_LAT  (AST_PORT_LAT),
      .PORT_GROUP(AST_PORT_GROUP)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_order        (PROGRAM),
      .cfg_loop0_first  (3'd0),
      .cfg_loop0_count  (4'd2),
      .cfg_loop1_first  (5'd0),
      .cfg_loop1_count  (5'd2),
      .cfg_pause0       (PAUSE_LEN),
      .cfg_pause1       (PAUSE_LEN),
      .cfg_port_en      (8'hFF),
      .cfg_grant_timeout(32'd0),
      .cmd_start        (cmd_start),
      .cmd_abort        (1'b0),
      .cmd_continue     (1'b0),
      .cmd_mode         (2'd0),
      .cmd_transparent  (1'b0),
      .cmd_start_err    (4'd0),
      .bus_valid        (1'b0),
      .access_start     (1'b0),
      .access_abort     (1'b0),
      .access_continue  (1'b0),
      .access_start_err (4'd0),
      .hold_req         (hold_req),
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
      .stop_hit         (1'b0),
      .stop_fs          (1'b0),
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

  reg [16:0] addr_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_count <= 17'd0;
      ag_last    <= 1'b0;
    end else if (ag_load) begin
      addr_count <= 17'd0;
      ag_last    <= (geo_words == 17'd1);
    end else if (ag_step) begin
      addr_count <= addr_count + 17'd1;
      ag_last    <= (addr_count + 17'd2 == geo_words);
    end
  end

  // --------------------------------------------------------------------------
  // Issue observer
  // --------------------------------------------------------------------------
  // A pass runs from its first op to the single op of entry 6 at the last
  // address. The only allowed gap is the pause after the last 2^i element.
  reg        pass_on;
  reg [31:0] gap_allow;
  reg        test_mode_q;
  reg        test_mode_rose;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_on    <= 1'b0;
      gap_allow  <= 32'd0;
      test_mode_q    <= 1'b0;
      test_mode_rose <= 1'b0;
    end else begin
      test_mode_q    <= (test_mode != 8'd0);
      test_mode_rose <= (test_mode != 8'd0) && !test_mode_q;
      if (op_valid_is) begin
        pass_on <= !(op_entry_is == 4'd6 && ag_last);
        gap_allow <= (op_entry_is == 4'd3 && op_index_is == 3'd1 && ag_last &&
                      op_loop1_is == 5'd1) ? PAUSE_LEN : 32'd0;
      end else if (gap_allow != 32'd0) begin
        gap_allow <= gap_allow - 32'd1;
      end
    end
  end

  // element turnaround and pass end seen by the covers
  reg first_element_done;
  reg last_op_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_element_done <= 1'b0;
      last_op_done       <= 1'b0;
    end else begin
      first_element_done <= op_valid_is && op_entry_is == 4'd0 && ag_last;
      if (op_valid_is && op_entry_is == 4'd6 && ag_last) last_op_done <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      // one op every cycle of a pass outside the pause
      assert (!pass_on || op_valid_is || gap_allow != 32'd0);
      // op 0 follows the grant edge
      assert (!test_mode_rose || op_valid_is);
      // the look-ahead is never late
      assert (!(u_seq.running && !u_seq.halt_issue && u_seq.want_head) || u_seq.head_valid);
      // the shallowest point past an element end, and the release after
      // the last op of the pass
      if (PASS_COVER == 0)
        cover (first_element_done && op_valid_is && op_entry_is == 4'd1 && op_index_is == 3'd0);
      else cover (last_op_done && test_mode_q && test_mode == 8'd0 && st_done && st_pass);
    end
  end

endmodule
