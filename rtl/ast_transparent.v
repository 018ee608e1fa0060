// ============================================================================
// ast_transparent.v : transparent march engine with signature check
// ============================================================================

module ast_transparent (
    clk,
    rst_n,
    run_start,
    tr_go,
    cfg_order,
    slice_log2,
    slice_base,
    grp_lat,
    width_mask,
    cap_data_cs,
    tr_valid_is,
    tr_read_is,
    tr_addr_is,
    tr_wdata_is,
    tr_wmask_is,
    tr_busy,
    tr_end,
    tr_fail_ks,
    tr_bits_ks,
    tr_entry_ks,
    tr_num_ks,
    misr_state,
    tr_window,
    tr_mismatch
);

  `include "ast_defs.vh"

  localparam integer FILE_W = AST_ORDER_DEPTH * AST_ENTRY_BITS;
  localparam integer SIZE_LOG2_W = 4;
  localparam integer INDEX_W = 9;
  localparam integer SLICE_ADDR_W = 8;
  localparam integer WINDOW_W = 16;
  localparam integer PEND_W = AST_ENTRY_W + 1;

  // write-back lag in addresses
  localparam integer LAG_LOG2 = 3;
  localparam [INDEX_W-1:0] LAG = 9'd8;

  // drain from the last issue to the release edge, less one
  localparam [2:0] DRAIN_BASE = 3'd3;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_PREDICT = 2'd1;
  localparam [STATE_W-1:0] ST_ELEMENT = 2'd2;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire run_start;
  input wire tr_go;
  input wire [FILE_W-1:0] cfg_order;
  input wire [SIZE_LOG2_W-1:0] slice_log2;
  input wire [AST_ADDR_W-1:0] slice_base;
  input wire [AST_LAT_W-1:0] grp_lat;
  input wire [AST_DATA_W-1:0] width_mask;
  input wire [AST_DATA_W-1:0] cap_data_cs;

  // issue stage
  output reg tr_valid_is;
  output reg tr_read_is;
  output wire [AST_ADDR_W-1:0] tr_addr_is;
  output reg [AST_DATA_W-1:0] tr_wdata_is;
  output wire [AST_DATA_W-1:0] tr_wmask_is;

  // run control
  output wire tr_busy;
  output wire tr_end;

  // mismatch record at stage K
  output reg tr_fail_ks;
  output reg [AST_DATA_W-1:0] tr_bits_ks;
  output reg [AST_ENTRY_W-1:0] tr_entry_ks;
  output reg [AST_OPNUM_W-1:0] tr_num_ks;

  // status
  output reg [AST_DATA_W-1:0] misr_state;
  output reg [WINDOW_W-1:0] tr_window;
  output reg tr_mismatch;

  reg [STATE_W-1:0] state;
  reg [INDEX_W-1:0] read_index;
  reg [INDEX_W-1:0] write_index;
  wire [AST_OPNUM_W-1:0] op_count;
  reg [2:0] drain_count;
  reg [WINDOW_W-1:0] window_count;

  // ==========================================================================
  // Pending element decode
  // ==========================================================================
  // The element after the running one is decoded into registers, so the
  // address generator sees its direction long before the element loads.
  reg [PEND_W-1:0] pend_entry;
  reg pend_valid;
  reg pend_down;
  reg pend_read_pol;
  reg pend_has_write;
  reg pend_write_pol;

  wire pend_in_file = !pend_entry[AST_ENTRY_W];
  wire [AST_ENTRY_BITS-1:0] pend_word =
      cfg_order[pend_entry[AST_ENTRY_W-1:0]*AST_ENTRY_BITS+:AST_ENTRY_BITS];
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_ROM_W-1:0] pend_element;
  // verilator lint_on UNUSEDSIGNAL

  ast_element_rom u_rom (
      .index  (pend_word[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W]),
      .element(pend_element)
  );

  wire [AST_OP_W-1:0] pend_op0 = pend_element[AST_OPCNT_W+:AST_OP_W];
  wire [AST_OP_W-1:0] pend_op1 = pend_element[AST_OPCNT_W+AST_OP_W+:AST_OP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid     <= 1'b0;
      pend_down      <= 1'b0;
      pend_read_pol  <= 1'b0;
      pend_has_write <= 1'b0;
      pend_write_pol <= 1'b0;
    end else begin
      pend_valid     <= pend_in_file && (pend_word[AST_ENT_KIND_LSB+:2] == AST_KIND_ELEMENT);
      pend_down      <= pend_word[AST_ENT_DOWN_BIT];
      pend_read_pol  <= pend_op0[AST_OP_PA_BIT];
      pend_has_write <= (pend_element[0+:AST_OPCNT_W] == 3'd2);
      pend_write_pol <= pend_op1[AST_OP_PA_BIT];
    end
  end

  // ==========================================================================
  // Running element
  // ==========================================================================
  reg [AST_ENTRY_W-1:0] cur_entry;
  reg cur_down;
  reg cur_read_pol;
  reg cur_has_write;
  reg cur_write_pol;

  // ==========================================================================
  // Op choice
  // ==========================================================================
  wire [INDEX_W-1:0] slice_words = {{(INDEX_W - 1) {1'b0}}, 1'b1} << slice_log2;
  wire [INDEX_W-1:0] last_index = slice_words - 1'b1;
  wire [INDEX_W-1:0] lag_now = read_index - write_index;

  wire predicting = (state == ST_PREDICT);
  wire in_element = (state == ST_ELEMENT);
  wire active = predicting || in_element;
  wire reads_left = (read_index != slice_words);
  wire do_read = predicting || (in_element && reads_left && (!cur_has_write || (lag_now < LAG)));
  wire do_write = in_element && !do_read;
  wire read_last = (read_index == last_index);
  wire write_last = (write_index == last_index);

  wire segment_end = (predicting && read_last) ||
      (in_element && (cur_has_write ? (do_write && write_last) : read_last));
  wire go_next = segment_end && pend_valid;
  wire go_drain = segment_end && !pend_valid;

  assign tr_end  = (state == ST_DRAIN) && (drain_count == 3'd0);
  assign tr_busy = (state != ST_IDLE);

  // ==========================================================================
  // Slice order
  // ==========================================================================
  wire [SLICE_ADDR_W-1:0] order_addr;

  // The prediction pass runs up, and its first load comes before the element
  // decode has a direction to give.
  wire order_down = !predicting && pend_down;

  ast_tr_order #(
      .ADDR_W(SLICE_ADDR_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .slice_log2(slice_log2),
      .order     (cfg_order[AST_ENT_ORD_LSB+:AST_ENT_ORD_W]),
      .down      (order_down),
      .load      (do_read && (read_index == {INDEX_W{1'b0}})),
      .step      (do_read && (read_index != {INDEX_W{1'b0}})),
      .addr_is   (order_addr)
  );

  // ==========================================================================
  // Write-back window
  // ==========================================================================
  reg tag_predict_is;
  reg tag_first_is;
  reg tag_last_is;
  reg tag_down_is;
  reg tag_pol_is;
  reg [LAG_LOG2-1:0] tag_slot_is;
  reg [SLICE_ADDR_W-1:0] write_addr_is;

  wire [SLICE_ADDR_W-1:0] window_addr;
  wire [AST_DATA_W-1:0] window_data;
  wire capture_valid;
  wire capture_predict;
  wire [LAG_LOG2-1:0] capture_slot;

  ast_tr_window #(
      .DEPTH_LOG2(LAG_LOG2),
      .ADDR_W    (SLICE_ADDR_W)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr_wr_en  (tr_valid_is && tr_read_is && !tag_predict_is),
      .addr_wr_slot(tag_slot_is),
      .addr_wr_data(order_addr),
      .data_wr_en  (capture_valid && !capture_predict),
      .data_wr_slot(capture_slot),
      .data_wr_data(cap_data_cs),
      .rd_slot     (write_index[LAG_LOG2-1:0]),
      .rd_addr     (window_addr),
      .rd_data     (window_data)
  );

  wire [SLICE_ADDR_W-1:0] slice_offset = tr_read_is ? order_addr : write_addr_is;

  assign tr_addr_is  = slice_base | {{(AST_ADDR_W - SLICE_ADDR_W) {1'b0}}, slice_offset};
  assign tr_wmask_is = {AST_DATA_W{1'b1}};

  // ==========================================================================
  // Op counter
  // ==========================================================================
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
    end else if (active) begin
      count_low      <= count_low + 1'b1;
      count_low_full <= (count_low == COUNT_LOW_LAST - 1'b1);
      if (count_low_full) count_high <= count_high + 1'b1;
    end else if (tr_go && state == ST_IDLE) begin
      count_low      <= {COUNT_LOW_W{1'b0}};
      count_high     <= {COUNT_HIGH_W{1'b0}};
      count_low_full <= 1'b0;
    end
  end

  assign op_count = {count_high, count_low};

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  reg [AST_ENTRY_W-1:0] last_read_entry;
  reg [AST_OPNUM_W-1:0] last_read_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      read_index    <= {INDEX_W{1'b0}};
      write_index   <= {INDEX_W{1'b0}};
      drain_count   <= 3'd0;
      pend_entry    <= {PEND_W{1'b0}};
      cur_entry     <= {AST_ENTRY_W{1'b0}};
      cur_down      <= 1'b0;
      cur_read_pol  <= 1'b0;
      cur_has_write <= 1'b0;
      cur_write_pol <= 1'b0;
      window_count  <= {WINDOW_W{1'b0}};
      tr_window     <= {WINDOW_W{1'b0}};
    end else begin
      // start at the grant
      if (tr_go && state == ST_IDLE) begin
        state        <= ST_PREDICT;
        read_index   <= {INDEX_W{1'b0}};
        write_index  <= {INDEX_W{1'b0}};
        pend_entry   <= {PEND_W{1'b0}};
        window_count <= {WINDOW_W{1'b0}};
      end else if (state != ST_IDLE) begin
        window_count <= window_count + 1'b1;
      end

      // issue
      if (active) begin
        if (go_next) begin
          state         <= ST_ELEMENT;
          read_index    <= {INDEX_W{1'b0}};
          write_index   <= {INDEX_W{1'b0}};
          pend_entry    <= pend_entry + 1'b1;
          cur_entry     <= pend_entry[AST_ENTRY_W-1:0];
          cur_down      <= pend_down;
          cur_read_pol  <= pend_read_pol;
          cur_has_write <= pend_has_write;
          cur_write_pol <= pend_write_pol;
        end else if (go_drain) begin
          state       <= ST_DRAIN;
          drain_count <= grp_lat + DRAIN_BASE;
        end else if (do_read) begin
          read_index <= read_index + 1'b1;
        end else begin
          write_index <= write_index + 1'b1;
        end
      end

      // drain and release
      if (state == ST_DRAIN) begin
        if (drain_count == 3'd0) begin
          state     <= ST_IDLE;
          tr_window <= window_count + 1'b1;
        end else begin
          drain_count <= drain_count - 3'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Issue stage registers
  // ==========================================================================
  wire invert_write = (cur_write_pol != cur_read_pol);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_is     <= 1'b0;
      tr_read_is      <= 1'b0;
      tr_wdata_is     <= {AST_DATA_W{1'b0}};
      write_addr_is   <= {SLICE_ADDR_W{1'b0}};
      tag_predict_is  <= 1'b0;
      tag_first_is    <= 1'b0;
      tag_last_is     <= 1'b0;
      tag_down_is     <= 1'b0;
      tag_pol_is      <= 1'b0;
      tag_slot_is     <= {LAG_LOG2{1'b0}};
      last_read_entry <= {AST_ENTRY_W{1'b0}};
      last_read_num   <= {AST_OPNUM_W{1'b0}};
    end else begin
      tr_valid_is <= active;
      tr_read_is  <= active && do_read;
      if (do_read) begin
        tag_predict_is <= predicting;
        tag_first_is   <= (read_index == {INDEX_W{1'b0}});
        tag_last_is    <= read_last;
        tag_down_is    <= !predicting && cur_down;
        tag_pol_is     <= !predicting && cur_read_pol;
        tag_slot_is    <= read_index[LAG_LOG2-1:0];
      end
      if (do_write) begin
        write_addr_is <= window_addr;
        tr_wdata_is   <= window_data ^ (invert_write ? width_mask : {AST_DATA_W{1'b0}});
      end
      if (in_element && do_read && read_last) begin
        last_read_entry <= cur_entry;
        last_read_num   <= op_count;
      end
    end
  end

  // ==========================================================================
  // Read tags to stage C
  // ==========================================================================
  // Tag bundle {valid read, predict, first, last, down, polarity, slot}, one
  // register per stage from M on, tapped at I + 2 + Lg.
  localparam integer TAG_W = 6 + LAG_LOG2;
  localparam integer TAG_STAGES = 4;
  localparam integer TAG_VALID_BIT = TAG_W - 1;
  localparam integer TAG_PREDICT_BIT = TAG_W - 2;
  localparam integer TAG_FIRST_BIT = TAG_W - 3;
  localparam integer TAG_LAST_BIT = TAG_W - 4;
  localparam integer TAG_DOWN_BIT = TAG_W - 5;
  localparam integer TAG_POL_BIT = TAG_W - 6;

  wire [TAG_W-1:0] tag_is = {
    tr_valid_is && tr_read_is,
    tag_predict_is,
    tag_first_is,
    tag_last_is,
    tag_down_is,
    tag_pol_is,
    tag_slot_is
  };

  reg [TAG_W-1:0] tag_ms;
  reg [TAG_STAGES*TAG_W-1:0] tag_pipe;
  integer stage;

  // tag_pipe slot k holds the tag of the op at I + 2 + k
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ms   <= {TAG_W{1'b0}};
      tag_pipe <= {(TAG_STAGES * TAG_W) {1'b0}};
    end else begin
      tag_ms <= tag_is;
      tag_pipe[0+:TAG_W] <= tag_ms;
      for (stage = 1; stage < TAG_STAGES; stage = stage + 1) begin
        tag_pipe[stage*TAG_W+:TAG_W] <= tag_pipe[(stage-1)*TAG_W+:TAG_W];
      end
    end
  end

  wire [TAG_W-1:0] tag_cs = tag_pipe[grp_lat*TAG_W+:TAG_W];

  assign capture_valid   = tag_cs[TAG_VALID_BIT];
  assign capture_predict = tag_cs[TAG_PREDICT_BIT];
  assign capture_slot    = tag_cs[LAG_LOG2-1:0];

  wire capture_first = tag_cs[TAG_FIRST_BIT];
  wire capture_last = tag_cs[TAG_LAST_BIT];
  wire capture_down = tag_cs[TAG_DOWN_BIT];
  wire capture_pol = tag_cs[TAG_POL_BIT];

  // ==========================================================================
  // Signatures
  // ==========================================================================
  reg [AST_DATA_W-1:0] predict_true;
  reg [AST_DATA_W-1:0] predict_inverse;
  reg [AST_DATA_W-1:0] signature;

  wire [AST_DATA_W-1:0] zero_word = {AST_DATA_W{1'b0}};
  wire [AST_DATA_W-1:0] expected = capture_pol ? predict_inverse : predict_true;
  wire [AST_DATA_W-1:0] complement = ~cap_data_cs & width_mask;

  wire [AST_DATA_W-1:0] true_next;
  wire [AST_DATA_W-1:0] inverse_next;
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_DATA_W-1:0] true_back;
  wire [AST_DATA_W-1:0] inverse_back;
  // verilator lint_on UNUSEDSIGNAL

  ast_misr u_misr_true (
      .state  (capture_first ? zero_word : predict_true),
      .data   (cap_data_cs),
      .forward(true_next),
      .inverse(true_back)
  );

  ast_misr u_misr_inverse (
      .state  (capture_first ? zero_word : predict_inverse),
      .data   (complement),
      .forward(inverse_next),
      .inverse(inverse_back)
  );

  // an up element starts from 0, a down element from the prediction
  wire [AST_DATA_W-1:0] sig_start = capture_down ? expected : zero_word;
  wire [AST_DATA_W-1:0] sig_forward;
  wire [AST_DATA_W-1:0] sig_inverse;

  ast_misr u_misr_sig (
      .state  (capture_first ? sig_start : signature),
      .data   (cap_data_cs),
      .forward(sig_forward),
      .inverse(sig_inverse)
  );

  wire [AST_DATA_W-1:0] sig_next = capture_down ? sig_inverse : sig_forward;
  wire [AST_DATA_W-1:0] sig_target = capture_down ? zero_word : expected;
  wire [AST_DATA_W-1:0] sig_diff = sig_next ^ sig_target;
  wire element_capture = capture_valid && !capture_predict;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_true    <= {AST_DATA_W{1'b0}};
      predict_inverse <= {AST_DATA_W{1'b0}};
      signature       <= {AST_DATA_W{1'b0}};
      misr_state      <= {AST_DATA_W{1'b0}};
      tr_fail_ks      <= 1'b0;
      tr_bits_ks      <= {AST_DATA_W{1'b0}};
      tr_entry_ks     <= {AST_ENTRY_W{1'b0}};
      tr_num_ks       <= {AST_OPNUM_W{1'b0}};
      tr_mismatch     <= 1'b0;
    end else begin
      if (capture_valid && capture_predict) begin
        predict_true    <= true_next;
        predict_inverse <= inverse_next;
      end
      if (element_capture) signature <= sig_next;

      tr_fail_ks <= element_capture && capture_last && (sig_diff != zero_word);
      if (element_capture && capture_last) begin
        misr_state  <= sig_next;
        tr_bits_ks  <= sig_diff;
        tr_entry_ks <= last_read_entry;
        tr_num_ks   <= last_read_num;
      end

      if (run_start) tr_mismatch <= 1'b0;
      else if (element_capture && capture_last && (sig_diff != zero_word)) tr_mismatch <= 1'b1;
    end
  end

endmodule
