// ============================================================================
// fv_fuse_load.sv : formal harness, load records from a free array
// ============================================================================

module fv_fuse_load (
    input wire         clk,
    input wire [127:0] image,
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

  // load states of the controller
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_START = 3'd1;
  localparam [2:0] LD_SLOTS = 3'd2;
  localparam [2:0] LD_APPLY = 3'd3;
  localparam [2:0] LD_FLUSH = 3'd4;

  // ==========================================================================
  // Reset and array
  // ==========================================================================
  reg started;
  reg first;
  reg [3:0] next_rec;

  initial begin
    started  = 1'b0;
    first    = 1'b0;
    next_rec = 4'd0;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    first   <= !started;
  end

  wire rst_n = started;

  reg [127:0] image_q;

  always @(posedge clk) begin
    image_q <= image;
    if (started) assume (image == image_q);
  end

  // ==========================================================================
  // Controller and fuse read port
  // ==========================================================================
  // No register access, so the only load is the one after reset. RELOAD
  // starts the same sequence from the same state.
  wire [31:0] reg_rdata;
  wire load_active;
  wire inj_valid;
  wire [7:0] inj_data;
  wire repair_done;
  wire fuse_rd_en;
  wire [1:0] fuse_rd_addr;
  wire fuse_pgm_en;
  wire [6:0] fuse_pgm_addr;
  reg read_q;
  reg [31:0] word_q;
  wire [31:0] fuse_rd_data = read_q ? word_q : junk;

  always @(posedge clk) begin
    read_q <= fuse_rd_en;
    word_q <= image[fuse_rd_addr*32+:32];
  end

  ast_psn_fuse #(
      .CONFIG(CONFIG)
  ) u_fuse (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_wr       (1'b0),
      .reg_rd       (1'b0),
      .reg_idx      (5'd0),
      .reg_wdata    (32'd0),
      .reg_rdata    (reg_rdata),
      .load_active  (load_active),
      .inj_valid    (inj_valid),
      .inj_data     (inj_data),
      .repair_done  (repair_done),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

  // ==========================================================================
  // Reference list
  // ==========================================================================
  reg [SLOT_W-1:0] slot_of[0:SLOTS-1];
  reg [SLOTS-1:0] blank;
  reg [SLOTS-1:0] good;
  reg [SLOTS-1:0] interrupted;
  reg [SLOTS-1:0] parity_err;
  reg [SLOTS-1:0] node_err;
  reg [3:0] list_end;
  integer k;

  always @(*) begin
    list_end = SLOTS;
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      slot_of[k] = image[k*SLOT_W+:SLOT_W];
      blank[k] = (slot_of[k] == {SLOT_W{1'b0}});
      interrupted[k] = !blank[k] && !slot_of[k][0];
      parity_err[k] = slot_of[k][0] && (slot_of[k][1] != ^slot_of[k][SLOT_W-1:2]);
      node_err[k] = slot_of[k][0] && !parity_err[k] && !REPAIR_HOSTS[slot_of[k][6:2]];
      good[k] = slot_of[k][0] && !parity_err[k] && REPAIR_HOSTS[slot_of[k][6:2]];
      if (blank[k]) list_end = k[3:0];
    end
  end

  // where the load stands: next_rec is one past the last record taken,
  // position is the next slot the load decides on
  wire [3:0] position = u_fuse.slot_valid_ss ? u_fuse.slot_num_ss : u_fuse.u_unpack.next_num_bs;
  reg [3:0] rec_slot;
  reg rec_found;
  reg skipped_ok;
  reg [3:0] good_before;
  reg [3:0] good_listed;
  reg [2:0] flags_seen;
  reg [2:0] flags_listed;

  always @(*) begin
    rec_found    = 1'b0;
    rec_slot     = 4'd0;
    skipped_ok   = 1'b1;
    good_before  = 4'd0;
    good_listed  = 4'd0;
    flags_seen   = 3'd0;
    flags_listed = 3'd0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if ((k >= next_rec) && (k < list_end) && good[k] && !rec_found) begin
        rec_found = 1'b1;
        rec_slot  = k[3:0];
      end
      if ((k >= next_rec) && (k < position) && good[k]) skipped_ok = 1'b0;
      if ((k < next_rec) && good[k]) good_before = good_before + 4'd1;
      if ((k < list_end) && good[k]) good_listed = good_listed + 4'd1;
      if (k < position) flags_seen = flags_seen | {node_err[k], parity_err[k], interrupted[k]};
      if (k < list_end) flags_listed = flags_listed | {node_err[k], parity_err[k], interrupted[k]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (u_fuse.load_state == LD_START)) next_rec <= 4'd0;
    else if (u_fuse.rec_take) next_rec <= u_fuse.slot_num_ss + 4'd1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire slots_phase = (u_fuse.load_state == LD_SLOTS);
  wire after_phase = (u_fuse.load_state == LD_APPLY) || (u_fuse.load_state == LD_FLUSH) ||
      (u_fuse.load_state == LD_IDLE);
  wire [2:0] flags_set = u_fuse.sticky[6:4];

  always @(posedge clk) begin
    if (started && rst_n && !first) begin
      // each record is the next good slot before the end, node and word
      if (u_fuse.rec_take) begin
        assert (rec_found);
        assert (u_fuse.slot_num_ss == rec_slot);
        assert (u_fuse.slot_bits_ss[6:2] == slot_of[rec_slot][6:2]);
        assert (u_fuse.slot_bits_ss[SLOT_W-1:7] == slot_of[rec_slot][SLOT_W-1:7]);
      end

      // after the list, nothing left, end and flags as listed
      if (after_phase) begin
        assert (!rec_found);
        assert (u_fuse.end_slot_q == list_end);
        assert (u_fuse.records == good_listed);
        assert (flags_set == flags_listed);
        assert (!fuse_rd_en);
      end

      // invariants while slots are decided
      if (slots_phase) begin
        assert (position <= list_end);
        assert (next_rec <= position);
        assert (skipped_ok);
        assert (u_fuse.records == good_before);
        assert (flags_set == flags_seen);
        assert (u_fuse.u_pgm.state == 3'd0);
      end

      // only reset starts a load here, so no flag is left from another
      if (u_fuse.load_state == LD_START) assert (flags_set == 3'd0);

      // the stream is idle outside the slots and the APPLY packet
      assert (u_fuse.loaded == (u_fuse.load_state == LD_IDLE));
      if ((u_fuse.load_state != LD_SLOTS) && (u_fuse.load_state != LD_APPLY))
        assert ((u_fuse.u_inject.part_os == 4'd0) && !inj_valid);

      assert (u_fuse.u_pgm.state == 3'd0);
      assert (!inj_valid || load_active);
      assert (u_fuse.load_state <= LD_FLUSH);

      cover (after_phase && (good_listed == 4'd3) && (list_end == 4'd6) && (flags_listed == 3'b111));
      cover (after_phase && (list_end == SLOTS) && (good_listed == 4'd2));
    end
  end

  // ==========================================================================
  // Invariants of the read pipeline and the buffer
  // ==========================================================================
  // The same invariants as the slot harness, for the unit inside the
  // controller, with slots decided by the load in place of a free handshake.
  wire running = slots_phase;
  wire slot_valid_ss = u_fuse.slot_valid_ss;
  wire [SLOT_W-1:0] slot_bits_ss = u_fuse.slot_bits_ss;
  wire [3:0] slot_num_ss = u_fuse.slot_num_ss;
  wire [8:0] next_word_bit = u_fuse.u_unpack.next_bit_bs + u_fuse.u_unpack.top_bs - 9'd32;
  wire [3:0] next_word = {1'b0, next_word_bit[7:5]};
  wire [3:0] flight_words = u_fuse.u_unpack.data_valid_ds + u_fuse.u_unpack.flight_rs[0] + fuse_rd_en;
  wire [8:0] fill = u_fuse.u_unpack.top_bs - 9'd32;
  reg buffer_ok;
  integer b;

  always @(*) begin
    buffer_ok = 1'b1;
    for (b = 0; b < 110; b = b + 1) begin
      if (!fill[8] && (b < fill)) begin
        if ((u_fuse.u_unpack.next_bit_bs + b > 127) ||
            (u_fuse.u_unpack.buf_bs[b] != image[u_fuse.u_unpack.next_bit_bs+b]))
          buffer_ok = 1'b0;
      end else if (u_fuse.u_unpack.buf_bs[b]) buffer_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && !first) begin
      if (running) begin
        assert (next_word_bit[4:0] == 5'd0);
        assert (u_fuse.u_unpack.used_rs == u_fuse.u_unpack.top_bs + 8'd32 * flight_words);
        assert (u_fuse.u_unpack.used_rs <= 8'd142);
        assert (u_fuse.u_unpack.top_bs >= 8'd1);
        assert (next_word + flight_words <= 4'd4);
        assert (buffer_ok);
        assert (u_fuse.u_unpack.next_num_bs <= SLOTS);
        assert (u_fuse.u_unpack.next_bit_bs == u_fuse.u_unpack.next_num_bs * SLOT_W);
        assert (u_fuse.u_unpack.more_bs == (u_fuse.u_unpack.next_num_bs < SLOTS));
        if (slot_valid_ss) begin
          assert (u_fuse.u_unpack.next_num_bs == slot_num_ss + 4'd1);
          assert (slot_bits_ss == slot_of[slot_num_ss[2:0]]);
          assert (slot_num_ss < SLOTS);
          assert (u_fuse.slot_bit_ss == slot_num_ss * SLOT_W);
          assert (u_fuse.slot_last_ss == (slot_num_ss == SLOTS - 1));
          assert (u_fuse.slot_blank_ss == blank[slot_num_ss[2:0]]);
          assert (u_fuse.slot_good_ss == good[slot_num_ss[2:0]]);
          assert (u_fuse.slot_interrupted_ss == interrupted[slot_num_ss[2:0]]);
          assert (u_fuse.slot_parity_err_ss == parity_err[slot_num_ss[2:0]]);
          assert (u_fuse.slot_node_err_ss == node_err[slot_num_ss[2:0]]);
        end
        if (u_fuse.u_unpack.data_valid_ds)
          assert (u_fuse.u_unpack.data_ds == image[next_word*32+:32]);
        if (u_fuse.u_unpack.flight_rs[0]) begin
          assert (read_q);
          assert (word_q == image[(next_word+u_fuse.u_unpack.data_valid_ds)*32+:32]);
        end
        if (fuse_rd_en)
          assert (fuse_rd_addr == next_word + u_fuse.u_unpack.data_valid_ds + u_fuse.u_unpack.flight_rs[0]);
        if (u_fuse.u_unpack.run_rs)
          assert (u_fuse.u_unpack.addr_rs == next_word + flight_words);
          else assert (next_word + flight_words == 4'd4);
      end else if (u_fuse.load_state != LD_START) begin
        assert (!u_fuse.u_unpack.run_rs);
        assert (!u_fuse.u_unpack.more_bs);
        assert (!slot_valid_ss);
        assert (!u_fuse.u_unpack.data_valid_ds);
        assert (!u_fuse.u_unpack.flight_rs[0]);
        assert (!fuse_rd_en);
      end
    end
  end

endmodule
