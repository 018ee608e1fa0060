// ============================================================================
// fv_fuse_unpack.sv : formal harness, slots read from a free array
// ============================================================================

module fv_fuse_unpack (
    input wire         clk,
    input wire [127:0] image,
    input wire         start_req,
    input wire [  3:0] start_slot_req,
    input wire         stop_req,
    input wire         ready,
    input wire [ 31:0] junk
);

  // ==========================================================================
  // Three-node row
  // ==========================================================================
  // Node 2 is the only repair host. Its repair word is 1 + 4 row bits and
  // 1 + 2 IO bits, so a slot is 15 bits and 128 fuse bits hold 8 slots.
  localparam integer CONFIG = 5;
  localparam integer SLOT_W = 15;
  localparam integer SLOTS = 8;
  localparam [31:0] REPAIR_HOSTS = 32'h0000_0004;
  localparam integer WAIT_LIMIT = 8;

  // ==========================================================================
  // Reset and stimulus
  // ==========================================================================
  reg started;
  reg first;

  reg running;
  reg [3:0] expect_num;
  reg [3:0] wait_count;
  reg [3:0] start_slot_q;

  initial begin
    started    = 1'b0;
    first      = 1'b0;
    running    = 1'b0;
    expect_num = 4'd0;
    wait_count = 4'd0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    first   <= !started;
  end

  wire rst_n = started;
  wire start = first || start_req;
  wire [3:0] start_slot = start_slot_req;
  wire stop = stop_req;
  wire [6:0] start_bit = start_slot * SLOT_W;

  // the array does not change, a simulation driver changes it only right
  // after a start
  reg [127:0] image_q;

  always @(posedge clk) image_q <= image;

