// ============================================================================
// ast_psn_scan_host.v : scan host, shift, compare and capture timing
// ============================================================================

module ast_psn_scan_host (
    clk,
    rst_n,
    reg_wr,
    reg_bcast,
    reg_idx,
    reg_wdata,
    reg_rdata,
    frame_end,
    frame_capture,
    frame_last_shift,
    field_fits,
    field_bits,
    cfg_enable,
    cfg_offset,
    cfg_compare_next,
    cfg_offset_next,
    resp_ins,
    scan_en,
    scan_shift,
    capture_en,
    scan_in,
    scan_out
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  parameter [AST_PSN_DESC_W-1:0] DESC = ast_psn_scan_desc(1);
  parameter integer FAIL_COUNT_W = AST_PSN_FAIL_COUNT_W;

  localparam integer CH = ast_psn_chains(DESC);
  localparam integer FIELD_W = 3 * CH;
  localparam integer SEQ_W = AST_PSN_SETTLE_W + 2;
  localparam integer SHIFTS_W = AST_PSN_REG_W;
  localparam integer STATUS_W = AST_PSN_SHS_BUSY + 1;
  localparam integer SETTLE_LSB = 0;
  localparam integer WAIT_LSB = 8;
  localparam [SHIFTS_W-1:0] SHIFTS_MAX = {SHIFTS_W{1'b1}};
  localparam [FAIL_COUNT_W-1:0] FAIL_COUNT_MAX = {FAIL_COUNT_W{1'b1}};
  localparam [5:0] CH_BITS = CH[5:0];
  localparam [AST_PSN_REG_W-1:0] ID_VALUE = {AST_PSN_ID_TAG, AST_PSN_ID_KIND_SCAN, 14'd0, CH_BITS};

  input wire clk;
  input wire rst_n;

  // register interface
  input wire reg_wr;
  input wire reg_bcast;
  input wire [AST_PSN_IDX_W-1:0] reg_idx;
  input wire [AST_PSN_REG_W-1:0] reg_wdata;
  output reg [AST_PSN_REG_W-1:0] reg_rdata;

  // frame words from the node, in the cycle the word is at its input
  input wire frame_end;
  input wire frame_capture;
  input wire frame_last_shift;
  input wire field_fits;
  input wire [FIELD_W-1:0] field_bits;

  // field settings and response for the node
  output wire cfg_enable;
  output wire [AST_PSN_OFFSET_W-1:0] cfg_offset;
  output wire cfg_compare_next;
  output wire [AST_PSN_OFFSET_W-1:0] cfg_offset_next;
  output wire [CH-1:0] resp_ins;

  // core pins
  output reg scan_en;
  output reg scan_shift;
  output reg capture_en;
  output wire [AST_PSN_CHAIN_W-1:0] scan_in;
  // chains at and above CH are ignored
  // verilator lint_off UNUSEDSIGNAL
  input wire [AST_PSN_CHAIN_W-1:0] scan_out;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Register writes
  // ==========================================================================
  wire wr_ctrl;
  wire wr_offset;
  wire wr_capture;
  wire wr_cmd;
  wire wr_refused;
  wire cmd_clear;
  wire cmd_refused;

  assign wr_ctrl = reg_wr && (reg_idx == AST_PSN_R_SH_CTRL);
  assign wr_offset = reg_wr && (reg_idx == AST_PSN_R_SH_OFFSET);
  assign wr_capture = reg_wr && (reg_idx == AST_PSN_R_SH_CAPTURE);
  assign wr_cmd = reg_wr && (reg_idx == AST_PSN_R_SH_CMD);

  // a broadcast to the repair hosts' range is not for this host
  assign wr_refused = reg_wr && !(wr_ctrl || wr_offset || wr_capture || wr_cmd) &&
      !(reg_bcast && reg_idx[AST_PSN_IDX_W-1]);

  assign cmd_refused = wr_cmd && (|reg_wdata[AST_PSN_REG_W-1:1]);
  assign cmd_clear = wr_cmd && !cmd_refused && reg_wdata[AST_PSN_SHCMD_CLEAR];

  // ==========================================================================
  // Settings
  // ==========================================================================
  reg enable_q;
  reg compare_q;
  reg [AST_PSN_OFFSET_W-1:0] offset_q;
  reg [AST_PSN_SETTLE_W-1:0] settle_q;
  reg [AST_PSN_WAIT_W-1:0] wait_q;
  wire enable_d;
  wire compare_d;
  wire [AST_PSN_OFFSET_W-1:0] offset_d;
  wire [AST_PSN_SETTLE_W-1:0] settle_d;
  wire [AST_PSN_WAIT_W-1:0] wait_d;

  assign enable_d = wr_ctrl ? reg_wdata[AST_PSN_SHC_ENABLE] : enable_q;
  assign compare_d = wr_ctrl ? reg_wdata[AST_PSN_SHC_COMPARE] : compare_q;
  assign offset_d = wr_offset ? reg_wdata[AST_PSN_OFFSET_W-1:0] : offset_q;
  assign settle_d = wr_capture ? reg_wdata[SETTLE_LSB+:AST_PSN_SETTLE_W] : settle_q;
  assign wait_d = wr_capture ? reg_wdata[WAIT_LSB+:AST_PSN_WAIT_W] : wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      compare_q <= 1'b0;
      offset_q  <= {AST_PSN_OFFSET_W{1'b0}};
      settle_q  <= AST_PSN_CAPTURE_RESET[SETTLE_LSB+:AST_PSN_SETTLE_W];
      wait_q    <= AST_PSN_CAPTURE_RESET[WAIT_LSB+:AST_PSN_WAIT_W];
    end else begin
      enable_q  <= enable_d;
      compare_q <= compare_d;
      offset_q  <= offset_d;
      settle_q  <= settle_d;
      wait_q    <= wait_d;
    end
  end

  assign cfg_enable = enable_q;
  assign cfg_offset = offset_q;
  assign cfg_compare_next = compare_d;
  assign cfg_offset_next = offset_d;

  // ==========================================================================
  // Capture sequence
  // ==========================================================================
  // seq_count_q is 0 in the shift cycle after the last shift frame and
  // counts to T = 2S + Q + 1, the last cycle of the sequence. S and Q are
  // copied at the start, so a SH_CAPTURE write in mid-sequence acts from the
  // next one and can never move or repeat capture_en.
  reg seq_active_q;
  reg [SEQ_W-1:0] seq_count_q;
  reg [AST_PSN_SETTLE_W-1:0] seq_settle_q;
  reg [AST_PSN_WAIT_W-1:0] seq_wait_q;
  wire [SEQ_W-1:0] seq_total;
  wire seq_block;
  wire seq_start;
  wire seq_active_d;
  wire [SEQ_W-1:0] seq_count_d;
  wire [SEQ_W-1:0] capture_at;
  wire [SEQ_W-1:0] low_end;
  wire take_shift;
  wire shift_frame_end;

  assign seq_total = {1'b0, seq_settle_q, 1'b0} + {2'b00, seq_wait_q} + 1'b1;
  assign seq_block = seq_active_q && (seq_count_q < seq_total);

  assign shift_frame_end = frame_end && !frame_capture && enable_q;
  assign take_shift = shift_frame_end && field_fits && !seq_block;
  assign seq_start = take_shift && frame_last_shift;

  assign seq_active_d = enable_d && (seq_start || seq_block);
  assign seq_count_d = (seq_start || !seq_active_d) ? {SEQ_W{1'b0}} : seq_count_q + 1'b1;

  // The copy is taken at the start edge, where the count is still 0 and
  // neither pin compares against it.
  assign capture_at = {2'b00, seq_settle_q} + 1'b1;
  assign low_end = {2'b00, seq_settle_q} + {2'b00, seq_wait_q} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
      seq_count_q  <= {SEQ_W{1'b0}};
      seq_settle_q <= AST_PSN_CAPTURE_RESET[SETTLE_LSB+:AST_PSN_SETTLE_W];
      seq_wait_q   <= AST_PSN_CAPTURE_RESET[WAIT_LSB+:AST_PSN_WAIT_W];
      scan_en      <= 1'b0;
      capture_en   <= 1'b0;
    end else begin
      seq_active_q <= seq_active_d;
      seq_count_q  <= seq_count_d;
      if (seq_start) begin
        seq_settle_q <= settle_d;
        seq_wait_q   <= wait_d;
      end
      scan_en <= enable_d &&
          !(seq_active_d && (seq_count_d != {SEQ_W{1'b0}}) && (seq_count_d <= low_end));
      capture_en <= seq_active_d && (seq_count_d == capture_at);
    end
  end

  // ==========================================================================
  // Shift stage
  // ==========================================================================
  reg [CH-1:0] scan_in_ss;
  reg [CH-1:0] expect_ss;
  reg [CH-1:0] care_ss;
  reg compare_ss;
  reg parity_ss;
  reg frame_parity_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_shift <= 1'b0;
      scan_in_ss <= {CH{1'b0}};
      expect_ss  <= {CH{1'b0}};
      care_ss    <= {CH{1'b0}};
      compare_ss <= 1'b0;
      parity_ss  <= 1'b0;
    end else begin
      scan_shift <= take_shift;
      if (take_shift) begin
        scan_in_ss <= field_bits[0+:CH];
        expect_ss  <= field_bits[CH+:CH];
        care_ss    <= field_bits[2*CH+:CH];
        compare_ss <= compare_q;
        parity_ss  <= frame_parity_q;
      end
    end
  end

  generate
    if (CH < AST_PSN_CHAIN_W) begin : g_scan_in_pad
      assign scan_in = {{(AST_PSN_CHAIN_W - CH) {1'b0}}, scan_in_ss};
    end else begin : g_scan_in_full
      assign scan_in = scan_in_ss;
    end
  endgenerate

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  // scan_out is sampled at the shift edge and compared in the next cycle.
  reg valid_cs;
  reg [CH-1:0] leave_cs;
  reg [CH-1:0] expect_cs;
  reg [CH-1:0] care_cs;
  reg compare_cs;
  reg parity_cs;
  wire [CH-1:0] fail_bits_cs;
  wire [CH-1:0] resp_cs;
  wire fail_cs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_cs   <= 1'b0;
      leave_cs   <= {CH{1'b0}};
      expect_cs  <= {CH{1'b0}};
      care_cs    <= {CH{1'b0}};
      compare_cs <= 1'b0;
      parity_cs  <= 1'b0;
    end else begin
      valid_cs <= scan_shift;
      if (scan_shift) begin
        leave_cs   <= scan_out[CH-1:0];
        expect_cs  <= expect_ss;
        care_cs    <= care_ss;
        compare_cs <= compare_ss;
        parity_cs  <= parity_ss;
      end
    end
  end

  assign fail_bits_cs = (leave_cs ^ expect_cs) & care_cs & {CH{compare_cs}};
  assign resp_cs = compare_cs ? fail_bits_cs : leave_cs;
  assign fail_cs = valid_cs && (|fail_bits_cs);

  // ==========================================================================
  // Responses
  // ==========================================================================
  // Frames alternate between two banks by parity. A frame end clears its
  // bank for the frame two later, and a shift result fills it two cycles
  // after that frame end. With P = 1 the frame two later is already at the
  // input in the result cycle, so the result is passed straight through.
  reg [CH-1:0] bank0_q;
  reg [CH-1:0] bank1_q;
  wire bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_parity_q <= 1'b0;
      bank0_q        <= {CH{1'b0}};
      bank1_q        <= {CH{1'b0}};
    end else begin
      if (frame_end) begin
        frame_parity_q <= !frame_parity_q;
      end
      if (frame_end && !frame_parity_q) begin
        bank0_q <= {CH{1'b0}};
      end else if (valid_cs && !parity_cs) begin
        bank0_q <= resp_cs;
      end
      if (frame_end && frame_parity_q) begin
        bank1_q <= {CH{1'b0}};
      end else if (valid_cs && parity_cs) begin
        bank1_q <= resp_cs;
      end
    end
  end

  assign bypass   = valid_cs && (parity_cs == frame_parity_q);
  assign resp_ins = bypass ? resp_cs : (frame_parity_q ? bank1_q : bank0_q);

  // ==========================================================================
  // Counters and status
  // ==========================================================================
  reg [SHIFTS_W-1:0] shifts_q;
  reg [FAIL_COUNT_W-1:0] fail_count_q;
  reg [SHIFTS_W-1:0] first_shift_q;
  reg [CH-1:0] first_mask_q;
  reg fail_q;
  reg capture_err_q;
  reg field_err_q;
  reg write_err_q;
  reg cmd_err_q;

  // A CLEAR meets a result only when the shift came first in the stream,
  // so the CLEAR wins.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts_q      <= {SHIFTS_W{1'b0}};
      fail_count_q  <= {FAIL_COUNT_W{1'b0}};
      first_shift_q <= {SHIFTS_W{1'b0}};
      first_mask_q  <= {CH{1'b0}};
      fail_q        <= 1'b0;
    end else if (cmd_clear) begin
      shifts_q      <= {SHIFTS_W{1'b0}};
      fail_count_q  <= {FAIL_COUNT_W{1'b0}};
      first_shift_q <= {SHIFTS_W{1'b0}};
      first_mask_q  <= {CH{1'b0}};
      fail_q        <= 1'b0;
    end else if (valid_cs) begin
      if (shifts_q != SHIFTS_MAX) begin
        shifts_q <= shifts_q + 1'b1;
      end
      if (fail_cs) begin
        fail_q <= 1'b1;
        if (fail_count_q != FAIL_COUNT_MAX) begin
          fail_count_q <= fail_count_q + 1'b1;
        end
        if (!fail_q) begin
          first_shift_q <= shifts_q;
          first_mask_q  <= fail_bits_cs;
        end
      end
    end
  end

  // sticky errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_err_q <= 1'b0;
      field_err_q   <= 1'b0;
      write_err_q   <= 1'b0;
      cmd_err_q     <= 1'b0;
    end else if (cmd_clear) begin
      capture_err_q <= 1'b0;
      field_err_q   <= 1'b0;
      write_err_q   <= 1'b0;
      cmd_err_q     <= 1'b0;
    end else begin
      if (shift_frame_end && seq_block) begin
        capture_err_q <= 1'b1;
      end
      if (shift_frame_end && !field_fits) begin
        field_err_q <= 1'b1;
      end
      if (wr_refused) begin
        write_err_q <= 1'b1;
      end
      if (cmd_refused) begin
        cmd_err_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register reads
  // ==========================================================================
  wire busy;
  wire [STATUS_W-1:0] status;

  assign busy   = seq_active_q && (seq_count_q != {SEQ_W{1'b0}});
  assign status = {busy, cmd_err_q, write_err_q, field_err_q, capture_err_q, fail_q};

  always @* begin
    reg_rdata = {AST_PSN_REG_W{1'b0}};
    case (reg_idx)
      AST_PSN_R_SH_ID:          reg_rdata = ID_VALUE;
      AST_PSN_R_SH_CTRL: begin
        reg_rdata[AST_PSN_SHC_ENABLE]  = enable_q;
        reg_rdata[AST_PSN_SHC_COMPARE] = compare_q;
      end
      AST_PSN_R_SH_OFFSET:      reg_rdata[AST_PSN_OFFSET_W-1:0] = offset_q;
      AST_PSN_R_SH_CAPTURE: begin
        reg_rdata[SETTLE_LSB+:AST_PSN_SETTLE_W] = settle_q;
        reg_rdata[WAIT_LSB+:AST_PSN_WAIT_W]     = wait_q;
      end
      AST_PSN_R_SH_STATUS:      reg_rdata[STATUS_W-1:0] = status;
      AST_PSN_R_SH_SHIFTS:      reg_rdata = shifts_q;
      AST_PSN_R_SH_FAIL_COUNT:  reg_rdata[FAIL_COUNT_W-1:0] = fail_count_q;
      AST_PSN_R_SH_FIRST_SHIFT: reg_rdata = first_shift_q;
      AST_PSN_R_SH_FIRST_MASK:  reg_rdata[CH-1:0] = first_mask_q;
      default:                  reg_rdata = {AST_PSN_REG_W{1'b0}};
    endcase
  end

endmodule
