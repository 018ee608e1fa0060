// ============================================================================
// seq_timeout_top.sv : grant timeout proof harness
// ============================================================================

module seq_timeout_top (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_start,
    input wire        cmd_abort,
    input wire [ 7:0] hold_ack,
    input wire        fail_any_ks,
    input wire [ 4:0] fifo_count,
    input wire [31:0] timeout
);

  localparam integer CLUSTER = 7;
  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  // --------------------------------------------------------------------------
  // Program: r0, END
  // --------------------------------------------------------------------------
  localparam [31:0] END = 32'hC000_0000;
  localparam [511:0] PROGRAM = {{15{END}}, 32'h0000_0000};

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;

  always @* begin
    if (initial_cycle) assume (!rst_n);
  end

  // the timeout is a constant of the run, 0 included
  reg [31:0] timeout_q;
  always @(posedge clk) begin
    timeout_q <= timeout;
    if (!initial_cycle) assume (timeout == timeout_q);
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
      .cfg_pause0       (32'd1),
      .cfg_pause1       (32'd1),
      .cfg_port_en      (8'hFF),
      .cfg_grant_timeout(timeout),
      .cmd_start        (cmd_start),
      .cmd_abort        (cmd_abort),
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
  // Wait observer
  // --------------------------------------------------------------------------
  // A wait starts at the edge that raises hold_req for a group, which is the
  // start edge or a move to the next group.
  wire waiting = (u_seq.state == 3'd1);
  wire wait_start = u_seq.start_ok || (u_seq.group_end && u_seq.next_exists);
  reg [31:0] waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 32'd0;
    else if (wait_start) waited <= 32'd0;
    else if (waiting) waited <= waited + 32'd1;
  end

  wire free_to_time_out = waiting && !u_seq.grant && !u_seq.abort_now;

  always @(posedge clk) begin
    if (rst_n && !initial_cycle) begin
      // a group that is not granted is released at edge h + T, never sooner
      assert (!u_seq.timeout || (timeout != 32'd0 && waited + 32'd1 == timeout));
      assert (!(free_to_time_out && timeout != 32'd0 && waited + 32'd1 == timeout) ||
              u_seq.timeout);
      // and never waits longer, while a timeout of 0 waits without limit
      assert (!waiting || timeout == 32'd0 || waited < timeout);

      // reachability of a timeout after three cycles, then of the next group
      cover (u_seq.timeout && waited == 32'd2);
      cover (u_seq.timeout && u_seq.next_exists);

      // induction strengthening
      assert (!waiting || timeout == 32'd0 || u_seq.grant_count + waited == timeout);
      assert (!waiting || timeout != 32'd0 || u_seq.grant_count == 32'd0);
      assert (u_seq.u_grant_count.low_zero == (u_seq.grant_count[15:0] == 16'd0));
      assert (u_seq.u_grant_count.at_zero == (u_seq.grant_count == 32'd0));
      assert (u_seq.u_grant_count.at_one == (u_seq.grant_count == 32'd1));
    end
  end

endmodule