`ifdef FORMAL
  // A start clears every stage of the unit but the read address, so a start
  // later in a run is the same as the first one after reset. The proof
  // starts once, at a free slot.
  always @(*) begin
    assume (!start_req);
    if (start) assume (start_slot < SLOTS);
  end

  always @(posedge clk) begin
    if (started) assume (image == image_q);
  end
`endif

  // ==========================================================================
  // Unit and fuse read port
  // ==========================================================================
  wire fuse_rd_en;
  wire [1:0] fuse_rd_addr;
  reg read_q;
  reg [31:0] word_q;
  wire [31:0] fuse_rd_data = read_q ? word_q : junk;
  wire slot_valid_ss;
  wire [SLOT_W-1:0] slot_bits_ss;
  wire [3:0] slot_num_ss;
  wire [6:0] slot_bit_ss;
  wire slot_last_ss;
  wire slot_blank_ss;
  wire slot_good_ss;
  wire slot_interrupted_ss;
  wire slot_parity_err_ss;
  wire slot_node_err_ss;

  always @(posedge clk) begin
    read_q <= fuse_rd_en;
    word_q <= image[fuse_rd_addr*32+:32];
  end

  ast_psn_fuse_unpack #(
      .CONFIG(CONFIG)
  ) u_unpack (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (start),
      .start_slot         (start_slot),
      .start_bit          (start_bit),
      .stop               (stop),
      .fuse_rd_en         (fuse_rd_en),
      .fuse_rd_addr       (fuse_rd_addr),
      .fuse_rd_data       (fuse_rd_data),
      .slot_valid_ss      (slot_valid_ss),
      .slot_ready         (ready),
      .slot_bits_ss       (slot_bits_ss),
      .slot_num_ss        (slot_num_ss),
      .slot_bit_ss        (slot_bit_ss),
      .slot_last_ss       (slot_last_ss),
      .slot_blank_ss      (slot_blank_ss),
      .slot_good_ss       (slot_good_ss),
      .slot_interrupted_ss(slot_interrupted_ss),
      .slot_parity_err_ss (slot_parity_err_ss),
      .slot_node_err_ss   (slot_node_err_ss)
  );

  // ==========================================================================
  // Reference slot
  // ==========================================================================
  reg [SLOT_W-1:0] expect_bits;
  integer k;

  always @(*) begin
    expect_bits = {SLOT_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) if (expect_num == k) expect_bits = image[k*SLOT_W+:SLOT_W];
  end

  wire [4:0] expect_node = expect_bits[6:2];
  wire expect_blank = (expect_bits == {SLOT_W{1'b0}});
  wire expect_valid = expect_bits[0];
  wire expect_parity = expect_bits[1] == ^expect_bits[SLOT_W-1:2];
  wire expect_host = REPAIR_HOSTS[expect_node];
  wire handshake = slot_valid_ss && ready && !start && !stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      expect_num <= 4'd0;
      wait_count <= 4'd0;
    end else if (start) begin
      running      <= 1'b1;
      expect_num   <= start_slot;
      start_slot_q <= start_slot;
      wait_count   <= 4'd0;
    end else if (stop) begin
      running    <= 1'b0;
      wait_count <= 4'd0;
    end else begin
      if (handshake) expect_num <= expect_num + 4'd1;
      if (slot_valid_ss || !running || (expect_num == SLOTS)) wait_count <= 4'd0;
      else wait_count <= wait_count + 4'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      if (slot_valid_ss) begin
        assert (running);
        assert (expect_num < SLOTS);
        assert (slot_num_ss == expect_num);
        assert (slot_bit_ss == expect_num * SLOT_W);
        assert (slot_bits_ss == expect_bits);
        assert (slot_last_ss == (expect_num == SLOTS - 1));
        assert (slot_blank_ss == expect_blank);
        assert (slot_interrupted_ss == (!expect_blank && !expect_valid));
        assert (slot_parity_err_ss == (expect_valid && !expect_parity));
        assert (slot_node_err_ss == (expect_valid && expect_parity && !expect_host));
        assert (slot_good_ss == (expect_valid && expect_parity && expect_host));
      end

`ifndef FV_NO_WAIT
      // the next slot is never late
      assert (wait_count < WAIT_LIMIT);
`endif

      // no read after a stop
      if (!running) assert (!fuse_rd_en || start);

      cover (handshake && slot_last_ss);
      cover (handshake && slot_last_ss && (start_slot_q == 4'd0));
      cover (handshake && slot_good_ss && expect_num == 4'd3);
      cover (handshake && slot_node_err_ss);
      cover (handshake && slot_parity_err_ss);
      cover (handshake && slot_interrupted_ss);
    end
  end

  // ==========================================================================
  // Invariants of the read pipeline and the buffer
  // ==========================================================================
  // These make the properties inductive. The next word to be placed in the
  // buffer starts at fuse bit next_bit_bs + top_bs - 32, the words in flight
  // follow it in address order, and the buffer holds the array bits from
  // next_bit_bs up to that word.
  wire [8:0] next_word_bit = u_unpack.next_bit_bs + u_unpack.top_bs - 9'd32;
  wire [3:0] next_word = {1'b0, next_word_bit[7:5]};
  wire [3:0] flight_words = u_unpack.data_valid_ds + u_unpack.flight_rs[0] + fuse_rd_en;
  wire [8:0] fill = u_unpack.top_bs - 9'd32;
  reg buffer_ok;
  integer b;

  always @(*) begin
    buffer_ok = 1'b1;
    for (b = 0; b < 110; b = b + 1) begin
      if (!fill[8] && (b < fill)) begin
        if ((u_unpack.next_bit_bs + b > 127) || (u_unpack.buf_bs[b] != image[u_unpack.next_bit_bs+b]))
          buffer_ok = 1'b0;
      end else if (u_unpack.buf_bs[b]) buffer_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && !first) begin
      if (running) begin
        assert (next_word_bit[4:0] == 5'd0);
        assert (u_unpack.used_rs == u_unpack.top_bs + 8'd32 * flight_words);
        assert (u_unpack.used_rs <= 8'd142);
        assert (u_unpack.top_bs >= 8'd1);
        assert (next_word + flight_words <= 4'd4);
        assert (buffer_ok);
        assert (u_unpack.next_num_bs <= SLOTS);
        assert (u_unpack.next_bit_bs == u_unpack.next_num_bs * SLOT_W);
        assert (u_unpack.more_bs == (u_unpack.next_num_bs < SLOTS));
        assert (expect_num == (slot_valid_ss ? slot_num_ss : u_unpack.next_num_bs));
        if (slot_valid_ss) assert (u_unpack.next_num_bs == slot_num_ss + 4'd1);
        if (u_unpack.data_valid_ds) assert (u_unpack.data_ds == image[next_word*32+:32]);
        if (u_unpack.flight_rs[0]) begin
          assert (read_q);
          assert (word_q == image[(next_word+u_unpack.data_valid_ds)*32+:32]);
        end
        if (fuse_rd_en)
          assert (fuse_rd_addr == next_word + u_unpack.data_valid_ds + u_unpack.flight_rs[0]);
        if (u_unpack.run_rs)
          assert (u_unpack.addr_rs == next_word + flight_words);
          else assert (next_word + flight_words == 4'd4);
      end else begin
        assert (!u_unpack.run_rs);
        assert (!u_unpack.more_bs);
        assert (!slot_valid_ss);
        assert (!u_unpack.data_valid_ds);
        assert (!u_unpack.flight_rs[0]);
        assert (!fuse_rd_en);
      end
    end
  end

`ifndef FORMAL
  // ==========================================================================
  // The same properties for simulation
  // ==========================================================================
  a_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss |-> running && (expect_num < SLOTS) && (slot_num_ss == expect_num) &&
      (slot_bit_ss == expect_num * SLOT_W) && (slot_bits_ss == expect_bits) &&
      (slot_last_ss == (expect_num == SLOTS - 1)));

  a_slot_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_ss |-> (slot_blank_ss == expect_blank) &&
      (slot_interrupted_ss == (!expect_blank && !expect_valid)) &&
      (slot_parity_err_ss == (expect_valid && !expect_parity)) &&
      (slot_node_err_ss == (expect_valid && expect_parity && !expect_host)) &&
      (slot_good_ss == (expect_valid && expect_parity && expect_host)));

  a_slot_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count < WAIT_LIMIT);

  a_no_read_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !fuse_rd_en || start);
`endif

endmodule
