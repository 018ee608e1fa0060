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

  reg     [AST_ORDER_DEPTH-1:0] active;
  reg     [AST_ORDER_DEPTH-1:0] is_element;
  reg     [AST_ORDER_DEPTH-1:0] is_loop;
  reg     [AST_ORDER_DEPTH-1:0] is_pause;
  reg     [AST_ORDER_DEPTH-1:0] in_loop0;
  reg     [AST_ORDER_DEPTH-1:0] in_loop1;
  reg     [ AST_MAX_GROUPS-1:0] group_en;
  reg     [        ABITS_W-1:0] max_abits;

  reg                           err_ports;
  reg                           err_entry;
  reg                           err_loop;
  reg                           err_pause;
  reg                           err_order;

  reg                           ended;
  reg     [ AST_ENTRY_BITS-1:0] entry;
  reg     [ AST_ENTRY_BITS-1:0] other;
  reg     [                1:0] kind;
  reg     [  AST_ENT_TGT_W-1:0] target;
  reg     [  AST_ENT_TGT_W-1:0] other_target;
  reg     [          VAR_W-1:0] count0;
  reg     [          VAR_W-1:0] count1;
  reg     [          VAR_W-1:0] span0;
  reg     [          VAR_W-1:0] span1;
  reg     [          VAR_W-1:0] var_high;
  reg     [          VAR_W-1:0] var_low;
  reg     [                2:0] ord;
  reg     [                2:0] bg;
  reg                           body_has_element;
  reg                           may_gray;
  reg                           may_pow2;
  reg     [          VAR_W-1:0] pow2_i_max;

  reg     [      AST_ROM_W-1:0] elem;
  reg     [    AST_OPCNT_W-1:0] op_count;
  reg     [       AST_OP_W-1:0] op0;
  reg     [       AST_OP_W-1:0] op1;
  reg                           content;
  reg                           form_ok;
  reg                           order_set;
  reg     [                2:0] first_order;

  integer                       n;
  integer                       m;
  integer                       g;
  integer                       j;

  always @* begin
    // defaults
    kind             = AST_KIND_END;
    entry            = {AST_ENTRY_BITS{1'b0}};
    other            = {AST_ENTRY_BITS{1'b0}};
    target           = {AST_ENT_TGT_W{1'b0}};
    other_target     = {AST_ENT_TGT_W{1'b0}};
    ord              = 3'd0;
    bg               = 3'd0;
    body_has_element = 1'b0;
    span0            = {VAR_W{1'b0}};
    span1            = {VAR_W{1'b0}};
    var_low          = {VAR_W{1'b0}};
    var_high         = {VAR_W{1'b0}};
    may_gray         = 1'b0;
    may_pow2         = 1'b0;
    pow2_i_max       = {VAR_W{1'b0}};
    op0              = {AST_OP_W{1'b0}};
    op1              = {AST_OP_W{1'b0}};

    // program extent
    ended            = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      kind = order[n*AST_ENTRY_BITS+AST_ENT_KIND_LSB+:2];
      if (kind == AST_KIND_END) ended = 1'b1;
      active[n]     = !ended;
      is_element[n] = !ended && (kind == AST_KIND_ELEMENT);
      is_loop[n]    = !ended && (kind == AST_KIND_LOOP);
      is_pause[n]   = !ended && (kind == AST_KIND_PAUSE);
    end

    // enabled groups
    group_en  = {AST_MAX_GROUPS{1'b0}};
    max_abits = {ABITS_W{1'b0}};
    for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
      group_en[g] = |(port_en & EXIST_PORTS & group_ports[g*AST_MAX_PORTS+:AST_MAX_PORTS]);
      if (group_en[g] && group_abits[g*ABITS_W+:ABITS_W] > max_abits)
        max_abits = group_abits[g*ABITS_W+:ABITS_W];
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

    // LOOP variable ranges
    count0 = {2'd0, loop0_count};
    count1 = (loop1_count == 5'd0) ? {1'b0, max_abits} : {1'b0, loop1_count};
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg    = entry[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      span0 = (in_loop0[n] && count0 != 0) ? count0 - 1'b1 : {VAR_W{1'b0}};
      span1 = (in_loop1[n] && count1 != 0) ? count1 - 1'b1 : {VAR_W{1'b0}};
      if (is_element[n] && bg == AST_BG_LOOPVAR && {3'd0, loop0_first} + span0 > BG_LAST)
        err_loop = 1'b1;
      if (is_element[n] && ord == AST_ORD_LOOPVAR && {1'b0, loop1_first} + span1 > ORDER_LAST)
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

    // ORDER, per enabled group
    err_order = 1'b0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord   = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      for (g = 0; g < AST_MAX_GROUPS; g = g + 1) begin
        count1 = (loop1_count == 5'd0) ? {1'b0, group_abits[g*ABITS_W+:ABITS_W]} :
            {1'b0, loop1_count};
        span1 = (in_loop1[n] && count1 != 0) ? count1 - 1'b1 : {VAR_W{1'b0}};
        var_low = {1'b0, loop1_first};
        var_high = var_low + span1;
        if (ord == AST_ORD_LOOPVAR) begin
          may_gray   = (var_low <= 6'd5) && (var_high >= 6'd4);
          may_pow2   = (var_low <= 6'd3) && (var_high >= 6'd3);
          pow2_i_max = 6'd3;
        end else begin
          may_gray   = (ord == AST_ORD_GRAY) || (ord == AST_ORD_CA);
          may_pow2   = (ord == AST_ORD_POW2);
          pow2_i_max = var_high;
        end
        if (is_element[n] && group_en[g]) begin
          if (may_gray && !group_rows_pow2[g]) err_order = 1'b1;
          if (may_pow2 && pow2_i_max >= {1'b0, group_abits[g*ABITS_W+:ABITS_W]}) err_order = 1'b1;
        end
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

    // transparent form, content polarity tracked from 0
    form_ok     = 1'b1;
    content     = 1'b0;
    order_set   = 1'b0;
    first_order = 3'd0;
    for (n = 0; n < AST_ORDER_DEPTH; n = n + 1) begin
      entry    = order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ord      = entry[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      elem     = rom_element[n*AST_ROM_W+:AST_ROM_W];
      op_count = elem[0+:AST_OPCNT_W];
      op0      = elem[AST_OPCNT_W+:AST_OP_W];
      op1      = elem[AST_OPCNT_W+AST_OP_W+:AST_OP_W];
      if (active[n]) begin
        if (!is_element[n]) form_ok = 1'b0;
        if (ord == AST_ORD_LOOPVAR || entry[AST_ENT_INV_BIT]) form_ok = 1'b0;
        if (ord == AST_ORD_ROWFAST || ord == AST_ORD_POW2 || ord == 3'd6) form_ok = 1'b0;
        if (order_set && ord != first_order) form_ok = 1'b0;
        order_set   = 1'b1;
        first_order = ord;
        if (op_count != 3'd1 && op_count != 3'd2) form_ok = 1'b0;
        if (!op0[AST_OP_RD_BIT] || op0[AST_OP_CLS_LSB+:2] != AST_CLS_ALL) form_ok = 1'b0;
        if (op0[AST_OP_PA_BIT] != content) form_ok = 1'b0;
        if (op_count == 3'd2) begin
          if (op1[AST_OP_RD_BIT] || op1[AST_OP_CLS_LSB+:2] != AST_CLS_ALL) form_ok = 1'b0;
          content = op1[AST_OP_PA_BIT];
        end
      end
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
