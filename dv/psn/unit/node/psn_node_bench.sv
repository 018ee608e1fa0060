// ============================================================================
// psn_node_bench.sv : one scan node, core model and reference
// ============================================================================

module psn_node_bench #(
    parameter int W = 16,
    parameter int CH = 5,
    parameter int NODE_ID = 3,
    parameter int FAIL_COUNT_W = 16,
    parameter int PROGRAM = 0,
    parameter int SEED = 1
) (
    output logic done,
    output int   errors
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  localparam int WPR = 32 / W;
  localparam int SB_W = AST_PSN_SB_W;
  localparam int MAX_BITS = AST_PSN_P_MAX * 32;
  localparam int MAX_LEN = 8;
  localparam int PERIOD = 10;
  localparam logic [AST_PSN_DESC_W-1:0] DESC = ast_psn_scan_desc(CH);
  localparam logic [63:0] CHAIN_ONES = (64'd1 << CH) - 64'd1;
  localparam logic [31:0] CHAIN_MASK = CHAIN_ONES[31:0];

  // programs
  localparam int PROG_NODE = 0;
  localparam int PROG_SCAN = 1;

  // model event kinds, in the order applied at one edge
  localparam int EV_CLEAR = 0;
  localparam int EV_RESULT = 1;
  localparam int EV_FIELD = 2;
  localparam int EV_CAPTURE = 3;
  localparam int EV_WRITE = 4;
  localparam int EV_CMD = 5;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [W-1:0] in_data = '0;
  logic [SB_W-1:0] in_sb = '0;
  logic out_valid;
  logic [W-1:0] out_data;
  logic [SB_W-1:0] out_sb;
  logic scan_en;
  logic scan_shift;
  logic capture_en;
  logic [31:0] scan_in;
  logic [31:0] scan_out;
  logic [1:0] rep_row_en;
  logic [31:0] rep_row_addr;
  logic [1:0] rep_col_en;
  logic [13:0] rep_col_io;

  always #(PERIOD / 2) clk = ~clk;

  ast_psn_node #(
      .NODE_ID     (NODE_ID),
      .DESC        (DESC),
      .W           (W),
      .FAIL_COUNT_W(FAIL_COUNT_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_sb       (in_sb),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_sb      (out_sb),
      .scan_en     (scan_en),
      .scan_shift  (scan_shift),
      .capture_en  (capture_en),
      .scan_in     (scan_in),
      .scan_out    (scan_out),
      .fail_valid  (1'b0),
      .fail_addr   (16'd0),
      .fail_bits   (72'd0),
      .rep_row_en  (rep_row_en),
      .rep_row_addr(rep_row_addr),
      .rep_col_en  (rep_col_en),
      .rep_col_io  (rep_col_io)
  );

  // edge n is at time n * PERIOD + PERIOD / 2, and a word driven after it
  // is at the node's input in cycle n + 1
  function automatic int edge_now();
    return int'(($time - 64'(PERIOD / 2)) / 64'(PERIOD));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("W=%0d CH=%0d t=%0t %s", W, CH, $time, what);
  endtask

  // ==========================================================================
  // Reference state
  // ==========================================================================
  typedef struct {
    int edge_n;
    int kind;
    logic [CH-1:0] fails;
    bit compare;
  } event_t;

  typedef struct {
    int cycle;
    int frame;
    logic [CH-1:0] scan_in;
    logic [CH-1:0] expect_bits;
    logic [CH-1:0] care;
    bit compare;
  } shift_t;

  typedef struct {
    logic [W-1:0] data;
    logic [SB_W-1:0] sb;
    bit is_scan;
    logic [W-1:0] want;
    int frame;
    bit enable;
    int offset;
  } word_t;

  // settings as of the last word sent
  bit m_enable;
  bit m_compare;
  int m_offset;
  int m_settle;
  int m_wait;
  int m_frame;

  // capture sequence, cycles t + 2 to t + 1 + T
  bit m_seq_on;
  int m_seq_first;
  int m_seq_last;
  int m_low_last;
  int m_capture_cycle;

  // counters, applied from the event list when a read is sent
  event_t events[$];
  int m_shifts;
  int m_fail_count;
  int m_first_shift;
  logic [CH-1:0] m_first_mask;
  bit m_fail;
  bit m_capture_err;
  bit m_field_err;
  bit m_write_err;
  bit m_cmd_err;

  shift_t shifts_q[$];
  word_t words_q[$];
  logic [CH-1:0] resp_tab[int];

  // enable history for the pin check: value from the given cycle on
  int en_cycle[$];
  bit en_value[$];
  bit low_tab[int];
  bit capture_tab[int];

  int sent_words;
  int seen_words;
  int field_errs;
  int capture_errs;
  int dropped_results;
  int saturated;
  int pulse_checks;
  int shift_count;
  int capture_count;
  int check_count;

  // ==========================================================================
  // Core model
  // ==========================================================================
  int chain_len[CH];
  logic [MAX_LEN-1:0] chain[CH];
  int pulse_latency;
  int pulse_count;
  int pulse_edges[$];

  always_comb begin
    scan_out = '0;
    for (int c = 0; c < CH; c++) scan_out[c] = chain[c][chain_len[c]-1];
  end

  function automatic logic [MAX_LEN-1:0] capture_fn(input logic [MAX_LEN-1:0] state, input int c,
                                                    input int len);
    logic [MAX_LEN-1:0] next;
    next = '0;
    for (int i = 0; i < len; i++) begin
      next[i] = state[(i+1)%len] ^ state[i] ^ ((i + c) % 3 == 0);
    end
    return next;
  endfunction

  // ==========================================================================
  // Status model
  // ==========================================================================
  // A result at the edge of a CLEAR came first in the stream and is dropped.
  function automatic void apply_events(input int last_edge);
    event_t due[$];
    event_t keep[$];
    int clear_edges[$];
    foreach (events[i]) begin
      if (events[i].edge_n <= last_edge) due.push_back(events[i]);
      else keep.push_back(events[i]);
    end
    events = keep;
    due.sort() with (item.edge_n * 8 + item.kind);
    foreach (due[i]) begin
      case (due[i].kind)
        EV_CLEAR: begin
          m_shifts = 0;
          m_fail_count = 0;
          m_first_shift = 0;
          m_first_mask = '0;
          m_fail = 0;
          m_capture_err = 0;
          m_field_err = 0;
          m_write_err = 0;
          m_cmd_err = 0;
          clear_edges.push_back(due[i].edge_n);
        end
        EV_RESULT: begin
          bit dropped;
          dropped = 0;
          foreach (clear_edges[j]) if (clear_edges[j] == due[i].edge_n) dropped = 1;
          if (dropped) dropped_results++;
          if (!dropped) begin
            if (due[i].compare && due[i].fails != '0) begin
              if (!m_fail) begin
                m_first_shift = m_shifts;
                m_first_mask  = due[i].fails;
              end
              m_fail = 1;
              if (m_fail_count < (1 << FAIL_COUNT_W) - 1) m_fail_count++;
              else saturated++;
            end
            m_shifts++;
          end
        end
        EV_FIELD: m_field_err = 1;
        EV_CAPTURE: m_capture_err = 1;
        EV_WRITE: m_write_err = 1;
        default: m_cmd_err = 1;
      endcase
    end
  endfunction

  function automatic logic [31:0] reg_value(input int idx, input int cycle);
    logic [31:0] v;
    v = '0;
    apply_events(cycle - 1);
    case (idx)
      0: v = {8'hA5, 4'd1, 14'd0, 6'(CH)};
      1: v = {30'd0, m_compare, m_enable};
      2: v = m_offset;
      3: v = {16'd0, 8'(m_wait), 8'(m_settle)};
      5: begin
        v[0] = m_fail;
        v[1] = m_capture_err;
        v[2] = m_field_err;
        v[3] = m_write_err;
        v[4] = m_cmd_err;
        v[5] = m_seq_on && cycle >= m_seq_first && cycle <= m_seq_last;
      end
      6: v = m_shifts;
      7: v = m_fail_count;
      8: v = m_first_shift;
      9: v[CH-1:0] = m_first_mask;
      default: v = '0;
    endcase
    return v;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  int gap_percent;
  int gap_max;

  function automatic logic [SB_W-1:0] make_sb(input int kind, input int id, input int idx,
                                              input int pos, input bit write, input int fword,
                                              input bit fend, input bit capt, input bit lshift);
    logic [SB_W-1:0] sb;
    sb = '0;
    sb[AST_PSN_SB_KIND_LSB+:2] = 2'(kind);
    if (kind == int'(AST_PSN_KIND_REG)) begin
      sb[AST_PSN_SB_ID_LSB+:5]  = 5'(id);
      sb[AST_PSN_SB_REG_LSB+:5] = 5'(idx);
      sb[AST_PSN_SB_POS_LSB+:2] = 2'(pos);
      sb[AST_PSN_SB_WRITE_BIT]  = write;
    end
    if (kind == int'(AST_PSN_KIND_SCAN)) begin
      sb[AST_PSN_SB_FWORD_LSB+:6] = 6'(fword);
      sb[AST_PSN_SB_FEND_BIT] = fend;
      sb[AST_PSN_SB_CAPT_BIT] = capt;
      sb[AST_PSN_SB_LSHIFT_BIT] = lshift;
    end
    return sb;
  endfunction

  // Drives one word after some gap and returns its input cycle. in_valid
  // stays high until the next gap or idle, because a low and a high
  // nonblocking write at one edge from two calls ended low in Verilator.
  task automatic drive(input logic [W-1:0] data, input logic [SB_W-1:0] sb, output int cycle);
    if (gap_max > 0 && $urandom_range(99) < gap_percent) begin
      int gap;
      gap = $urandom_range(gap_max, 1);
      in_valid <= 1'b0;
      in_data  <= random_word();
      in_sb    <= '0;
      repeat (gap) @(posedge clk);
    end
    in_valid <= 1'b1;
    in_data  <= data;
    in_sb    <= sb;
    cycle = edge_now() + 1;
    @(posedge clk);
    sent_words++;
  endtask

  task automatic idle(input int cycles);
    in_valid <= 1'b0;
    in_sb    <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic push_plain(input logic [W-1:0] data, input logic [SB_W-1:0] sb,
                            input logic [W-1:0] want);
    word_t rec;
    rec.data = data;
    rec.sb = sb;
    rec.is_scan = 0;
    rec.want = want;
    rec.frame = 0;
    rec.enable = 0;
    rec.offset = 0;
    words_q.push_back(rec);
  endtask

  task automatic send_header();
    for (int k = 0; k < WPR; k++) begin
      logic [W-1:0] data;
      logic [SB_W-1:0] sb;
      int cycle;
      data = random_word();
      sb   = make_sb(int'(AST_PSN_KIND_HDR), 0, 0, 0, 0, 0, 0, 0, 0);
      push_plain(data, sb, data);
      drive(data, sb, cycle);
    end
  endtask

  // register write of one value, with the model updated at the last word
  task automatic reg_write(input int id, input int idx, input logic [31:0] value);
    bit mine;
    bit bcast;
    send_header();
    mine  = (id == NODE_ID) || (id == 31);
    bcast = (id == 31);
    for (int k = 0; k < WPR; k++) begin
      logic [W-1:0] data;
      logic [SB_W-1:0] sb;
      int cycle;
      data = value[k*W+:W];
      sb   = make_sb(int'(AST_PSN_KIND_REG), id, idx, k, 1, 0, 0, 0, 0);
      push_plain(data, sb, data);
      drive(data, sb, cycle);
      if (k == WPR - 1 && mine) model_write(idx, value, bcast, cycle);
    end
  endtask

  function automatic void model_write(input int idx, input logic [31:0] value, input bit bcast,
                                      input int cycle);
    event_t ev;
    ev.edge_n  = cycle;
    ev.fails   = '0;
    ev.compare = 0;
    case (idx)
      1: begin
        m_enable  = value[0];
        m_compare = value[1];
        en_cycle.push_back(cycle + 1);
        en_value.push_back(value[0]);
        if (!value[0]) begin
          // disabling ends the sequence
          if (m_seq_on && m_seq_last > cycle) m_seq_last = cycle;
          foreach (low_tab[c]) if (c > cycle) low_tab[c] = 0;
          foreach (capture_tab[c]) if (c > cycle) capture_tab[c] = 0;
        end
      end
      2: m_offset = int'(value[10:0]);
      3: begin
        m_settle = int'(value[7:0]);
        m_wait   = int'(value[15:8]);
      end
      4: begin
        if (value[31:1] != 0) begin
          ev.kind = EV_CMD;
          events.push_back(ev);
        end else if (value[0]) begin
          ev.kind = EV_CLEAR;
          events.push_back(ev);
        end
      end
      default: begin
        if (!(bcast && idx >= 16)) begin
          ev.kind = EV_WRITE;
          events.push_back(ev);
        end
      end
    endcase
  endfunction

  task automatic reg_read(input int id, input int idx);
    logic [31:0] value;
    send_header();
    for (int k = 0; k < WPR; k++) begin
      logic [W-1:0] data;
      logic [SB_W-1:0] sb;
      word_t rec;
      int cycle;
      data = random_word();
      sb = make_sb(int'(AST_PSN_KIND_REG), id, idx, k, 0, 0, 0, 0, 0);
      rec.data = data;
      rec.sb = sb;
      rec.is_scan = 0;
      rec.frame = 0;
      rec.enable = 0;
      rec.offset = 0;
      if (k == 0) begin
        // the snapshot is due when the first word is at the node
        if (gap_max > 0 && $urandom_range(99) < gap_percent) idle($urandom_range(gap_max, 1));
        in_valid <= 1'b1;
        in_data <= data;
        in_sb <= sb;
        cycle = edge_now() + 1;
        if (id == NODE_ID) value = reg_value(idx, cycle);
        rec.want = (id == NODE_ID) ? value[0+:W] : data;
        words_q.push_back(rec);
        @(posedge clk);
        sent_words++;
      end else begin
        rec.want = (id == NODE_ID) ? value[k*W+:W] : data;
        words_q.push_back(rec);
        drive(data, sb, cycle);
      end
    end
  endtask

  // one frame of nwords words with the given bits
  task automatic send_frame(input int nwords, input logic [MAX_BITS-1:0] bits, input bit capt,
                            input bit lshift);
    for (int k = 0; k < nwords; k++) begin
      logic [W-1:0] data;
      logic [SB_W-1:0] sb;
      word_t rec;
      int cycle;
      bit fend;
      fend = (k == nwords - 1);
      data = bits[k*W+:W];
      sb = make_sb(int'(AST_PSN_KIND_SCAN), 0, 0, 0, 0, k, fend, capt, fend && lshift);
      rec.data = data;
      rec.sb = sb;
      rec.is_scan = 1;
      rec.want = '0;
      rec.frame = m_frame;
      rec.enable = m_enable;
      rec.offset = m_offset;
      words_q.push_back(rec);
      drive(data, sb, cycle);
      if (fend) model_frame_end(nwords, bits, capt, lshift, cycle);
    end
  endtask

  function automatic void model_frame_end(input int nwords, input logic [MAX_BITS-1:0] bits,
                                          input bit capt, input bit lshift, input int t);
    int field_w;
    bit fits;
    bit blocked;
    event_t ev;
    ev.edge_n = t;
    ev.fails = '0;
    ev.compare = 0;
    field_w = m_compare ? 3 * CH : CH;
    fits = (m_offset + field_w) <= nwords * W;
    blocked = m_seq_on && t < m_seq_last;
    if (!capt && m_enable) begin
      if (!fits) begin
        field_errs++;
        ev.kind = EV_FIELD;
        events.push_back(ev);
      end
      if (blocked) begin
        capture_errs++;
        ev.kind = EV_CAPTURE;
        events.push_back(ev);
      end
      if (fits && !blocked) begin
        shift_t sh;
        sh.cycle   = t + 1;
        sh.frame   = m_frame;
        sh.compare = m_compare;
        for (int c = 0; c < CH; c++) begin
          sh.scan_in[c] = bits[m_offset+c];
          sh.expect_bits[c] = m_compare ? bits[m_offset+CH+c] : 1'b0;
          sh.care[c] = m_compare ? bits[m_offset+2*CH+c] : 1'b0;
        end
        shifts_q.push_back(sh);
        if (lshift) begin
          int total;
          total = 2 * m_settle + m_wait + 1;
          m_seq_on = 1;
          m_seq_first = t + 2;
          m_seq_last = t + 1 + total;
          m_low_last = t + 2 + m_settle + m_wait;
          m_capture_cycle = t + 2 + m_settle;
          for (int c = t + 2; c <= m_low_last; c++) low_tab[c] = 1;
          capture_tab[m_capture_cycle] = 1;
        end
      end
    end
    m_frame++;
  endfunction

  function automatic logic [W-1:0] random_word();
    logic [31:0] value;
    value = $urandom;
    return value[W-1:0];
  endfunction

  function automatic logic [MAX_BITS-1:0] random_bits();
    logic [MAX_BITS-1:0] bits;
    for (int i = 0; i < MAX_BITS / 32; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit enable_pin_model;

  always @(posedge clk) begin
    if (rst_n) begin
      int now;
      bit en;
      bit want_en;
      bit want_capture;
      now = edge_now();

      // enable in this cycle
      while (en_cycle.size() > 0 && en_cycle[0] <= now) begin
        enable_pin_model = en_value[0];
        void'(en_cycle.pop_front());
        void'(en_value.pop_front());
      end
      en = enable_pin_model;
      want_en = en && !(low_tab.exists(now) && low_tab[now]);
      want_capture = en && capture_tab.exists(now) && capture_tab[now];
      if (scan_en !== want_en) fail($sformatf("scan_en %b, expected %b", scan_en, want_en));
      if (capture_en !== want_capture)
        fail($sformatf("capture_en %b, expected %b", capture_en, want_capture));
      if (capture_en) capture_count++;

      // shifts
      if (shifts_q.size() > 0 && shifts_q[0].cycle == now) begin
        shift_t sh;
        logic [CH-1:0] leave;
        sh = shifts_q.pop_front();
        if (!scan_shift) begin
          fail($sformatf("no shift for frame %0d", sh.frame));
        end else begin
          if (scan_in[CH-1:0] !== sh.scan_in)
            fail($sformatf("scan_in %h, expected %h", scan_in[CH-1:0], sh.scan_in));
          if ((scan_in & ~CHAIN_MASK) !== '0) fail("scan_in above the chains is not zero");
          for (int c = 0; c < CH; c++) leave[c] = chain[c][chain_len[c]-1];
          resp_tab[sh.frame] = sh.compare ? ((leave ^ sh.expect_bits) & sh.care) : leave;
          begin
            event_t ev;
            ev.edge_n  = now + 1;
            ev.kind    = EV_RESULT;
            ev.fails   = (leave ^ sh.expect_bits) & sh.care;
            ev.compare = sh.compare;
            events.push_back(ev);
          end
          shift_count++;
        end
      end else if (scan_shift) begin
        fail("unexpected shift");
      end

      // core: shift, then pulses
      if (scan_shift) begin
        for (int c = 0; c < CH; c++) chain[c] <= {chain[c][MAX_LEN-2:0], scan_in[c]};
      end
      if (capture_en) begin
        for (int k = 0; k < pulse_count; k++) pulse_edges.push_back(now + pulse_latency + k);
      end
      while (pulse_edges.size() > 0 && pulse_edges[0] == now) begin
        void'(pulse_edges.pop_front());
        if (scan_en) fail("clock pulse with scan_en high");
        pulse_checks++;
        if (pulse_edges.size() == 0 || pulse_edges[0] != now) begin
          for (int c = 0; c < CH; c++) chain[c] <= capture_fn(chain[c], c, chain_len[c]);
        end
      end
    end
  end

  // egress words against the reference
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      word_t rec;
      logic [W-1:0] want;
      seen_words++;
      if (words_q.size() == 0) begin
        fail("egress word without an ingress word");
      end else begin
        rec = words_q.pop_front();
        if (out_sb !== rec.sb) fail($sformatf("sideband %h, expected %h", out_sb, rec.sb));
        if (rec.is_scan) begin
          int fword;
          logic [CH-1:0] resp;
          fword = int'(rec.sb[AST_PSN_SB_FWORD_LSB+:6]);
          resp  = resp_tab.exists(rec.frame - 2) ? resp_tab[rec.frame-2] : '0;
          want  = rec.data;
          if (rec.enable) begin
            for (int i = 0; i < W; i++) begin
              int b;
              b = fword * W + i;
              if (b >= rec.offset && b < rec.offset + CH) want[i] = resp[b-rec.offset];
            end
          end
        end else begin
          want = rec.want;
        end
        if (out_data !== want)
          fail($sformatf("egress word %h, expected %h (sideband %h)", out_data, want, rec.sb));
        check_count++;
      end
    end
  end

  // ==========================================================================
  // Programs
  // ==========================================================================
  task automatic reset_model();
    m_enable = 0;
    m_compare = 0;
    m_offset = 0;
    m_settle = 2;
    m_wait = 4;
    m_frame = 0;
    m_seq_on = 0;
    m_shifts = 0;
    m_fail_count = 0;
    m_first_shift = 0;
    m_first_mask = '0;
    m_fail = 0;
    m_capture_err = 0;
    m_field_err = 0;
    m_write_err = 0;
    m_cmd_err = 0;
    enable_pin_model = 0;
  endtask

  task automatic read_all();
    for (int idx = 0; idx < 32; idx++) reg_read(NODE_ID, idx);
  endtask

  // every offset of a frame, in one mode
  task automatic sweep_offsets(input bit compare, input int nwords);
    reg_write(($urandom_range(1) != 0) ? 31 : NODE_ID, 1, {30'd0, compare, 1'b1});
    for (int offset = 0; offset < nwords * W; offset++) begin
      reg_write(($urandom_range(3) == 0) ? 31 : NODE_ID, 2, offset);
      for (int f = 0; f < 3; f++) begin
        send_header();
        send_frame(nwords, random_bits(), $urandom_range(7) == 0, 0);
      end
      if ($urandom_range(15) == 0) reg_read(NODE_ID, 5);
    end
  endtask

  task automatic node_program();
    int nwords;
    // smallest frame that holds the compare field at any shift
    nwords = (3 * CH + W - 1) / W + 2;

    read_all();

    // offsets, without and with gaps
    for (int pass = 0; pass < 2; pass++) begin
      gap_percent = pass == 0 ? 0 : 30;
      gap_max = pass == 0 ? 0 : 3;
      sweep_offsets(0, nwords);
      sweep_offsets(1, nwords);
      read_all();
    end

    // offsets far beyond any frame
    gap_percent = 20;
    gap_max = 2;
    for (int n = 0; n < 16; n++) begin
      reg_write(NODE_ID, 2, $urandom_range(2047, 512));
      send_header();
      send_frame(nwords, random_bits(), 0, 0);
      reg_read(NODE_ID, 5);
    end

    // writes that are refused, ignored or meant for another node
    reg_write(NODE_ID, 4, 32'd1);
    reg_read(NODE_ID, 5);
    reg_write(NODE_ID == 1 ? 2 : 1, 2, 32'd7);
    reg_read(NODE_ID == 1 ? 2 : 1, 2);
    reg_read(NODE_ID, 2);
    reg_write(31, 20, 32'hFFFF_FFFF);
    reg_read(NODE_ID, 5);
    reg_write(NODE_ID, 0, 32'd1);
    reg_read(NODE_ID, 5);
    reg_write(NODE_ID, 4, 32'd1);
    reg_write(NODE_ID, 12, 32'd1);
    reg_read(NODE_ID, 5);
    reg_write(NODE_ID, 4, 32'd1);
    reg_write(NODE_ID, 20, 32'd1);
    reg_read(NODE_ID, 5);
    reg_write(NODE_ID, 4, 32'd3);
    reg_read(NODE_ID, 5);
    reg_write(31, 3, 32'h0000_0305);
    read_all();

    // disabled host passes frames unchanged
    reg_write(NODE_ID, 1, 32'd2);
    reg_write(NODE_ID, 2, 32'd1);
    for (int f = 0; f < 6; f++) begin
      send_header();
      send_frame(nwords, random_bits(), 0, 0);
    end
    read_all();
  endtask

  // one pattern of shift frames and capture frames
  task automatic pattern(input int nwords, input int shifts, input int captures,
                         input bit with_header);
    if (with_header) send_header();
    for (int f = 0; f < shifts; f++) send_frame(nwords, random_bits(), 0, f == shifts - 1);
    for (int f = 0; f < captures; f++) send_frame(nwords, random_bits(), 1, 0);
  endtask

  task automatic set_capture(input int settle, input int wait_cycles, input int latency,
                             input int pulses);
    reg_write(NODE_ID, 3, {16'd0, 8'(wait_cycles), 8'(settle)});
    pulse_latency = latency;
    pulse_count   = pulses;
  endtask

  task automatic scan_program();
    int nwords;
    nwords = (3 * CH + W - 1) / W + 1;
    gap_percent = 0;
    gap_max = 0;

    read_all();

    // unload then compare, long capture frames
    reg_write(NODE_ID, 2, W - 1);
    set_capture(2, 4, 1, 2);
    reg_write(NODE_ID, 1, 32'd1);
    idle(3);
    for (int n = 0; n < 4; n++) pattern(nwords, 1 + n, 12, 1);
    read_all();
    reg_write(NODE_ID, 1, 32'd3);
    idle(3);
    for (int n = 0; n < 8; n++) pattern(nwords, 3, 12, n == 0);
    pattern(nwords, 1, 2, 1);
    read_all();

    // several settle and wait times, with gaps
    gap_percent = 25;
    gap_max = 3;
    for (int n = 0; n < 12; n++) begin
      int settle;
      int wait_cycles;
      int total;
      int captures;
      settle = $urandom_range(6);
      wait_cycles = $urandom_range(6, 2);
      total = 2 * settle + wait_cycles + 1;
      captures = (total + nwords - 1) / nwords;
      if (captures < 2) captures = 2;
      set_capture(settle, wait_cycles, $urandom_range(wait_cycles - 1, 1), 2);
      idle(settle + 1);
      for (int k = 0; k < 3; k++) pattern(nwords, $urandom_range(4, 1), captures, k == 0);
      reg_read(NODE_ID, 5);
      reg_read(NODE_ID, 7);
    end
    read_all();

    // no settle and no wait, then the longest sequence
    set_capture(0, 0, 1, 0);
    for (int k = 0; k < 3; k++) pattern(nwords, 2, 2, k == 0);
    set_capture(255, 255, 200, 2);
    pattern(nwords, 2, (2 * 255 + 255 + 1 + nwords - 1) / nwords, 1);
    pattern(nwords, 2, 2, 0);
    pattern(nwords, 2, (2 * 255 + 255 + 1 + nwords - 1) / nwords, 0);
    read_all();

    // a CLEAR right behind a shift frame, which meets its result with W = 32
    gap_percent = 0;
    send_header();
    send_frame(nwords, random_bits(), 0, 0);
    reg_write(NODE_ID, 4, 32'd1);
    read_all();

    // capture frames too short: a shift inside the sequence
    set_capture(nwords + 2, 4, 2, 2);
    reg_write(NODE_ID, 4, 32'd1);
    for (int k = 0; k < 3; k++) pattern(nwords, 2, 1, k == 0);
    read_all();

    // P = 1 with C = 2: one capture pulse fits S = 0 and Q = 1 only
    reg_write(NODE_ID, 4, 32'd1);
    reg_write(NODE_ID, 2, 32'd0);
    reg_write(NODE_ID, 1, 32'd1);
    if (CH <= W) begin
      set_capture(0, 1, 1, 1);
      for (int k = 0; k < 6; k++) pattern(1, 2, 2, k == 0);
      read_all();
      set_capture(1, 2, 1, 2);
      for (int k = 0; k < 4; k++) pattern(1, 3, 2, k == 0);
      for (int k = 0; k < 4; k++) pattern(1, 3, 5, k == 0);
      read_all();
    end

    // field beyond the frame
    reg_write(NODE_ID, 4, 32'd1);
    reg_write(NODE_ID, 2, nwords * W - CH + 1);
    pattern(nwords, 2, 8, 1);
    read_all();

    // disabled host: no shift, scan_en low, frames unchanged
    reg_write(NODE_ID, 2, 32'd0);
    reg_write(NODE_ID, 1, 32'd2);
    for (int k = 0; k < 3; k++) pattern(nwords, 3, 8, 1);
    read_all();

    // disabling in the middle of a sequence ends it
    set_capture(6, 6, 2, 2);
    reg_write(NODE_ID, 1, 32'd1);
    idle(8);
    pattern(nwords, 2, 0, 1);
    reg_write(NODE_ID, 1, 32'd0);
    idle(20);
    reg_write(NODE_ID, 1, 32'd1);
    idle(8);
    pattern(nwords, 2, 8, 1);
    read_all();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed + W * 100 + CH));
    done = 0;
    errors = 0;
    gap_percent = 0;
    gap_max = 0;
    pulse_latency = 1;
    pulse_count = 2;
    for (int c = 0; c < CH; c++) begin
      chain_len[c] = $urandom_range(MAX_LEN, 1);
      chain[c] = MAX_LEN'($urandom);
    end
    reset_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (PROGRAM == PROG_SCAN) scan_program();
    else node_program();

    idle(40);
    if (words_q.size() != 0) fail($sformatf("%0d words did not leave", words_q.size()));
    if (shifts_q.size() != 0) fail($sformatf("%0d shifts did not happen", shifts_q.size()));
    if (seen_words != sent_words) fail("egress word count differs");
    $display("bench W=%0d CH=%0d: %0d words checked, %0d shifts, %0d captures, %0d pulses", W, CH,
             check_count, shift_count, capture_count, pulse_checks);
    $display("bench W=%0d CH=%0d: field errors %0d, capture errors %0d, saturated counts %0d", W,
             CH, field_errs, capture_errs, saturated);
    $display("bench W=%0d CH=%0d: results dropped by CLEAR %0d, %0d errors", W, CH,
             dropped_results, errors);
    done = 1;
  end

endmodule
