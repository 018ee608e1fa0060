// ============================================================================
// ast_lbist_regs.v : logic BIST APB registers and run start
// ============================================================================

module ast_lbist_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pslverr,
    por_sync,
    set_seed,
    set_n,
    set_l,
    set_d,
    set_i,
    set_s,
    set_p,
    set_golden,
    set_mask,
    run_mode,
    run_go,
    abort_req,
    run_end,
    overrun,
    pattern,
    prpg_state,
    misr_state,
    misr_match,
    done,
    pass
);

  `include "ast_lbist_defs.vh"

  // ==========================================================================
  // Parameters
  // ==========================================================================
  parameter integer CH = 64;
  parameter integer E = 4;
  parameter integer K = 8;
  parameter integer LCHAIN = 512;
  parameter integer LMAX = 512;
  parameter [AST_LBIST_RING_W-1:0] RST_SEED = 32'h6A09_E667;
  parameter [AST_LBIST_N_W-1:0] RST_N = 24'd2048;
  parameter [AST_LBIST_L_W-1:0] RST_L = 13'd512;
  parameter [AST_LBIST_D_W-1:0] RST_D = 5'd1;
  parameter [AST_LBIST_I_W-1:0] RST_I = 4'd15;
  parameter [AST_LBIST_S_W-1:0] RST_S = 4'd4;
  parameter [AST_LBIST_P_W-1:0] RST_P = 3'd2;
  parameter [AST_LBIST_MISR_W-1:0] RST_GOLDEN = 32'h0000_0000;
  parameter [AST_LBIST_MAX_CH-1:0] RST_MASK = {AST_LBIST_MAX_CH{1'b0}};

  // ==========================================================================
  // Register layout
  // ==========================================================================
  localparam integer REG_W = 32;
  localparam integer STRB_W = 4;
  localparam integer WORD_LSB = 2;
  localparam integer WORD_W = AST_LBIST_ADDR_W - WORD_LSB;
  localparam integer MASK_WORDS = (CH + REG_W - 1) / REG_W;
  localparam integer MASK_PAD_W = AST_LBIST_MASK_WORDS * REG_W;

  localparam [WORD_W-1:0] WORD_CTRL = AST_LBIST_R_CTRL[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_STATUS = AST_LBIST_R_STATUS[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_SEED = AST_LBIST_R_SEED[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_PATTERNS = AST_LBIST_R_PATTERNS[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_SHIFT = AST_LBIST_R_SHIFT[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_CAPTURE = AST_LBIST_R_CAPTURE[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_GOLDEN = AST_LBIST_R_GOLDEN[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_MISR = AST_LBIST_R_MISR[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_PRPG = AST_LBIST_R_PRPG[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_PATTERN = AST_LBIST_R_PATTERN[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_CONFIG = AST_LBIST_R_CONFIG[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_CHAINS = AST_LBIST_R_CHAINS[AST_LBIST_ADDR_W-1:WORD_LSB];
  localparam [WORD_W-1:0] WORD_MASK0 = AST_LBIST_R_MASK0[AST_LBIST_ADDR_W-1:WORD_LSB];

  // CONFIG and CHAINS read values, whose fields the row limits keep in range
  localparam [REG_W-1:0] CONFIG_WORD = (CH << AST_LBIST_CFG_CH_LSB) | (E << AST_LBIST_CFG_E_LSB) |
      (K << AST_LBIST_CFG_K_LSB) | (LMAX << AST_LBIST_CFG_LMAX_LSB);
  localparam [REG_W-1:0] CHAINS_WORD = (LCHAIN << AST_LBIST_CHAINS_LCHAIN_LSB) |
      (MASK_WORDS << AST_LBIST_CHAINS_WORDS_LSB);

  // settings check limits
  localparam [AST_LBIST_L_W-1:0] L_LOW = LCHAIN[AST_LBIST_L_W-1:0];
  localparam [AST_LBIST_L_W-1:0] L_HIGH = LMAX[AST_LBIST_L_W-1:0];
  localparam [AST_LBIST_D_W-1:0] D_HIGH = AST_LBIST_D_MAX[AST_LBIST_D_W-1:0];
  localparam [AST_LBIST_P_W-1:0] P_HIGH = AST_LBIST_P_MAX[AST_LBIST_P_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AST_LBIST_ADDR_W-1:0] paddr;
  input wire [REG_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [REG_W-1:0] prdata;
  output wire pslverr;

  // power-on request
  input wire por_sync;

  // settings
  output wire [AST_LBIST_RING_W-1:0] set_seed;
  output wire [AST_LBIST_N_W-1:0] set_n;
  output wire [AST_LBIST_L_W-1:0] set_l;
  output wire [AST_LBIST_D_W-1:0] set_d;
  output wire [AST_LBIST_I_W-1:0] set_i;
  output wire [AST_LBIST_S_W-1:0] set_s;
  output wire [AST_LBIST_P_W-1:0] set_p;
  output wire [AST_LBIST_MISR_W-1:0] set_golden;
  output wire [CH-1:0] set_mask;

  // run control
  output wire run_mode;
  output wire run_go;
  output wire abort_req;
  input wire run_end;
  input wire overrun;

  // read-back
  input wire [AST_LBIST_LOAD_W-1:0] pattern;
  input wire [AST_LBIST_RING_W-1:0] prpg_state;
  input wire [AST_LBIST_MISR_W-1:0] misr_state;
  input wire misr_match;

  // result pins
  output wire done;
  output wire pass;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire access = psel & penable;
  wire write = access & pwrite;
  wire read = access & ~pwrite;
  wire [WORD_W-1:0] word = paddr[AST_LBIST_ADDR_W-1:WORD_LSB];
  wire aligned = (paddr[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  wire full_strobe = (pstrb == {STRB_W{1'b1}});

  wire sel_ctrl = aligned & (word == WORD_CTRL);
  wire sel_status = aligned & (word == WORD_STATUS);
  wire sel_seed = aligned & (word == WORD_SEED);
  wire sel_patterns = aligned & (word == WORD_PATTERNS);
  wire sel_shift = aligned & (word == WORD_SHIFT);
  wire sel_capture = aligned & (word == WORD_CAPTURE);
  wire sel_golden = aligned & (word == WORD_GOLDEN);
  wire sel_misr = aligned & (word == WORD_MISR);
  wire sel_prpg = aligned & (word == WORD_PRPG);
  wire sel_pattern = aligned & (word == WORD_PATTERN);
  wire sel_config = aligned & (word == WORD_CONFIG);
  wire sel_chains = aligned & (word == WORD_CHAINS);

  // mask words past ceil(CH / 32) are not in the map
  wire [AST_LBIST_MASK_WORDS-1:0] sel_mask;

  genvar index;

  generate
    for (index = 0; index < AST_LBIST_MASK_WORDS; index = index + 1) begin : g_sel_mask
      if (index < MASK_WORDS) begin : g_used
        localparam [WORD_W-1:0] WORD_THIS = WORD_MASK0 + index[WORD_W-1:0];
        assign sel_mask[index] = aligned & (word == WORD_THIS);
      end else begin : g_unused
        assign sel_mask[index] = 1'b0;
      end
    end
  endgenerate

  wire sel_setting = sel_seed | sel_patterns | sel_shift | sel_capture | sel_golden | (|sel_mask);
  wire sel_writable = sel_ctrl | sel_setting;
  wire sel_readonly = sel_status | sel_misr | sel_prpg | sel_pattern | sel_config | sel_chains;
  wire sel_mapped = sel_writable | sel_readonly;

  // ==========================================================================
  // Write checks
  // ==========================================================================
  reg busy_q;
  reg por_q;

  // power-on rise
  wire por_rise = por_sync & ~por_q;
  wire por_accept = por_rise & ~busy_q;
  wire por_ignored = por_rise & busy_q;

  // The first matching case decides, so a write refused for its address or
  // strobes sets neither WRITE_LOCKED nor COLLISION. A locked write needs
  // BUSY and a collision needs BUSY clear, so those two never meet.
  wire write_bad_addr = write & ~sel_writable;
  wire write_bad_strobe = write & sel_writable & ~full_strobe;
  wire write_clean = write & sel_writable & full_strobe;
  wire write_locked = write_clean & sel_setting & busy_q;
  wire write_collision = write_clean & por_accept;
  wire ctrl_write = write_clean & sel_ctrl & ~por_accept;
  wire setting_ok = write & full_strobe & ~busy_q & ~por_accept;
  wire read_bad_addr = read & ~sel_mapped;

  // CTRL commands
  wire cmd_start = ctrl_write & pwdata[AST_LBIST_CTRL_START];
  wire cmd_mode = pwdata[AST_LBIST_CTRL_MODE];
  wire cmd_abort = ctrl_write & pwdata[AST_LBIST_CTRL_ABORT];
  wire cmd_clear = ctrl_write & pwdata[AST_LBIST_CTRL_CLEAR];
  wire start_idle = cmd_start & ~busy_q;
  wire start_busy = cmd_start & busy_q;

  wire run_start = start_idle | por_accept;

  // ==========================================================================
  // Settings
  // ==========================================================================
  reg [AST_LBIST_RING_W-1:0] seed_q;
  reg [AST_LBIST_N_W-1:0] n_q;
  reg [AST_LBIST_L_W-1:0] l_q;
  reg [AST_LBIST_D_W-1:0] d_q;
  reg [AST_LBIST_I_W-1:0] i_q;
  reg [AST_LBIST_S_W-1:0] s_q;
  reg [AST_LBIST_P_W-1:0] p_q;
  reg [AST_LBIST_MISR_W-1:0] golden_q;

  // Each register has its own write strobe, so that no single enable fans
  // out to every setting flop on the path from the APB address.
  wire write_seed = setting_ok & sel_seed;
  wire write_patterns = setting_ok & sel_patterns;
  wire write_shift = setting_ok & sel_shift;
  wire write_capture = setting_ok & sel_capture;
  wire write_golden = setting_ok & sel_golden;
  wire [AST_LBIST_MASK_WORDS-1:0] write_mask = {AST_LBIST_MASK_WORDS{setting_ok}} & sel_mask;

  // A power-on start loads the row's values, so reads show what runs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_q <= RST_SEED;
    else if (por_accept) seed_q <= RST_SEED;
    else if (write_seed) seed_q <= pwdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) n_q <= RST_N;
    else if (por_accept) n_q <= RST_N;
    else if (write_patterns) n_q <= pwdata[0+:AST_LBIST_N_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_q <= RST_L;
      d_q <= RST_D;
      i_q <= RST_I;
    end else if (por_accept) begin
      l_q <= RST_L;
      d_q <= RST_D;
      i_q <= RST_I;
    end else if (write_shift) begin
      l_q <= pwdata[AST_LBIST_SHIFT_L_LSB+:AST_LBIST_L_W];
      d_q <= pwdata[AST_LBIST_SHIFT_D_LSB+:AST_LBIST_D_W];
      i_q <= pwdata[AST_LBIST_SHIFT_I_LSB+:AST_LBIST_I_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_q <= RST_S;
      p_q <= RST_P;
    end else if (por_accept) begin
      s_q <= RST_S;
      p_q <= RST_P;
    end else if (write_capture) begin
      s_q <= pwdata[AST_LBIST_CAPTURE_S_LSB+:AST_LBIST_S_W];
      p_q <= pwdata[AST_LBIST_CAPTURE_P_LSB+:AST_LBIST_P_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) golden_q <= RST_GOLDEN;
    else if (por_accept) golden_q <= RST_GOLDEN;
    else if (write_golden) golden_q <= pwdata;
  end

  // chain mask, only bits below CH are stored
  reg [CH-1:0] mask_q;

  genvar chain;

  generate
    for (chain = 0; chain < CH; chain = chain + 1) begin : g_mask
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) mask_q[chain] <= RST_MASK[chain];
        else if (por_accept) mask_q[chain] <= RST_MASK[chain];
        else if (write_mask[chain/REG_W]) mask_q[chain] <= pwdata[chain%REG_W];
      end
    end
  endgenerate

  // ==========================================================================
  // Settings check
  // ==========================================================================
  reg mode_q;

  // Checked in cycle a + 1, on the settings held since a.
  reg [AST_LBIST_CAUSE_W-1:0] check_cause;

  always @* begin
    if (n_q == {AST_LBIST_N_W{1'b0}}) check_cause = AST_LBIST_CAUSE_N_ZERO;
    else if (l_q < L_LOW) check_cause = AST_LBIST_CAUSE_L_SHORT;
    else if (l_q > L_HIGH) check_cause = AST_LBIST_CAUSE_L_LONG;
    else if ((d_q == {AST_LBIST_D_W{1'b0}}) || (d_q > D_HIGH))
      check_cause = AST_LBIST_CAUSE_D_RANGE;
    else if (s_q == {AST_LBIST_S_W{1'b0}}) check_cause = AST_LBIST_CAUSE_S_ZERO;
    else if ((p_q == {AST_LBIST_P_W{1'b0}}) || (p_q > P_HIGH))
      check_cause = AST_LBIST_CAUSE_P_RANGE;
    else if ((seed_q == {AST_LBIST_RING_W{1'b0}}) && (mode_q == AST_LBIST_MODE_SELFTEST[0]))
      check_cause = AST_LBIST_CAUSE_SEED_ZERO;
    else check_cause = AST_LBIST_CAUSE_NONE;
  end

  wire check_refuse = (check_cause != AST_LBIST_CAUSE_NONE);

  reg start_q;
  reg go_q;
  reg refuse_q;
  reg [AST_LBIST_CAUSE_W-1:0] refuse_cause_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q        <= 1'b0;
      go_q           <= 1'b0;
      refuse_q       <= 1'b0;
      refuse_cause_q <= AST_LBIST_CAUSE_NONE;
    end else begin
      start_q  <= run_start;
      go_q     <= start_q & ~check_refuse;
      refuse_q <= start_q & check_refuse;
      if (start_q) refuse_cause_q <= check_cause;
    end
  end

  // ==========================================================================
  // Abort
  // ==========================================================================
  reg  abort_q;

  // A refused run ends at a + 2, so that edge is its done edge.
  wire done_edge = run_end | refuse_q;
  wire abort_accept = cmd_abort & busy_q & ~done_edge;

  // Control never sees an ABORT of a run that the check refuses.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= abort_accept & ~(start_q & check_refuse);
  end

  // ==========================================================================
  // Run status
  // ==========================================================================
  reg done_q;
  reg pass_q;
  reg fail_q;
  reg aborted_q;
  reg refused_q;
  reg por_run_q;
  reg [AST_LBIST_CAUSE_W-1:0] cause_q;

  wire self_test_result = run_end & (mode_q == AST_LBIST_MODE_SELFTEST[0]) & ~aborted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      pass_q    <= 1'b0;
      fail_q    <= 1'b0;
      aborted_q <= 1'b0;
      refused_q <= 1'b0;
      mode_q    <= AST_LBIST_MODE_SELFTEST[0];
      por_run_q <= 1'b0;
      cause_q   <= AST_LBIST_CAUSE_NONE;
    end else if (run_start) begin
      busy_q    <= 1'b1;
      done_q    <= 1'b0;
      pass_q    <= 1'b0;
      fail_q    <= 1'b0;
      aborted_q <= 1'b0;
      refused_q <= 1'b0;
      mode_q    <= por_accept ? AST_LBIST_MODE_SELFTEST[0] : cmd_mode;
      por_run_q <= por_accept;
      cause_q   <= AST_LBIST_CAUSE_NONE;
    end else begin
      if (done_edge) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (self_test_result) begin
        pass_q <= misr_match;
        fail_q <= ~misr_match;
      end
      if (abort_accept) aborted_q <= 1'b1;
      if (refuse_q) begin
        refused_q <= 1'b1;
        cause_q   <= refuse_cause_q;
      end
    end
  end

  // ==========================================================================
  // Sticky flags
  // ==========================================================================
  reg start_ignored_q;
  reg write_locked_q;
  reg collision_q;
  reg overrun_q;

  // A flag raised at the edge of a CLEAR stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ignored_q <= 1'b0;
      write_locked_q  <= 1'b0;
      collision_q     <= 1'b0;
      overrun_q       <= 1'b0;
    end else begin
      start_ignored_q <= (start_ignored_q & ~cmd_clear) | start_busy | por_ignored;
      write_locked_q  <= (write_locked_q & ~cmd_clear) | write_locked;
      collision_q     <= (collision_q & ~cmd_clear) | write_collision;
      overrun_q       <= (overrun_q & ~cmd_clear) | overrun;
    end
  end

  // ==========================================================================
  // Power-on edge register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) por_q <= 1'b0;
    else por_q <= por_sync;
  end

  // ==========================================================================
  // Read words
  // ==========================================================================
  reg [REG_W-1:0] status_word;

  always @* begin
    status_word = {REG_W{1'b0}};
    status_word[AST_LBIST_ST_BUSY] = busy_q;
    status_word[AST_LBIST_ST_DONE] = done_q;
    status_word[AST_LBIST_ST_PASS] = pass_q;
    status_word[AST_LBIST_ST_FAIL] = fail_q;
    status_word[AST_LBIST_ST_ABORTED] = aborted_q;
    status_word[AST_LBIST_ST_REFUSED] = refused_q;
    status_word[AST_LBIST_ST_MODE] = mode_q;
    status_word[AST_LBIST_ST_POR_RUN] = por_run_q;
    status_word[AST_LBIST_ST_CAUSE_LSB+:AST_LBIST_CAUSE_W] = cause_q;
    status_word[AST_LBIST_ST_START_IGNORED] = start_ignored_q;
    status_word[AST_LBIST_ST_WRITE_LOCKED] = write_locked_q;
    status_word[AST_LBIST_ST_COLLISION] = collision_q;
    status_word[AST_LBIST_ST_OVERRUN] = overrun_q;
  end


  reg [REG_W-1:0] shift_word;
  reg [REG_W-1:0] capture_word;

  always @* begin
    shift_word = {REG_W{1'b0}};
    shift_word[AST_LBIST_SHIFT_L_LSB+:AST_LBIST_L_W] = l_q;
    shift_word[AST_LBIST_SHIFT_D_LSB+:AST_LBIST_D_W] = d_q;
    shift_word[AST_LBIST_SHIFT_I_LSB+:AST_LBIST_I_W] = i_q;
    capture_word = {REG_W{1'b0}};
    capture_word[AST_LBIST_CAPTURE_S_LSB+:AST_LBIST_S_W] = s_q;
    capture_word[AST_LBIST_CAPTURE_P_LSB+:AST_LBIST_P_W] = p_q;
  end

  // chain mask padded to the largest row
  wire [MASK_PAD_W-1:0] mask_pad;

  generate
    if (CH < MASK_PAD_W) begin : g_mask_pad
      assign mask_pad = {{(MASK_PAD_W - CH) {1'b0}}, mask_q};
    end else begin : g_mask_full
      assign mask_pad = mask_q;
    end
  endgenerate

  // ==========================================================================
  // Read mux
  // ==========================================================================
  // Every select is one-hot or clear, so the mux is an AND-OR tree.
  reg [REG_W-1:0] read_data;

  integer read_word;

  always @* begin
    read_data = ({REG_W{sel_status}} & status_word) |
        ({REG_W{sel_seed}} & seed_q) |
        ({REG_W{sel_patterns}} & {{(REG_W - AST_LBIST_N_W) {1'b0}}, n_q}) |
        ({REG_W{sel_shift}} & shift_word) |
        ({REG_W{sel_capture}} & capture_word) |
        ({REG_W{sel_golden}} & golden_q) |
        ({REG_W{sel_misr}} & misr_state) |
        ({REG_W{sel_prpg}} & prpg_state) |
        ({REG_W{sel_pattern}} & {{(REG_W - AST_LBIST_LOAD_W) {1'b0}}, pattern}) |
        ({REG_W{sel_config}} & CONFIG_WORD) |
        ({REG_W{sel_chains}} & CHAINS_WORD);
    for (read_word = 0; read_word < AST_LBIST_MASK_WORDS; read_word = read_word + 1) begin
      read_data = read_data | ({REG_W{sel_mask[read_word]}} & mask_pad[read_word*REG_W+:REG_W]);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // pready is the synchronized reset, so the bus outputs stay low while the
  // block is in reset and no access completes.
  wire bus_ready = rst_n;

  assign prdata = {REG_W{read & bus_ready}} & read_data;
  assign pslverr = bus_ready & (write_bad_addr | write_bad_strobe | write_locked |
      write_collision | start_busy | read_bad_addr);

  assign set_seed = seed_q;
  assign set_n = n_q;
  assign set_l = l_q;
  assign set_d = d_q;
  assign set_i = i_q;
  assign set_s = s_q;
  assign set_p = p_q;
  assign set_golden = golden_q;
  assign set_mask = mask_q;

  assign run_mode = mode_q;
  assign run_go = go_q;
  assign abort_req = abort_q;

  assign done = done_q;
  assign pass = pass_q;

endmodule
