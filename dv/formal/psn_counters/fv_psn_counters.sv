// ============================================================================
// fv_psn_counters.sv : formal harness, counter steps and saturation
// ============================================================================

module fv_psn_counters (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_wr,
    input wire        reg_bcast,
    input wire        reg_rd,
    input wire [ 4:0] reg_idx,
    input wire [31:0] reg_wdata,
    input wire        frame_end,
    input wire        frame_capture,
    input wire        frame_last_shift,
    input wire        field_fits,
    input wire [ 5:0] field_bits,
    input wire [31:0] scan_out,
    input wire        fail_valid,
    input wire [15:0] fail_addr,
    input wire [71:0] fail_bits,
    input wire [31:0] fuse_rd_data
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"

  // CHAIN3 row for the fuse controller, a two-chain scan host at the
  // product's fail count width and a second one at 3 bits, whose
  // saturation the cover task can reach
  localparam integer CONFIG = 5;
  localparam integer NARROW_W = 3;
  localparam [AST_PSN_DESC_W-1:0] SCAN_DESC = ast_psn_scan_desc(2);
  localparam [AST_PSN_DESC_W-1:0] REPAIR_DESC = ast_psn_repair_desc(16, 1, 4, 1, 1);

  localparam [31:0] SHIFTS_MAX = {32{1'b1}};
  localparam [AST_PSN_FAIL_COUNT_W-1:0] FAILS_MAX = {AST_PSN_FAIL_COUNT_W{1'b1}};
  localparam [NARROW_W-1:0] NARROW_MAX = {NARROW_W{1'b1}};
  localparam [AST_PSN_EVENT_COUNT_W-1:0] EVENTS_MAX = {AST_PSN_EVENT_COUNT_W{1'b1}};
  localparam [AST_PSN_FS_RECORDS_W-1:0] RECORDS_MAX = {AST_PSN_FS_RECORDS_W{1'b1}};

  // ==========================================================================
  // Units
  // ==========================================================================
  wire [31:0] scan_rdata;
  wire [31:0] narrow_rdata;
  wire [31:0] repair_rdata;
  wire [31:0] fuse_rdata;
  wire scan_shift;
  wire narrow_shift;
  wire fuse_load_active;

  wire [AST_PSN_OFFSET_W-1:0] scan_offset;
  wire [AST_PSN_OFFSET_W-1:0] scan_offset_next;
  wire [AST_PSN_OFFSET_W-1:0] narrow_offset;
  wire [AST_PSN_OFFSET_W-1:0] narrow_offset_next;
  wire [1:0] scan_resp;
  wire [1:0] narrow_resp;
  wire [31:0] scan_in;
  wire [31:0] narrow_in;
  wire [1:0] scan_misc;
  wire [1:0] narrow_misc;
  wire [3:0] scan_pins;
  wire [1:0] rep_row_en;
  wire [31:0] rep_row_addr;
  wire [1:0] rep_col_en;
  wire [13:0] rep_col_io;
  wire inj_valid;
  wire [7:0] inj_data;
  wire repair_done;
  wire fuse_rd_en;
  wire [1:0] fuse_rd_addr;
  wire fuse_pgm_en;
  wire [6:0] fuse_pgm_addr;

  ast_psn_scan_host #(
      .DESC(SCAN_DESC)
  ) u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr          (reg_wr),
      .reg_bcast       (reg_bcast),
      .reg_idx         (reg_idx),
      .reg_wdata       (reg_wdata),
      .reg_rdata       (scan_rdata),
      .frame_end       (frame_end),
      .frame_capture   (frame_capture),
      .frame_last_shift(frame_last_shift),
      .field_fits      (field_fits),
      .field_bits      (field_bits),
      .cfg_enable      (scan_misc[0]),
      .cfg_offset      (scan_offset),
      .cfg_compare_next(scan_misc[1]),
      .cfg_offset_next (scan_offset_next),
      .resp_ins        (scan_resp),
      .scan_en         (scan_pins[0]),
      .scan_shift      (scan_shift),
      .capture_en      (scan_pins[1]),
      .scan_in         (scan_in),
      .scan_out        (scan_out)
  );

  ast_psn_scan_host #(
      .DESC        (SCAN_DESC),
      .FAIL_COUNT_W(NARROW_W)
  ) u_narrow (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr          (reg_wr),
      .reg_bcast       (reg_bcast),
      .reg_idx         (reg_idx),
      .reg_wdata       (reg_wdata),
      .reg_rdata       (narrow_rdata),
      .frame_end       (frame_end),
      .frame_capture   (frame_capture),
      .frame_last_shift(frame_last_shift),
      .field_fits      (field_fits),
      .field_bits      (field_bits),
      .cfg_enable      (narrow_misc[0]),
      .cfg_offset      (narrow_offset),
      .cfg_compare_next(narrow_misc[1]),
      .cfg_offset_next (narrow_offset_next),
      .resp_ins        (narrow_resp),
      .scan_en         (scan_pins[2]),
      .scan_shift      (narrow_shift),
      .capture_en      (scan_pins[3]),
      .scan_in         (narrow_in),
      .scan_out        (scan_out)
  );

  ast_psn_repair_host #(
      .NODE_ID(2),
      .DESC   (REPAIR_DESC)
  ) u_repair (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_wr      (reg_wr),
      .reg_bcast   (reg_bcast),
      .reg_rd      (reg_rd),
      .reg_idx     (reg_idx),
      .reg_wdata   (reg_wdata),
      .reg_rdata   (repair_rdata),
      .fail_valid  (fail_valid),
      .fail_addr   (fail_addr),
      .fail_bits   (fail_bits),
      .rep_row_en  (rep_row_en),
      .rep_row_addr(rep_row_addr),
      .rep_col_en  (rep_col_en),
      .rep_col_io  (rep_col_io)
  );

  ast_psn_fuse #(
      .CONFIG(CONFIG)
  ) u_fuse (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_wr       (reg_wr),
      .reg_rd       (reg_rd),
      .reg_idx      (reg_idx),
      .reg_wdata    (reg_wdata),
      .reg_rdata    (fuse_rdata),
      .load_active  (fuse_load_active),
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
  // Reset
  // ==========================================================================
  // The units start in reset. Later resets are free.
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // ==========================================================================
  // Counters and their clears
  // ==========================================================================
  wire [31:0] shifts = u_scan.shifts_q;
  wire [AST_PSN_FAIL_COUNT_W-1:0] fails = u_scan.fail_count_q;
  wire [NARROW_W-1:0] narrow_fails = u_narrow.fail_count_q;
  wire [AST_PSN_EVENT_COUNT_W-1:0] events = u_repair.count_ss;
  wire [AST_PSN_FS_RECORDS_W-1:0] records = u_fuse.records;

  // clears as the register interface and the load pins show them
  wire scan_clear = reg_wr && (reg_idx == AST_PSN_R_SH_CMD) &&
      (reg_wdata == (32'd1 << AST_PSN_SHCMD_CLEAR));
  wire repair_clear = reg_wr && !(reg_bcast && !reg_idx[AST_PSN_IDX_W-1]) &&
      (reg_idx == AST_PSN_R_RH_CMD) && (reg_wdata == (32'd1 << AST_PSN_RHCMD_CLEAR));

  // the first cycle of a load has load_active high after a cycle with it
  // low, or is the first cycle out of reset
  reg out_of_reset;
  reg active_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      active_prev  <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      active_prev  <= fuse_load_active;
    end
  end

  wire load_start = fuse_load_active && !active_prev;

  // Helper invariants of the load state, so that the induction need not
  // look back to the load's start: a finished load is idle, and only idle.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_fuse.loaded == (u_fuse.load_state == u_fuse.LD_IDLE));
      assert (u_fuse.load_state <= u_fuse.LD_FLUSH);
    end
  end

  // ==========================================================================
  // Values of the previous cycle
  // ==========================================================================
  reg [31:0] shifts_prev;
  reg [AST_PSN_FAIL_COUNT_W-1:0] fails_prev;
  reg [NARROW_W-1:0] narrow_prev;
  reg [AST_PSN_EVENT_COUNT_W-1:0] events_prev;
  reg [AST_PSN_FS_RECORDS_W-1:0] records_prev;
  reg scan_clear_prev;
  reg repair_clear_prev;
  reg load_start_prev;

  always @(posedge clk) begin
    shifts_prev       <= shifts;
    fails_prev        <= fails;
    narrow_prev       <= narrow_fails;
    events_prev       <= events;
    records_prev      <= records;
    scan_clear_prev   <= scan_clear;
    repair_clear_prev <= repair_clear;
    load_start_prev   <= load_start;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each counter holds, steps up by one below all-ones, or clears, and only
  // a clear leaves all-ones. The wide sums keep a wrap from passing as a
  // step.
  always @(posedge clk) begin
    if (rst_n && out_of_reset) begin
      if (scan_clear_prev) begin
        assert (shifts == 32'd0);
        assert (fails == '0);
        assert (narrow_fails == '0);
      end else begin
        assert ((shifts == shifts_prev) || ({1'b0, shifts} == {1'b0, shifts_prev} + 33'd1));
        assert ((fails == fails_prev) || ({1'b0, fails} == {1'b0, fails_prev} + 1'b1));
        assert ((narrow_fails == narrow_prev) ||
                ({1'b0, narrow_fails} == {1'b0, narrow_prev} + 1'b1));
        if (shifts_prev == SHIFTS_MAX) assert (shifts == SHIFTS_MAX);
        if (fails_prev == FAILS_MAX) assert (fails == FAILS_MAX);
        if (narrow_prev == NARROW_MAX) assert (narrow_fails == NARROW_MAX);
      end

      if (repair_clear_prev) begin
        assert (events == '0);
      end else begin
        assert ((events == events_prev) || ({1'b0, events} == {1'b0, events_prev} + 1'b1));
        if (events_prev == EVENTS_MAX) assert (events == EVENTS_MAX);
      end

      if (load_start_prev) begin
        assert (records == '0);
      end else begin
        assert ((records == records_prev) || ({1'b0, records} == {1'b0, records_prev} + 1'b1));
        if (records_prev == RECORDS_MAX) assert (records == RECORDS_MAX);
      end
    end
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && out_of_reset) begin
      cover (shifts == 32'd2);
      cover (scan_clear_prev && (shifts_prev != 32'd0));
      cover ((narrow_prev == NARROW_MAX) && u_narrow.fail_cs && !scan_clear);
      cover (events == 2);
      cover (repair_clear_prev && (events_prev != '0));
      cover (records == 1);
      cover (load_start_prev && (records_prev != '0));
    end
  end

endmodule
