// ============================================================================
// ast_fail_fifo.v : fail record FIFO with skip and resume
// ============================================================================

module ast_fail_fifo (
    clk,
    rst_n,
    fail_ports_ks,
    fail_bits_ks,
    tag_addr_ks,
    tag_entry_ks,
    tag_index_ks,
    tag_loop0_ks,
    tag_loop1_ks,
    tag_num_ks,
    tag_num_cs,
    run_mode,
    run_start,
    pass_start,
    pass_rerun,
    resume_set,
    resume_op,
    pop,
    stop_hit,
    stop_run,
    stop_fs,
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
    stored_ports_fs
);

  `include "ast_defs.vh"

  localparam integer PORTS_DATA_W = AST_MAX_PORTS * AST_DATA_W;
  localparam integer SLOT_W = 4;
  localparam integer RANK_W = 3;

  // ==========================================================================
  // Record fields
  // ==========================================================================
  localparam integer REC_NUM_LSB = 0;
  localparam integer REC_LOOP1_LSB = REC_NUM_LSB + AST_OPNUM_W;
  localparam integer REC_LOOP0_LSB = REC_LOOP1_LSB + AST_LOOP1_W;
  localparam integer REC_INDEX_LSB = REC_LOOP0_LSB + AST_LOOP0_W;
  localparam integer REC_ENTRY_LSB = REC_INDEX_LSB + AST_OPIDX_W;
  localparam integer REC_BITS_LSB = REC_ENTRY_LSB + AST_ENTRY_W;
  localparam integer REC_ADDR_LSB = REC_BITS_LSB + AST_DATA_W;
  localparam integer REC_PORT_LSB = REC_ADDR_LSB + AST_ADDR_W;
  localparam integer REC_W = REC_PORT_LSB + AST_PORT_W;

  input wire clk;
  input wire rst_n;

  input wire [AST_MAX_PORTS-1:0] fail_ports_ks;
  input wire [PORTS_DATA_W-1:0] fail_bits_ks;
  input wire [AST_ADDR_W-1:0] tag_addr_ks;
  input wire [AST_ENTRY_W-1:0] tag_entry_ks;
  input wire [AST_OPIDX_W-1:0] tag_index_ks;
  input wire [AST_LOOP0_W-1:0] tag_loop0_ks;
  input wire [AST_LOOP1_W-1:0] tag_loop1_ks;
  input wire [AST_OPNUM_W-1:0] tag_num_ks;
  input wire [AST_OPNUM_W-1:0] tag_num_cs;

  input wire [1:0] run_mode;
  input wire run_start;
  input wire pass_start;
  input wire pass_rerun;
  input wire resume_set;
  input wire [AST_OPNUM_W-1:0] resume_op;
  input wire pop;

  output wire stop_hit;
  output wire stop_run;
  output reg stop_fs;
  output reg overflow;
  output reg [AST_FIFO_CNT_W-1:0] fifo_count;

  output reg head_valid;
  output wire [AST_PORT_W-1:0] head_port;
  output wire [AST_ADDR_W-1:0] head_addr;
  output wire [AST_DATA_W-1:0] head_bits;
  output wire [AST_ENTRY_W-1:0] head_entry;
  output wire [AST_OPIDX_W-1:0] head_index;
  output wire [AST_LOOP0_W-1:0] head_loop0;
  output wire [AST_LOOP1_W-1:0] head_loop1;
  output wire [AST_OPNUM_W-1:0] head_num;

  output reg [AST_POS_W-1:0] skip_pos;
  output wire [AST_POS_W-1:0] resume_pos;
  output reg resume_valid;
  output reg [AST_MAX_PORTS-1:0] stored_ports_fs;

  reg [SLOT_W-1:0] wr_ptr;
  reg [SLOT_W-1:0] rd_ptr;
  reg block_q;
  reg stop_done_q;
  reg [REC_W-1:0] head_q;

  // ==========================================================================
  // Records at or after SKIP
  // ==========================================================================
  // The op number is compared with SKIP a stage early, on the stage C tag,
  // against each value SKIP can take at that edge, and the result is
  // registered with the stage K tag. The port part of SKIP only matters when
  // the op numbers are equal and is taken at stage F.
  wire [AST_OPNUM_W-1:0] skip_num = skip_pos[AST_POS_W-1:AST_PORT_W];
  wire [AST_OPNUM_W-1:0] resume_num = resume_pos[AST_POS_W-1:AST_PORT_W];
  wire [AST_PORT_W-1:0] skip_port = skip_pos[AST_PORT_W-1:0];

  wire above_skip_cs = tag_num_cs > skip_num;
  wire equal_skip_cs = tag_num_cs == skip_num;
  wire above_resume_cs = tag_num_cs > resume_num;
  wire equal_resume_cs = tag_num_cs == resume_num;
  wire above_zero_cs = |tag_num_cs;

  reg num_above;
  reg num_equal;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_above <= 1'b0;
      num_equal <= 1'b1;
    end else if (run_start || (pass_start && !pass_rerun)) begin
      num_above <= above_zero_cs;
      num_equal <= ~above_zero_cs;
    end else if (pass_start) begin
      num_above <= above_resume_cs;
      num_equal <= equal_resume_cs;
    end else begin
      num_above <= above_skip_cs;
      num_equal <= equal_skip_cs;
    end
  end

  reg [AST_MAX_PORTS-1:0] eligible;
  integer port;

  always @(*) begin
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
      eligible[port] = fail_ports_ks[port] &
          (num_above | (num_equal & (port[AST_PORT_W-1:0] >= skip_port)));
    end
  end

  // ==========================================================================
  // Slot assignment
  // ==========================================================================
  // Each rank is its own popcount of the lower eligible ports rather than a
  // running sum, to keep the path from the compare to the slot enables short.
  function [RANK_W-1:0] count_below;
    input [AST_MAX_PORTS-1:0] bits;
    input integer limit;
    integer bit_index;
    begin
      count_below = {RANK_W{1'b0}};
      for (bit_index = 0; bit_index < AST_MAX_PORTS - 1; bit_index = bit_index + 1) begin
        if (bit_index < limit) count_below = count_below + {{(RANK_W - 1) {1'b0}}, bits[bit_index]};
      end
    end
  endfunction

  // room[k] is set when at least k + 1 slots are free before this edge
  reg [AST_MAX_PORTS-1:0] room;
  reg [AST_MAX_PORTS*RANK_W-1:0] rank;
  reg [AST_MAX_PORTS-1:0] stored;
  reg [AST_MAX_PORTS-1:0] dropped;
  integer level;

  always @(*) begin
    for (level = 0; level < AST_MAX_PORTS; level = level + 1) begin
      room[level] = {{(32 - AST_FIFO_CNT_W) {1'b0}}, fifo_count} < AST_FIFO_DEPTH - level;
    end
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
      rank[port*RANK_W+:RANK_W] = count_below(eligible, port);
      stored[port] = eligible[port] & ~block_q & room[rank[port*RANK_W+:RANK_W]];
      dropped[port] = eligible[port] & ~stored[port];
    end
  end

  // drop_any feeds the RERUN stop and so the run control in the same cycle,
  // so it is not taken from the ranks. The ports that are eligible are sorted
  // into a count in unary, and a record is dropped when the FIFO is blocked
  // or holds fewer free slots than that count. room is monotone, so the last
  // eligible port is the first to find no slot.
  reg [AST_MAX_PORTS-1:0] eligible_count;
  integer round;
  integer pair;

  always @(*) begin
    eligible_count = eligible;
    for (round = 0; round < AST_MAX_PORTS; round = round + 1) begin
      for (pair = round % 2; pair < AST_MAX_PORTS - 1; pair = pair + 2) begin
        {eligible_count[pair], eligible_count[pair+1]} = {
          eligible_count[pair] | eligible_count[pair+1],
          eligible_count[pair] & eligible_count[pair+1]
        };
      end
    end
  end

  wire drop_any = (eligible_count[0] & block_q) | (|(eligible_count & ~room));

  reg [AST_PORT_W-1:0] drop_port;

  always @(*) begin
    drop_port = {AST_PORT_W{1'b0}};
    for (port = AST_MAX_PORTS - 1; port >= 0; port = port - 1) begin
      if (dropped[port]) drop_port = port[AST_PORT_W-1:0];
    end
  end

  reg [AST_FIFO_CNT_W-1:0] push_count;

  always @(*) begin
    push_count = {AST_FIFO_CNT_W{1'b0}};
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
      push_count = push_count + {{(AST_FIFO_CNT_W - 1) {1'b0}}, stored[port]};
    end
  end

  // ==========================================================================
  // Write ports
  // ==========================================================================
  reg [AST_MAX_PORTS*REC_W-1:0] wr_data;

  always @(*) begin
    for (port = 0; port < AST_MAX_PORTS; port = port + 1) begin
      wr_data[port*REC_W+:REC_W] = {
        port[AST_PORT_W-1:0],
        tag_addr_ks,
        fail_bits_ks[port*AST_DATA_W+:AST_DATA_W],
        tag_entry_ks,
        tag_index_ks,
        tag_loop0_ks,
        tag_loop1_ks,
        tag_num_ks
      };
    end
  end

  wire [REC_W-1:0] next_head_rec;

  ast_fifo_store #(
      .DEPTH   (AST_FIFO_DEPTH),
      .SLOT_W  (SLOT_W),
      .RANK_W  (RANK_W),
      .REC_W   (REC_W),
      .WR_PORTS(AST_MAX_PORTS)
  ) u_store (
      .clk    (clk),
      .wr_en  (stored),
      .wr_base(wr_ptr),
      .wr_rank(rank),
      .wr_data(wr_data),
      .rd_slot(rd_ptr + 1'b1),
      .rd_data(next_head_rec)
  );

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  wire pop_now = pop & (fifo_count != {AST_FIFO_CNT_W{1'b0}});
  wire [AST_FIFO_CNT_W-1:0] kept_count = fifo_count - {{(AST_FIFO_CNT_W - 1) {1'b0}}, pop_now};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count      <= {AST_FIFO_CNT_W{1'b0}};
      wr_ptr          <= {SLOT_W{1'b0}};
      rd_ptr          <= {SLOT_W{1'b0}};
      stored_ports_fs <= {AST_MAX_PORTS{1'b0}};
    end else begin
      fifo_count      <= kept_count + push_count;
      wr_ptr          <= wr_ptr + push_count[SLOT_W-1:0];
      rd_ptr          <= rd_ptr + {{(SLOT_W - 1) {1'b0}}, pop_now};
      stored_ports_fs <= stored;
    end
  end

  // ==========================================================================
  // Head register
  // ==========================================================================
  // A record written into an empty FIFO goes straight to the head, because
  // the store read port looks one slot ahead of the head.
  reg [REC_W-1:0] first_rec;

  always @(*) begin
    first_rec = {REC_W{1'b0}};
    for (port = AST_MAX_PORTS - 1; port >= 0; port = port - 1) begin
      if (stored[port]) first_rec = wr_data[port*REC_W+:REC_W];
    end
  end

  // The head changes when the FIFO is empty or on a pop. The new head comes
  // from the store when two or more records are held and from this edge's
  // records otherwise, so the late pop only enables the load.
  wire count_zero = fifo_count == {AST_FIFO_CNT_W{1'b0}};
  wire count_one = fifo_count == {{(AST_FIFO_CNT_W - 1) {1'b0}}, 1'b1};
  wire head_from_store = ~count_zero & ~count_one;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_q     <= {REC_W{1'b0}};
    end else if (count_zero || pop) begin
      head_valid <= head_from_store | (|stored);
      head_q     <= head_from_store ? next_head_rec : first_rec;
    end
  end

  assign head_port  = head_q[REC_PORT_LSB+:AST_PORT_W];
  assign head_addr  = head_q[REC_ADDR_LSB+:AST_ADDR_W];
  assign head_bits  = head_q[REC_BITS_LSB+:AST_DATA_W];
  assign head_entry = head_q[REC_ENTRY_LSB+:AST_ENTRY_W];
  assign head_index = head_q[REC_INDEX_LSB+:AST_OPIDX_W];
  assign head_loop0 = head_q[REC_LOOP0_LSB+:AST_LOOP0_W];
  assign head_loop1 = head_q[REC_LOOP1_LSB+:AST_LOOP1_W];
  assign head_num   = head_q[REC_NUM_LSB+:AST_OPNUM_W];

  // ==========================================================================
  // SKIP and RESUME
  // ==========================================================================
  // RESUME reads 0 while resume_valid is low, so the position flops load the
  // candidate in every cycle until RESUME is set and are masked by
  // resume_valid. Only resume_valid then meets the late start and stop
  // decisions. A dropped record outranks resume_set at the same edge, because
  // it is the earlier position.
  wire [AST_POS_W-1:0] resume_candidate =
      drop_any ? {tag_num_ks, drop_port} : {resume_op, {AST_PORT_W{1'b0}}};
  reg [AST_POS_W-1:0] resume_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) resume_held <= {AST_POS_W{1'b0}};
    else if (!resume_valid) resume_held <= resume_candidate;
  end

  assign resume_pos = {AST_POS_W{resume_valid}} & resume_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_pos     <= {AST_POS_W{1'b0}};
      resume_valid <= 1'b0;
    end else begin
      if (run_start) begin
        skip_pos <= {AST_POS_W{1'b0}};
      end else if (pass_start) begin
        skip_pos <= pass_rerun ? resume_pos : {AST_POS_W{1'b0}};
      end

      if (run_start || pass_start) resume_valid <= 1'b0;
      else if (drop_any || resume_set) resume_valid <= 1'b1;
    end
  end

  // ==========================================================================
  // Overflow, block and stop
  // ==========================================================================
  // In normal mode the block lasts for the whole run, so the log has no gap
  // even across groups. A record at a pass_start edge belongs to the pass
  // that ends there and gives no stop pulse, so the new pass is not stopped.
  reg stop_now;

  always @(*) begin
    case (run_mode)
      AST_MODE_STOP:  stop_now = |eligible;
      AST_MODE_RERUN: stop_now = drop_any;
      default:        stop_now = 1'b0;
    endcase
  end

  // The sequencer takes the stop at the release edge of a pass, because the
  // records of the last op log at that edge and stop_fs would come too late.
  // It reads stop_run, which leaves out the start terms. A start never meets
  // a running pass, and the late command path then does not loop back
  // through this FIFO into the run control.
  assign stop_run = stop_now & ~stop_done_q;
  assign stop_hit = stop_run & ~pass_start & ~run_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow    <= 1'b0;
      block_q     <= 1'b0;
      stop_done_q <= 1'b0;
      stop_fs     <= 1'b0;
    end else begin
      stop_fs <= stop_hit;

      if (run_start) begin
        overflow <= 1'b0;
      end else if (drop_any) begin
        overflow <= 1'b1;
      end

      if (run_start || (pass_start && run_mode != AST_MODE_NORMAL)) begin
        block_q <= 1'b0;
      end else if (drop_any) begin
        block_q <= 1'b1;
      end

      if (run_start || pass_start) begin
        stop_done_q <= 1'b0;
      end else if (stop_now) begin
        stop_done_q <= 1'b1;
      end
    end
  end

endmodule
