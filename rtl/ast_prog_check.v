// ============================================================================
// ast_prog_check.v : start-time program and configuration check
// ============================================================================

module ast_prog_check #(
    parameter integer NUM_PORTS  = 1,
    parameter         PORT_WORDS = {8{17'd16}},
    parameter         PORT_CMUX  = {8{6'd1}},
    parameter         PORT_GROUP = {8{3'd0}}
) (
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
  localparam [AST_MAX_PORTS-1:0] EXIST_PORTS = (1 << NUM_PORTS) - 1;
  localparam [AST_ENT_ELEM_W-1:0] ELEM_IDX_LIMIT = AST_ROM_USED[AST_ENT_ELEM_W-1:0];
  localparam [VAR_W-1:0] BG_LAST = 6'd4;
  localparam [VAR_W-1:0] ORDER_LAST = 6'd5;
  localparam [VAR_W-1:0] GRAY_CODE = {3'd0, AST_ORD_GRAY};
  localparam [VAR_W-1:0] POW2_CODE = {3'd0, AST_ORD_POW2};
  localparam [AST_ORDER_DEPTH-1:0] ENTRIES_ALL = {AST_ORDER_DEPTH{1'b1}};
  localparam [2:0] TR_SIZE_MAX = 3'd4;
  localparam integer TR_SIZE_MIN = 16;

  // --------------------------------------------------------------------------
  // Group constants
  // --------------------------------------------------------------------------
  wire [AST_MAX_GROUPS*AST_MAX_PORTS-1:0] group_ports;
  wire [      AST_MAX_GROUPS*ABITS_W-1:0] group_abits;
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

  // --------------------------------------------------------------------------
  // Entry decode
  // --------------------------------------------------------------------------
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

  reg     [AST_ORDER_DEPTH-1:0] kind_end;
  reg     [AST_ORDER_DEPTH-1:0] active;
  reg     [AST_ORDER_DEPTH-1:0] last_active;
  reg     [AST_ORDER_DEPTH-1:0] is_element;
  reg     [AST_ORDER_DEPTH-1:0] is_loop;
  reg     [AST_ORDER_DEPTH-1:0] is_pause;
  reg     [AST_ORDER_DEPTH-1:0] in_loop0;
  reg     [AST_ORDER_DEPTH-1:0] in_loop1;
  reg     [ AST_MAX_GROUPS-1:0] group_en;
  reg     [        ABITS_W-1:0] max_abits;
  reg                           outranked;
  reg     [        ABITS_W-1:0] width;

  reg                           err_ports;
  reg                           err_entry;
  reg                           err_loop;
  reg                           err_pause;
  reg                           err_order;

  reg     [ AST_ENTRY_BITS-1:0] entry;
  reg     [ AST_ENTRY_BITS-1:0] other;
  reg     [  AST_ENT_TGT_W-1:0] target;
  reg     [  AST_ENT_TGT_W-1:0] other_target;
  reg     [          VAR_W-1:0] count0;
  reg     [          VAR_W-1:0] count1;
  reg     [          VAR_W-1:0] var_low;
  reg     [          VAR_W-1:0] var_high;
  reg     [                2:0] ord;
  reg     [                2:0] prev_ord;
  reg     [                2:0] bg;
  reg                           body_has_element;

  // loop variable limits, inside and outside a loop body
  reg                           bg_over_in;
  reg                           bg_over_out;
  reg                           ord_over_in;
  reg                           ord_over_out;
  reg                           var_bad_in;
  reg                           var_bad_out;
  reg                           pow2_bad_in;
  reg                           pow2_bad_out;
  reg                           gray_bad;

  reg     [      AST_ROM_W-1:0] elem;
  reg     [    AST_OPCNT_W-1:0] op_count;
  reg     [       AST_OP_W-1:0] op0;
  reg     [       AST_OP_W-1:0] op1;
  reg                           content;
  reg                           last_pa;
  reg                           prev_pa;
  reg                           form_ok;

  integer                       n;
  integer                       m;
  integer                       g;
  integer                       h;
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
    outranked        = 1'b0;
    width            = {ABITS_W{1'b0}};
    count0           = {VAR_W{1'b0}};
    count1           = {VAR_W{1'b0}};
    var_low          = {VAR_W{1'b0}};
    var_high         = {VAR_W{1'b0}};
    bg_over_in       = 1'b0;
    bg_over_out      = 1'b0;
    ord_over_in      = 1'b0;
    ord_over_out     = 1'b0;
    op0              = {AST_OP_W{1'b0}};
    op1              = {AST_OP_W{1'b0}};
    last_pa          = 1'b0;

    // program extent
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      kind_end[n] = (order[n*AST_ENTRY_BITS+AST_ENT_KIND_LSB+:2] == AST_KIND_END);
    end
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      active[n] = ~|(kind_end & (ENTRIES_ALL >> (AST_ORDER_DEPTH - 1 - n)));
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      is_element[n] = active[n] && (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_ELEMENT);
      is_loop[n] = active[n] && (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_LOOP);
      is_pause[n] = active[n] && (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_PAUSE);
    end
    for (n = 0; n < AST_ORDER_DEPTH - 1; n = n + 1) begin
      last_active[n] = active[n] && !active[n+1];
    end
    last_active[AST_ORDER_DEPTH-1] = active[AST_ORDER_DEPTH-1];

    // The widest enabled group is found by constant rank, not by a chain of
    // compares, because the group widths are parameters.
    group_en = {AST_MAX_GROUPS{1'b0}};
    max_abits = {ABITS_W{1'b0}};
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      group_en[g] = |(port_en & EXIST_PORTS & group_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
    end
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      outranked = 1'b0;
      for (h = 0; h < AST_MAX_GROUPS; h = h + 1) begin
        if (group_en[h] && group_abits[h*ABITS_W+:ABITS_W] > group_abits[g*ABITS_W+:ABITS_W])
          outranked = 1'b1;
      end
      if (group_en[g] && !outranked) max_abits = max_abits | group_abits[g*ABITS_W+:ABITS_W];
    end

    // PORTS
    err_ports = ~|(port_en & EXIST_PORTS);

    // ENTRY
    err_entry = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg    = entry[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      if (is_element[n] && (entry[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W] >= ELEM_IDX_LIMIT ||
                            ord == 3'd6 || bg == 3'd5 || bg == 3'd6))
        err_entry = 1'b1;
    end

    // LOOP structure
    err_loop = (loop0_count == 4'd0) || (loop1_count > 5'd16);
    in_loop0 = {AST_ORDER_DEPTH{1'b0}};
    in_loop1 = {AST_ORDER_DEPTH{1'b0}};
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry  = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      target = entry[AST_ENT_TGT_LSB+:AST_ENT_TGT_W];
      if (is_loop[n]) begin
        if ({28'd0, target} >= n) err_loop = 1'b1;
        body_has_element = 1'b0;
        for (m = 0; m < AST_ORDER_DEPTH; m = m + 1) begin
          if (m >= target && m < n) begin
            if (is_element[m]) body_has_element = 1'b1;
            if (entry[AST_ENT_LVL_BIT]) in_loop1[m] = 1'b1;
            else in_loop0[m] = 1'b1;
          end
        end
        if (!body_has_element) err_loop = 1'b1;

        // pairs with a later loop
        for (m = n + 1; m < AST_ORDER_DEPTH; m = m + 1) begin
          other        = order[m*AST_ENTRY_BITS+:AST_ENTRY_BITS];
          other_target = other[AST_ENT_TGT_LSB+:AST_ENT_TGT_W];
          if (is_loop[m]) begin
            if (other_target > target && {28'd0, other_target} < n) err_loop = 1'b1;
            if (other[AST_ENT_LVL_BIT] == entry[AST_ENT_LVL_BIT] && {28'd0, other_target} <= n)
              err_loop = 1'b1;
          end
        end
      end
    end

    // LOOP variable ranges, limits first and the entries after
    count0       = {2'd0, loop0_count};
    count1       = (loop1_count == 5'd0) ? {1'b0, max_abits} : {1'b0, loop1_count};
    var_high     = (count0 != 0) ? {3'd0, loop0_first} + count0 - 1'b1 : {3'd0, loop0_first};
    bg_over_in   = (var_high > BG_LAST);
    bg_over_out  = ({3'd0, loop0_first} > BG_LAST);
    var_high     = (count1 != 0) ? {1'b0, loop1_first} + count1 - 1'b1 : {1'b0, loop1_first};
    ord_over_in  = (var_high > ORDER_LAST);
    ord_over_out = ({1'b0, loop1_first} > ORDER_LAST);
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg    = entry[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      if (is_element[n] && bg == AST_BG_LOOPVAR && (in_loop0[n] ? bg_over_in : bg_over_out))
        err_loop = 1'b1;
      if (is_element[n] && ord == AST_ORD_LOOPVAR && (in_loop1[n] ? ord_over_in : ord_over_out))
        err_loop = 1'b1;
    end

    // PAUSE
    err_pause = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      if (is_pause[n]) begin
        if (entry[AST_ENT_PSEL_BIT] ? (pause1 == 32'd0) : (pause0 == 32'd0)) err_pause = 1'b1;
        if (n == AST_ORDER_DEPTH - 1) err_pause = 1'b1;
        else if (order[(n+1)*AST_ENTRY_BITS+AST_ENT_KIND_LSB+:2] != AST_KIND_ELEMENT)
          err_pause = 1'b1;
      end
    end

    // ORDER limits over the enabled groups, inside and outside an order loop
    var_bad_in   = 1'b0;
    var_bad_out  = 1'b0;
    pow2_bad_in  = 1'b0;
    pow2_bad_out = 1'b0;
    gray_bad     = 1'b0;
    var_low      = {1'b0, loop1_first};
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      count1 = (loop1_count == 5'd0) ? {1'b0, group_abits[g*ABITS_W+:ABITS_W]} :
          {1'b0, loop1_count};
      var_high = (count1 != 0) ? {1'b0, loop1_first} + count1 - 1'b1 : {1'b0, loop1_first};
      if (group_en[g]) begin
        width = group_abits[g*ABITS_W+:ABITS_W];
        if (!group_rows_pow2[g]) gray_bad = 1'b1;
        if (var_loop_bad(var_low, var_high, group_rows_pow2[g], width)) var_bad_in = 1'b1;
        if (var_loop_bad(var_low, var_low, group_rows_pow2[g], width)) var_bad_out = 1'b1;
        if (var_high >= {1'b0, width}) pow2_bad_in = 1'b1;
        if (var_low >= {1'b0, width}) pow2_bad_out = 1'b1;
      end
    end

    // ORDER, per entry
    err_order = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      if (is_element[n]) begin
        if (ord == AST_ORD_LOOPVAR && (in_loop1[n] ? var_bad_in : var_bad_out)) err_order = 1'b1;
        if ((ord == AST_ORD_GRAY || ord == AST_ORD_CA) && gray_bad) err_order = 1'b1;
        if (ord == AST_ORD_POW2 && (in_loop1[n] ? pow2_bad_in : pow2_bad_out)) err_order = 1'b1;
      end
    end

    // lowest code first
    if (err_ports) err_base = AST_ERR_PORTS;
    else if (err_entry) err_base = AST_ERR_ENTRY;
    else if (err_loop) err_base = AST_ERR_LOOP;
    else if (err_pause) err_base = AST_ERR_PAUSE;
    else if (err_order) err_base = AST_ERR_ORDER;
    else err_base = AST_ERR_NONE;

    // PORT_EN and the group orders do not apply to a transparent run
    if (err_entry) err_base_tr = AST_ERR_ENTRY;
    else if (err_loop) err_base_tr = AST_ERR_LOOP;
    else if (err_pause) err_base_tr = AST_ERR_PAUSE;
    else err_base_tr = AST_ERR_NONE;

    // rerun needs a write-only, class ALL first element
    elem     = rom_element[0+:AST_ROM_W];
    op_count = elem[0+:AST_OPCNT_W];
    rerun_ok = is_element[0] && (op_count != 0);
    for (j = 0; j < AST_MAX_OPS; j = j + 1) begin
      if (j < op_count) begin
        op0 = elem[AST_OPCNT_W+j*AST_OP_W+:AST_OP_W];
        if (op0[AST_OP_RD_BIT] || op0[AST_OP_CLS_LSB+:2] != AST_CLS_ALL) rerun_ok = 1'b0;
      end
    end

    // Transparent form. In a program of this form the content polarity before
    // an element is the polarity of the last op of the element before it, so
    // every entry is checked against its neighbour instead of a running state.
    form_ok  = 1'b1;
    content  = 1'b0;
    prev_ord = 3'd0;
    prev_pa  = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry    = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord      = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      elem     = rom_element[n*AST_ROM_W+:AST_ROM_W];
      op_count = elem[0+:AST_OPCNT_W];
      op0      = elem[AST_OPCNT_W+:AST_OP_W];
      op1      = elem[AST_OPCNT_W+AST_OP_W+:AST_OP_W];
      last_pa  = (op_count == 3'd2) ? op1[AST_OP_PA_BIT] : op0[AST_OP_PA_BIT];
      if (active[n]) begin
        if (!is_element[n]) form_ok = 1'b0;
        if (ord == AST_ORD_LOOPVAR || entry[AST_ENT_INV_BIT]) form_ok = 1'b0;
        if (ord == AST_ORD_ROWFAST || ord == AST_ORD_POW2 || ord == 3'd6) form_ok = 1'b0;
        if (n > 0 && ord != prev_ord) form_ok = 1'b0;
        if (op_count != 3'd1 && op_count != 3'd2) form_ok = 1'b0;
        if (!op0[AST_OP_RD_BIT] || op0[AST_OP_CLS_LSB+:2] != AST_CLS_ALL) form_ok = 1'b0;
        if (op0[AST_OP_PA_BIT] != prev_pa) form_ok = 1'b0;
        if (op_count == 3'd2 && (op1[AST_OP_RD_BIT] || op1[AST_OP_CLS_LSB+:2] != AST_CLS_ALL))
          form_ok = 1'b0;
      end
      if (last_active[n] && last_pa) content = 1'b1;
      prev_ord = ord;
      prev_pa  = last_pa;
    end
    transp_ok  = form_ok && !content;

    // slice of 16 << code words within the selected port
    tr_size_ok = 1'b0;
    for (g = 0; g < AST_MAX_PORTS; g = g + 1) begin
      if (g < NUM_PORTS && tr_port == g[2:0] && tr_size <= TR_SIZE_MAX &&
          (TR_SIZE_MIN << tr_size) <= ast_port_words(
              PORT_WORDS, g
          ))
        tr_size_ok = 1'b1;
    end
  end

endmodule
