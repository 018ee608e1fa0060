// ============================================================================
// seq_pause_top.sv : pause length proof harness
// ============================================================================

module seq_pause_top (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_start,
    input wire [ 7:0] hold_ack,
    input wire        fail_any_ks,
    input wire [ 4:0] fifo_count,
    input wire [31:0] pause0,
    input wire [31:0] pause1
);

  localparam integer CLUSTER = 0;
  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  // --------------------------------------------------------------------------
  // Program: r0w1, PAUSE0, r1w0, PAUSE1, r0 down, END
  // --------------------------------------------------------------------------
  localparam [31:0] END = 32'hC000_0000;
  localparam [511:0] PROGRAM = {
    {10{END}}, END, 32'h0000_0022, 32'h8000_0001, 32'h0000_0005, 32'h8000_0000, 32'h0000_0004
  };

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;

  always @* begin
    if (initial_cycle) assume (!rst_n);
    assume (pause0 != 32'd0);
    assume (pause1 != 32'd0);
  end

  // pause values are constants of the run
  reg [31:0] pause0_q;
  reg [31:0] pause1_q;
  always @(posedge clk) begin
    pause0_q <= pause0;
    pause1_q <= pause1;
    if (!initial_cycle) begin
      assume (pause0 == pause0_q);
      assume (pause1 == pause1_q);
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
      .cfg_loop0_count  (4'd1),
      .cfg_loop1_first  (5'd0),
      .cfg_loop1_count  (5'd1),
      .cfg_pause0       (pause0),
      .cfg_pause1       (pause1),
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
  // Gap observer
  // --------------------------------------------------------------------------
  // A pause opens when the sequencer takes a paused segment from its queue.
  // Its length is the pause register the PAUSE entry selects.
  reg        in_gap;
  reg [31:0] gap;
  reg [31:0] gap_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_gap       <= 1'b0;
      gap          <= 32'd0;
      gap_expected <= 32'd0;
    end else if (u_seq.take_pause) begin
      in_gap       <= 1'b1;
      gap          <= 32'd0;
      gap_expected <= u_seq.head_pause_sel ? pause1 : pause0;
    end else if (in_gap && op_valid_is) begin
      in_gap <= 1'b0;
    end else if (in_gap) begin
      gap <= gap + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      // the pause never outlasts its register value
      assert (!in_gap || op_valid_is || gap < gap_expected);
      // the op that ends the pause issues exactly after it
      assert (!(in_gap && op_valid_is) || gap == gap_expected);

      // reachability of a finished pause of three cycles
      cover (in_gap && op_valid_is && gap == 32'd3);

      // induction strengthening
      assert (!u_seq.pausing || (in_gap && !op_valid_is));
      assert (!u_seq.pausing || (u_seq.state == 3'd2 && !u_seq.stopping && !u_seq.issue_done &&
                                 !u_seq.cur_valid && u_seq.head_valid && !u_seq.head_end));
      assert (!u_seq.pausing || (gap + u_seq.pause_count == gap_expected));
      assert (!u_seq.pausing || (u_seq.pause_count <= gap_expected && u_seq.pause_count != 32'd0));
      assert (u_seq.u_pause_count.low_zero == (u_seq.pause_count[15:0] == 16'd0));
      assert (u_seq.u_pause_count.at_zero == (u_seq.pause_count == 32'd0));
      assert (u_seq.u_pause_count.at_one == (u_seq.pause_count == 32'd1));
      assert (!in_gap || u_seq.pausing || op_valid_is);
    end
  end

endmodule
