// ============================================================================
// ast_lookahead.v : order-file resolver and two-segment queue
// ============================================================================

module ast_lookahead (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         restart,
    input  wire         pop,
    input  wire [511:0] cfg_order,
    input  wire [  2:0] cfg_loop0_first,
    input  wire [  3:0] cfg_loop0_count,
    input  wire [  4:0] cfg_loop1_first,
    input  wire [  4:0] cfg_loop1_count,
    input  wire [  4:0] abits,
    output wire         head_valid,
    output wire         head_end,
    output wire [  3:0] head_entry,
    output wire [ 32:0] head_element,
    output wire [  2:0] head_order,
    output wire         head_down,
    output wire [  4:0] head_i,
    output wire [  2:0] head_bg,
    output wire         head_inv,
    output wire [  3:0] head_loop0,
    output wire [  4:0] head_loop1,
    output wire         head_pause,
    output wire         head_pause_sel
);

  `include "ast_defs.vh"

  // --------------------------------------------------------------------------
  // Segment fields
  // --------------------------------------------------------------------------
  localparam integer SEG_END = 0;
  localparam integer SEG_ENTRY = 1;
  localparam integer SEG_ELEM = SEG_ENTRY + AST_ENTRY_W;
  localparam integer SEG_ORDER = SEG_ELEM + AST_ROM_W;
  localparam integer SEG_DOWN = SEG_ORDER + 3;
  localparam integer SEG_I = SEG_DOWN + 1;
  localparam integer SEG_BG = SEG_I + 5;
  localparam integer SEG_INV = SEG_BG + 3;
  localparam integer SEG_LOOP0 = SEG_INV + 1;
  localparam integer SEG_LOOP1 = SEG_LOOP0 + AST_LOOP0_W;
  localparam integer SEG_PAUSE = SEG_LOOP1 + AST_LOOP1_W;
  localparam integer SEG_PSEL = SEG_PAUSE + 1;
  localparam integer SEG_W = SEG_PSEL + 1;

  localparam integer PTR_W = 5;

  // --------------------------------------------------------------------------
  // Segment build
  // --------------------------------------------------------------------------
  function [SEG_W-1:0] make_segment;
    input end_flag;
    input [AST_ENTRY_W-1:0] index;
    input [AST_ENTRY_BITS-1:0] entry_word;
    input [AST_ROM_W-1:0] element_word;
    input [AST_LOOP0_W-1:0] iter0;
    input [AST_LOOP1_W-1:0] iter1;
    input has_pause;
    input pause_sel;
    input [2:0] first0;
    input [4:0] first1;
    reg [2:0] var0;
    reg [4:0] var1;
    reg [2:0] ord;
    reg [2:0] bg;
    begin
      var0 = first0 + iter0[2:0];
      var1 = first1 + iter1;
      ord = entry_word[AST_ENT_ORD_LSB+:AST_ENT_ORD_W];
      bg = entry_word[AST_ENT_BG_LSB+:AST_ENT_BG_W];
      make_segment = {SEG_W{1'b0}};
      make_segment[SEG_END] = end_flag;
      make_segment[SEG_ENTRY+:AST_ENTRY_W] = index;
      make_segment[SEG_ELEM+:AST_ROM_W] = element_word;
      make_segment[SEG_ORDER+:3] = (ord == AST_ORD_LOOPVAR) ? var1[2:0] : ord;
      make_segment[SEG_DOWN] = entry_word[AST_ENT_DOWN_BIT];
      make_segment[SEG_I+:5] = var1;
      make_segment[SEG_BG+:3] = (bg == AST_BG_LOOPVAR) ? var0 : bg;
      make_segment[SEG_INV] = entry_word[AST_ENT_INV_BIT];
      make_segment[SEG_LOOP0+:AST_LOOP0_W] = iter0;
      make_segment[SEG_LOOP1+:AST_LOOP1_W] = iter1;
      make_segment[SEG_PAUSE] = has_pause;
      make_segment[SEG_PSEL] = pause_sel;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entry 0 segment, used at every pass start
  // --------------------------------------------------------------------------
  wire [AST_ENTRY_BITS-1:0] entry_zero = cfg_order[0+:AST_ENTRY_BITS];
  wire [AST_ENTRY_BITS-1:0] entry_one = cfg_order[AST_ENTRY_BITS+:AST_ENTRY_BITS];
  wire [1:0] kind_zero = entry_zero[AST_ENT_KIND_LSB+:2];
  wire zero_pause = (kind_zero == AST_KIND_PAUSE);
  wire zero_element = (kind_zero == AST_KIND_ELEMENT);
  wire [AST_ENTRY_BITS-1:0] first_entry = zero_pause ? entry_one : entry_zero;
  wire [AST_ROM_W-1:0] first_element;

  ast_element_rom u_rom_first (
      .index  (first_entry[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W]),
      .element(first_element)
  );

  wire [SEG_W-1:0] first_segment = make_segment(
      !(zero_pause || zero_element),
      zero_pause ? 4'd1 : 4'd0,
      first_entry,
      first_element,
      {AST_LOOP0_W{1'b0}},
      {AST_LOOP1_W{1'b0}},
      zero_pause,
      entry_zero[AST_ENT_PSEL_BIT],
      cfg_loop0_first,
      cfg_loop1_first
  );

  // --------------------------------------------------------------------------
  // Resolver state
  // --------------------------------------------------------------------------
  reg [PTR_W-1:0] ptr;
  reg done;
  reg [AST_LOOP0_W-1:0] count0;
  reg [AST_LOOP1_W-1:0] count1;
  reg pend_pause;
  reg pend_sel;

  reg [SEG_W-1:0] seg0;
  reg [SEG_W-1:0] seg1;
  reg valid0;
  reg valid1;

  wire ptr_past = ptr[PTR_W-1];
  wire [AST_ENTRY_BITS-1:0] entry = cfg_order[ptr[PTR_W-2:0]*AST_ENTRY_BITS+:AST_ENTRY_BITS];
  wire [1:0] kind = entry[AST_ENT_KIND_LSB+:2];
  wire is_end = ptr_past || (kind == AST_KIND_END);
  wire is_element = !ptr_past && (kind == AST_KIND_ELEMENT);
  wire is_loop = !ptr_past && (kind == AST_KIND_LOOP);
  wire is_pause = !ptr_past && (kind == AST_KIND_PAUSE);
  wire [AST_ROM_W-1:0] element;

  ast_element_rom u_rom_next (
      .index  (entry[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W]),
      .element(element)
  );

  // loop decision
  wire loop_level = entry[AST_ENT_LVL_BIT];
  wire [PTR_W-1:0] loop_target = {1'b0, entry[AST_ENT_TGT_LSB+:AST_ENT_TGT_W]};
  wire [5:0] count1_limit = (cfg_loop1_count == 5'd0) ? {1'b0, abits} : {1'b0, cfg_loop1_count};
  wire [4:0] count0_next = {1'b0, count0} + 5'd1;
  wire [5:0] count1_next = {1'b0, count1} + 6'd1;
  wire loop_again = loop_level ? (count1_next < count1_limit) : (count0_next < {1'b0, cfg_loop0_count});

  // A push waits for a free second slot, while LOOP and PAUSE entries never wait.
  wire wants_push = !done && (is_element || is_end);
  wire push = wants_push && !valid1;
  wire advance = !done && (is_loop || is_pause || push);

  wire [SEG_W-1:0] new_segment = make_segment(
      is_end,
      ptr[AST_ENTRY_W-1:0],
      entry,
      element,
      count0,
      count1,
      pend_pause,
      pend_sel,
      cfg_loop0_first,
      cfg_loop1_first
  );

  // --------------------------------------------------------------------------
  // Resolver
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr        <= {PTR_W{1'b0}};
      done       <= 1'b1;
      count0     <= {AST_LOOP0_W{1'b0}};
      count1     <= {AST_LOOP1_W{1'b0}};
      pend_pause <= 1'b0;
      pend_sel   <= 1'b0;
    end else if (restart) begin
      ptr        <= zero_pause ? 5'd2 : 5'd1;
      done       <= !(zero_pause || zero_element);
      count0     <= {AST_LOOP0_W{1'b0}};
      count1     <= {AST_LOOP1_W{1'b0}};
      pend_pause <= 1'b0;
      pend_sel   <= 1'b0;
    end else if (advance) begin
      if (is_end) begin
        done <= 1'b1;
      end else if (is_element) begin
        ptr        <= ptr + 5'd1;
        pend_pause <= 1'b0;
      end else if (is_pause) begin
        ptr        <= ptr + 5'd1;
        pend_pause <= 1'b1;
        pend_sel   <= entry[AST_ENT_PSEL_BIT];
      end else if (loop_again) begin
        ptr <= loop_target;
        if (loop_level) count1 <= count1_next[AST_LOOP1_W-1:0];
        else count0 <= count0_next[AST_LOOP0_W-1:0];
      end else begin
        ptr <= ptr + 5'd1;
        if (loop_level) count1 <= {AST_LOOP1_W{1'b0}};
        else count0 <= {AST_LOOP0_W{1'b0}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Segment queue
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg0   <= {SEG_W{1'b0}};
      seg1   <= {SEG_W{1'b0}};
      valid0 <= 1'b0;
      valid1 <= 1'b0;
    end else if (restart) begin
      seg0   <= first_segment;
      valid0 <= 1'b1;
      valid1 <= 1'b0;
    end else if (pop) begin
      if (valid1) begin
        seg0   <= seg1;
        valid0 <= 1'b1;
      end else begin
        seg0   <= new_segment;
        valid0 <= push;
      end
      valid1 <= 1'b0;
    end else if (push) begin
      if (valid0) begin
        seg1   <= new_segment;
        valid1 <= 1'b1;
      end else begin
        seg0   <= new_segment;
        valid0 <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head of the queue
  // --------------------------------------------------------------------------
  assign head_valid     = valid0;
  assign head_end       = seg0[SEG_END];
  assign head_entry     = seg0[SEG_ENTRY+:AST_ENTRY_W];
  assign head_element   = seg0[SEG_ELEM+:AST_ROM_W];
  assign head_order     = seg0[SEG_ORDER+:3];
  assign head_down      = seg0[SEG_DOWN];
  assign head_i         = seg0[SEG_I+:5];
  assign head_bg        = seg0[SEG_BG+:3];
  assign head_inv       = seg0[SEG_INV];
  assign head_loop0     = seg0[SEG_LOOP0+:AST_LOOP0_W];
  assign head_loop1     = seg0[SEG_LOOP1+:AST_LOOP1_W];
  assign head_pause     = seg0[SEG_PAUSE];
  assign head_pause_sel = seg0[SEG_PSEL];

endmodule
