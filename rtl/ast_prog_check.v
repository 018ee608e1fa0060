// ============================================================================
// ast_prog_check.v : two-stage program and configuration check
// ============================================================================

module ast_prog_check #(
    parameter integer NUM_PORTS  = 1,
    parameter         PORT_WORDS = {8{17'd16}},
    parameter         PORT_CMUX  = {8{6'd1}},
    parameter         PORT_GROUP = {8{3'd0}}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [511:0] order,
    input  wire [  2:0] loop0_first,
    input  wire [  3:0] loop0_count,
    input  wire [  4:0] loop1_first,
    input  wire [  4:0] loop1_count,
    input  wire [ 31:0] pause0,
    input  wire [ 31:0] pause1,
    input  wire [  7:0] port_en,
    input  wire [  2:0] tr_port,
    input  wire [  2:0] tr_size,
    input  wire [ 15:0] tr_base,
    output reg  [  3:0] err_base,
    output reg  [  3:0] err_base_tr,
    output reg          rerun_ok,
    output reg          transp_ok,
    output reg          tr_size_ok
);

  `include "ast_defs.vh"
  `include "ast_cfg_fn.vh"

  localparam integer ABITS_W = 5;
  localparam integer VAR_W = 6;
  localparam integer LIMITS = AST_MAX_GROUPS + 1;
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;
  localparam [AST_ENT_ELEM_W-1:0] ELEM_IDX_LIMIT = AST_ROM_USED[AST_ENT_ELEM_W-1:0];
  localparam [VAR_W-1:0] BG_LAST = 6'd4;
  localparam [VAR_W-1:0] ORDER_LAST = 6'd5;
  localparam [VAR_W-1:0] GRAY_CODE = {3'd0, AST_ORD_GRAY};
  localparam [VAR_W-1:0] POW2_CODE = {3'd0, AST_ORD_POW2};
  localparam [AST_ORDER_DEPTH-1:0] ENTRIES_ALL = {AST_ORDER_DEPTH{1'b1}};
  localparam [2:0] TR_SIZE_MAX = 3'd4;
  localparam integer TR_SIZE_MIN = 16;
  localparam integer TR_SIZE_MIN_LOG2 = 4;

  // --------------------------------------------------------------------------
  // Group constants
  // --------------------------------------------------------------------------
  // Limit LIMITS-1 stands for "no group enabled", an address width of 0.
  wire [AST_MAX_GROUPS*AST_MAX_PORTS-1:0] group_ports;
  wire [              LIMITS*ABITS_W-1:0] group_abits;
  wire [              AST_MAX_GROUPS-1:0] group_rows_pow2;

  genvar gi;
  generate
    for (gi = 0; gi < AST_MAX_GROUPS; gi = gi + 1) begin : g_group
      localparam integer WORDS = ast_group_words(PORT_WORDS, PORT_GROUP, NUM_PORTS, gi);
      localparam integer CMUX = ast_group_cmux(PORT_CMUX, PORT_GROUP, NUM_PORTS, gi);
      localparam integer ROWS = (CMUX > 0) ? WORDS / CMUX : WORDS;
      localparam integer ABITS = ast_clog2(WORDS);
      localparam integer ROWS_POW2 = ((ROWS > 0) && ((1 << ast_clog2(ROWS)) == ROWS)) ? 1 : 0;
      assign group_ports[gi*AST_MAX_PORTS+:AST_MAX_PORTS] = ast_group_ports(
          PORT_GROUP, NUM_PORTS, gi
      );
      assign group_abits[gi*ABITS_W+:ABITS_W] = ABITS[ABITS_W-1:0];
      assign group_rows_pow2[gi] = (ROWS_POW2 != 0);
    end
  endgenerate

  assign group_abits[AST_MAX_GROUPS*ABITS_W+:ABITS_W] = {ABITS_W{1'b0}};

  // ==========================================================================
  // Stage 1: per-entry rules
  // ==========================================================================
  // Stage 1 finds the program extent and checks every entry against its own
  // fields and its neighbours, without regard to the extent. Stage 2 applies
  // the extent, because the END search is a long chain that must not meet
  // the per-entry logic in one cycle.
  wire [AST_ORDER_DEPTH*AST_ROM_W-1:0] rom_element;

  genvar ei;
  generate
    for (ei = 0; ei < AST_ORDER_DEPTH; ei = ei + 1) begin : g_rom
      ast_element_rom u_rom (
          .index  (order[ei*AST_ENTRY_BITS+AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W]),
          .element(rom_element[ei*AST_ROM_W+:AST_ROM_W])
      );
    end
  endgenerate

  reg     [AST_ORDER_DEPTH-1:0] kind_end;
  reg     [AST_ORDER_DEPTH-1:0] kind_element;
  reg     [AST_ORDER_DEPTH-1:0] kind_loop;
  reg     [AST_ORDER_DEPTH-1:0] kind_pause;

  reg     [ AST_ENTRY_BITS-1:0] entry;
  reg     [ AST_ENTRY_BITS-1:0] other;
  reg     [  AST_ENT_TGT_W-1:0] target;
  reg     [  AST_ENT_TGT_W-1:0] other_target;
  reg     [                2:0] ord;
  reg     [                2:0] prev_ord;
  reg     [                2:0] bg;
  reg                           body_has_element;
  reg     [          VAR_W-1:0] count1;
  reg     [          VAR_W-1:0] var_high;

  reg     [      AST_ROM_W-1:0] elem;
  reg     [    AST_OPCNT_W-1:0] op_count;
  reg     [       AST_OP_W-1:0] op0;
  reg     [       AST_OP_W-1:0] op1;
  reg                           prev_pa;

  // stage 1 results
  reg     [AST_ORDER_DEPTH-1:0] active_next;
  reg     [AST_ORDER_DEPTH-1:0] entry_bad_next;
  reg     [AST_ORDER_DEPTH-1:0] loop_bad_next;
  reg     [AST_ORDER_DEPTH-1:0] pause_bad_next;
  reg     [AST_ORDER_DEPTH-1:0] bg_var_next;
  reg     [AST_ORDER_DEPTH-1:0] ord_var_next;
  reg     [AST_ORDER_DEPTH-1:0] pow2_next;
  reg     [AST_ORDER_DEPTH-1:0] gray_next;
  reg     [AST_ORDER_DEPTH-1:0] form_bad_next;
  reg     [AST_ORDER_DEPTH-1:0] last_pa_next;
  reg                           ports_err_next;
  reg                           count_err_next;
  reg     [   LIMITS*VAR_W-1:0] var_high_next;
  reg                           rerun_ok_next;
  reg                           tr_size_ok_next;
  reg     [    AST_WORDS_W-1:0] slice_end;

  integer                       n;
  integer                       m;
  integer                       g;
  integer                       j;

  always @* begin
    // defaults
    entry            = {AST_ENTRY_BITS{1'b0}};
    other            = {AST_ENTRY_BITS{1'b0}};
    target           = {AST_ENT_TGT_W{1'b0}};
    other_target     = {AST_ENT_TGT_W{1'b0}};
    ord              = 3'd0;
    bg               = 3'd0;
    body_has_element = 1'b0;
    count1           = {VAR_W{1'b0}};
    var_high         = {VAR_W{1'b0}};
    op0              = {AST_OP_W{1'b0}};
    op1              = {AST_OP_W{1'b0}};

    // entry kinds and program extent
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      kind_end[n] = (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_END);
      kind_element[n] = (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_ELEMENT);
      kind_loop[n] = (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_LOOP);
      kind_pause[n] = (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_PAUSE);
    end
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      active_next[n] = ~|(kind_end & (ENTRIES_ALL >> (AST_ORDER_DEPTH - 1 - n)));
    end

    // PORTS
    ports_err_next = ~|(port_en & EXIST_PORTS);

    // ENTRY
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg = entry[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      entry_bad_next[n] = kind_element[n] &&
          (entry[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W] >= ELEM_IDX_LIMIT ||
           ord == 3'd6 || bg == 3'd5 || bg == 3'd6);
    end

    // LOOP structure. An active loop has only active entries below it, so
    // the body and every earlier loop are checked by kind alone, and a pair
    // of loops is charged to the later one.
    count_err_next = (loop0_count == 4'd0) || (loop1_count > 5'd16);
    loop_bad_next  = {AST_ORDER_DEPTH{1'b0}};
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry  = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      target = entry[AST_ENT_TGT_LSB+:AST_ENT_TGT_W];
      if (kind_loop[n]) begin
        if ({28'd0, target} >= n) loop_bad_next[n] = 1'b1;
        body_has_element = 1'b0;
        for (m = 0; m < AST_ORDER_DEPTH; m = m + 1) begin
          if (m >= target && m < n && kind_element[m]) body_has_element = 1'b1;
        end
        if (!body_has_element) loop_bad_next[n] = 1'b1;

        // pairs with an earlier loop
        for (m = 0; m < n; m = m + 1) begin
          other        = order[m*AST_ENTRY_BITS+:AST_ENTRY_BITS];
          other_target = other[AST_ENT_TGT_LSB+:AST_ENT_TGT_W];
          if (kind_loop[m]) begin
            if (target > other_target && {28'd0, target} < m) loop_bad_next[n] = 1'b1;
            if (other[AST_ENT_LVL_BIT] == entry[AST_ENT_LVL_BIT] && {28'd0, target} <= m)
              loop_bad_next[n] = 1'b1;
          end
        end
      end
    end

    // PAUSE
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      pause_bad_next[n] = 1'b0;
      if (kind_pause[n]) begin
        if (entry[AST_ENT_PSEL_BIT] ? (pause1 == 32'd0) : (pause0 == 32'd0))
          pause_bad_next[n] = 1'b1;
        if (n == AST_ORDER_DEPTH - 1) pause_bad_next[n] = 1'b1;
        else if (!kind_element[n+1]) pause_bad_next[n] = 1'b1;
      end
    end

    // Uses of the loop variables and of the group-dependent orders. The
    // loop bodies and the limits are applied in stage 2.
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg    = entry[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      bg_var_next[n] = kind_element[n] && (bg == AST_BG_LOOPVAR);
      ord_var_next[n] = kind_element[n] && (ord == AST_ORD_LOOPVAR);
      pow2_next[n] = kind_element[n] && (ord == AST_ORD_POW2);
      gray_next[n] = kind_element[n] && (ord == AST_ORD_GRAY || ord == AST_ORD_CA);
    end

    // highest order variable for each group's address width
    for (g = 0; g < LIMITS; g = g + 1) begin
      count1 = (loop1_count == 5'd0) ? {1'b0, group_abits[g*ABITS_W+:ABITS_W]} :
          {1'b0, loop1_count};
      var_high = (count1 != 0) ? {1'b0, loop1_first} + count1 - 1'b1 : {1'b0, loop1_first};
      var_high_next[g*VAR_W+:VAR_W] = var_high;
    end

    // rerun needs a write-only, class ALL first element
    elem          = rom_element[0+:AST_ROM_W];
    op_count      = elem[0+:AST_OPCNT_W];
    rerun_ok_next = kind_element[0] && (op_count != 0);
    for (j = 0; j < AST_MAX_OPS; j = j + 1) begin
      if (j < op_count) begin
        op0 = elem[AST_OPCNT_W+j*AST_OP_W+:AST_OP_W];
        if (op0[AST_OP_RD_BIT] || op0[AST_OP_CLS_LSB+:2] != AST_CLS_ALL) rerun_ok_next = 1'b0;
      end
    end

    // Transparent form. In a program of this form the content polarity before
    // an element is the polarity of the last op of the element before it, so
    // every entry is checked against its neighbour instead of a running state.
    prev_ord = 3'd0;
    prev_pa  = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      elem = rom_element[n*AST_ROM_W+:AST_ROM_W];
      op_count = elem[0+:AST_OPCNT_W];
      op0 = elem[AST_OPCNT_W+:AST_OP_W];
      op1 = elem[AST_OPCNT_W+AST_OP_W+:AST_OP_W];
      last_pa_next[n] = (op_count == 3'd2) ? op1[AST_OP_PA_BIT] : op0[AST_OP_PA_BIT];
      form_bad_next[n] = !kind_element[n] || ord == AST_ORD_LOOPVAR ||
          entry[AST_ENT_INV_BIT] || ord == AST_ORD_ROWFAST || ord == AST_ORD_POW2 ||
          ord == 3'd6 || (n > 0 && ord != prev_ord) || (op_count != 3'd1 && op_count != 3'd2) ||
          !op0[AST_OP_RD_BIT] || op0[AST_OP_CLS_LSB+:2] != AST_CLS_ALL ||
          op0[AST_OP_PA_BIT] != prev_pa ||
          (op_count == 3'd2 && (op1[AST_OP_RD_BIT] || op1[AST_OP_CLS_LSB+:2] != AST_CLS_ALL));
      prev_ord = ord;
      prev_pa = last_pa_next[n];
    end

    // The slice of 16 << code words from the base must end within the
    // selected port. The base comes with the bits below the slice size
    // already cleared.
    slice_end       = {1'b0, tr_base} + (TR_SIZE_MIN[AST_WORDS_W-1:0] << tr_size);
    tr_size_ok_next = 1'b0;
    for (g = 0; g < AST_MAX_PORTS; g = g + 1) begin
      if (g < NUM_PORTS && tr_port == g[2:0] && tr_size <= TR_SIZE_MAX &&
          slice_end <= PORT_WORDS[g*AST_WORDS_W+:AST_WORDS_W])
        tr_size_ok_next = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------
  // The reset values are the stage 1 results of the power-on configuration.
  // March C- fills entries 0 to 5 with elements of plain orders and
  // backgrounds. Only entries 1 to 5 are in transparent form (entry 0 starts
  // with a write and the END entries are no elements), and the elements
  // r0 w1 of entries 1 and 3 end with a 1. LOOP1 holds FIRST 0 and COUNT 1, so
  // every order variable limit is 0.
  localparam POR_TR_SIZE_OK = (NUM_PORTS > 0) &&
      (PORT_WORDS[AST_WORDS_W-1:0] >= (1 << TR_SIZE_MIN_LOG2));
  localparam [AST_ORDER_DEPTH-1:0] POR_ACTIVE = 16'h003F;
  localparam [AST_ORDER_DEPTH-1:0] POR_FORM_BAD = 16'hFFC1;
  localparam [AST_ORDER_DEPTH-1:0] POR_LAST_PA = 16'h000A;

  reg [AST_ORDER_DEPTH-1:0] active_q;
  reg [AST_ORDER_DEPTH-1:0] entry_bad_q;
  reg [AST_ORDER_DEPTH-1:0] loop_bad_q;
  reg [AST_ORDER_DEPTH-1:0] pause_bad_q;
  reg [AST_ORDER_DEPTH-1:0] bg_var_q;
  reg [AST_ORDER_DEPTH-1:0] ord_var_q;
  reg [AST_ORDER_DEPTH-1:0] pow2_q;
  reg [AST_ORDER_DEPTH-1:0] gray_q;
  reg [AST_ORDER_DEPTH-1:0] form_bad_q;
  reg [AST_ORDER_DEPTH-1:0] last_pa_q;
  reg                       ports_err_q;
  reg                       count_err_q;
  reg [   LIMITS*VAR_W-1:0] var_high_q;
  reg                       rerun_ok_q;
  reg                       tr_size_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= POR_ACTIVE;
      entry_bad_q  <= {AST_ORDER_DEPTH{1'b0}};
      loop_bad_q   <= {AST_ORDER_DEPTH{1'b0}};
      pause_bad_q  <= {AST_ORDER_DEPTH{1'b0}};
      bg_var_q     <= {AST_ORDER_DEPTH{1'b0}};
      ord_var_q    <= {AST_ORDER_DEPTH{1'b0}};
      pow2_q       <= {AST_ORDER_DEPTH{1'b0}};
      gray_q       <= {AST_ORDER_DEPTH{1'b0}};
      form_bad_q   <= POR_FORM_BAD;
      last_pa_q    <= POR_LAST_PA;
      ports_err_q  <= 1'b0;
      count_err_q  <= 1'b0;
      var_high_q   <= {(LIMITS * VAR_W) {1'b0}};
      rerun_ok_q   <= 1'b1;
      tr_size_ok_q <= POR_TR_SIZE_OK;
    end else begin
      active_q     <= active_next;
      entry_bad_q  <= entry_bad_next;
      loop_bad_q   <= loop_bad_next;
      pause_bad_q  <= pause_bad_next;
      bg_var_q     <= bg_var_next;
      ord_var_q    <= ord_var_next;
      pow2_q       <= pow2_next;
      gray_q       <= gray_next;
      form_bad_q   <= form_bad_next;
      last_pa_q    <= last_pa_next;
      ports_err_q  <= ports_err_next;
      count_err_q  <= count_err_next;
      var_high_q   <= var_high_next;
      rerun_ok_q   <= rerun_ok_next;
      tr_size_ok_q <= tr_size_ok_next;
    end
  end

  // ==========================================================================
  // Stage 2: extent, loop bodies, group limits and priority
  // ==========================================================================
  // Stage 2 reads the order file, PORT_EN and the loop registers directly.
  // They equal the values stage 1 saw whenever the check is complete,
  // because the check is complete only two edges after the last
  // configuration write.

  // An order loop variable from FIRST to high that can reach Gray or
  // automaton on rows that are no power of two, or 2^i with i at A or more.
  function var_loop_bad;
    input [VAR_W-1:0] low;
    input [VAR_W-1:0] high;
    input rows_pow2;
    input [ABITS_W-1:0] abits;
    begin
      var_loop_bad = (low <= ORDER_LAST && high >= GRAY_CODE && !rows_pow2) ||
          (low <= POW2_CODE && high >= POW2_CODE && POW2_CODE >= {1'b0, abits});
    end
  endfunction

  reg     [AST_ORDER_DEPTH-1:0] last_active;
  reg     [AST_ORDER_DEPTH-1:0] in_loop0;
  reg     [AST_ORDER_DEPTH-1:0] in_loop1;
  reg     [ AST_MAX_GROUPS-1:0] group_en;
  reg     [ AST_MAX_GROUPS-1:0] widest;
  reg                           outranked;
  reg     [        ABITS_W-1:0] width;
  reg     [          VAR_W-1:0] var_low;
  reg     [          VAR_W-1:0] group_high;
  reg     [          VAR_W-1:0] bg_high;
  reg                           bg_over_in;
  reg                           bg_over_out;
  reg                           ord_over_in;
  reg                           ord_over_out;
  reg                           var_bad_in;
  reg                           var_bad_out;
  reg                           pow2_bad_in;
  reg                           pow2_bad_out;
  reg                           gray_bad;
  reg                           err_entry;
  reg                           err_loop;
  reg                           err_pause;
  reg                           err_order;
  reg                           form_ok;
  reg                           content;
  reg     [      AST_ERR_W-1:0] err_base_next;
  reg     [      AST_ERR_W-1:0] err_base_tr_next;
  reg     [ AST_ENTRY_BITS-1:0] loop_entry;
  reg     [  AST_ENT_TGT_W-1:0] loop_target;
  integer                       h;

  always @* begin
    loop_entry  = {AST_ENTRY_BITS{1'b0}};
    loop_target = {AST_ENT_TGT_W{1'b0}};

    // program extent
    for (n = 0; n < AST_ORDER_DEPTH - 1; n = n + 1) begin
      last_active[n] = active_q[n] && !active_q[n+1];
    end
    last_active[AST_ORDER_DEPTH-1] = active_q[AST_ORDER_DEPTH-1];

    // loop bodies of the active loops
    in_loop0 = {AST_ORDER_DEPTH{1'b0}};
    in_loop1 = {AST_ORDER_DEPTH{1'b0}};
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      loop_entry  = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      loop_target = loop_entry[AST_ENT_TGT_LSB+:AST_ENT_TGT_W];
      if (active_q[n] && loop_entry[AST_ENT_KIND_LSB+:2] == AST_KIND_LOOP) begin
        for (m = 0; m < AST_ORDER_DEPTH; m = m + 1) begin
          if (m >= loop_target && m < n) begin
            if (loop_entry[AST_ENT_LVL_BIT]) in_loop1[m] = 1'b1;
            else in_loop0[m] = 1'b1;
          end
        end
      end
    end

    // The widest enabled group is found by constant rank, not by a chain of
    // compares, because the group widths are parameters.
    group_en = {AST_MAX_GROUPS{1'b0}};
    widest   = {AST_MAX_GROUPS{1'b0}};
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      group_en[g] = |(port_en & EXIST_PORTS & group_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
    end
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      outranked = 1'b0;
      for (h = 0; h < AST_MAX_GROUPS; h = h + 1) begin
        if (group_en[h] && group_abits[h*ABITS_W+:ABITS_W] > group_abits[g*ABITS_W+:ABITS_W])
          outranked = 1'b1;
      end
      widest[g] = group_en[g] && !outranked;
    end

    // background variable limits
    bg_high     = (loop0_count != 4'd0) ? {3'd0, loop0_first} + {2'd0, loop0_count} - 1'b1 :
        {3'd0, loop0_first};
    bg_over_in = (bg_high > BG_LAST);
    bg_over_out = ({3'd0, loop0_first} > BG_LAST);

    // order variable limits, over the widest enabled group
    ord_over_in = ~|group_en && (var_high_q[AST_MAX_GROUPS*VAR_W+:VAR_W] > ORDER_LAST);
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      if (widest[g] && var_high_q[g*VAR_W+:VAR_W] > ORDER_LAST) ord_over_in = 1'b1;
    end
    ord_over_out = ({1'b0, loop1_first} > ORDER_LAST);

    // ORDER limits over the enabled groups, inside and outside an order loop
    var_bad_in   = 1'b0;
    var_bad_out  = 1'b0;
    pow2_bad_in  = 1'b0;
    pow2_bad_out = 1'b0;
    gray_bad     = 1'b0;
    var_low      = {1'b0, loop1_first};
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      group_high = var_high_q[g*VAR_W+:VAR_W];
      width      = group_abits[g*ABITS_W+:ABITS_W];
      if (group_en[g]) begin
        if (!group_rows_pow2[g]) gray_bad = 1'b1;
        if (var_loop_bad(var_low, group_high, group_rows_pow2[g], width)) var_bad_in = 1'b1;
        if (var_loop_bad(var_low, var_low, group_rows_pow2[g], width)) var_bad_out = 1'b1;
        if (group_high >= {1'b0, width}) pow2_bad_in = 1'b1;
        if (var_low >= {1'b0, width}) pow2_bad_out = 1'b1;
      end
    end

    // per-entry rules over the active entries
    err_entry = |(entry_bad_q & active_q);
    err_pause = |(pause_bad_q & active_q);
    err_loop  = count_err_q || |(loop_bad_q & active_q);
    err_order = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      if (active_q[n]) begin
        if (bg_var_q[n] && (in_loop0[n] ? bg_over_in : bg_over_out)) err_loop = 1'b1;
        if (ord_var_q[n] && (in_loop1[n] ? ord_over_in : ord_over_out)) err_loop = 1'b1;
        if (ord_var_q[n] && (in_loop1[n] ? var_bad_in : var_bad_out)) err_order = 1'b1;
        if (gray_q[n] && gray_bad) err_order = 1'b1;
        if (pow2_q[n] && (in_loop1[n] ? pow2_bad_in : pow2_bad_out)) err_order = 1'b1;
      end
    end
    form_ok = ~|(form_bad_q & active_q);
    content = |(last_pa_q & last_active);

    // lowest code first
    if (ports_err_q) err_base_next = AST_ERR_PORTS;
    else if (err_entry) err_base_next = AST_ERR_ENTRY;
    else if (err_loop) err_base_next = AST_ERR_LOOP;
    else if (err_pause) err_base_next = AST_ERR_PAUSE;
    else if (err_order) err_base_next = AST_ERR_ORDER;
    else err_base_next = AST_ERR_NONE;

    // PORT_EN and the group orders do not apply to a transparent run
    if (err_entry) err_base_tr_next = AST_ERR_ENTRY;
    else if (err_loop) err_base_tr_next = AST_ERR_LOOP;
    else if (err_pause) err_base_tr_next = AST_ERR_PAUSE;
    else err_base_tr_next = AST_ERR_NONE;
  end

  // --------------------------------------------------------------------------
  // Stage 2 registers
  // --------------------------------------------------------------------------
  // the check of the power-on configuration, which passes every rule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_base    <= AST_ERR_NONE;
      err_base_tr <= AST_ERR_NONE;
      rerun_ok    <= 1'b1;
      transp_ok   <= 1'b0;
      tr_size_ok  <= POR_TR_SIZE_OK;
    end else begin
      err_base    <= err_base_next;
      err_base_tr <= err_base_tr_next;
      rerun_ok    <= rerun_ok_q;
      transp_ok   <= form_ok && !content;
      tr_size_ok  <= tr_size_ok_q;
    end
  end

endmodule
