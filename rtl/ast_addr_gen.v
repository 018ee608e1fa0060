// ============================================================================
// ast_addr_gen.v : march address generator, issue stage
// ============================================================================

module ast_addr_gen (
    clk,
    rst_n,
    geo_words,
    geo_rows,
    geo_cmux_log2,
    geo_abits,
    nxt_order,
    nxt_down,
    nxt_i,
    load,
    step,
    addr_is,
    last
);

  `include "ast_defs.vh"
  `include "ast_ca_rules.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer ABITS_W = 5;
  localparam integer I_W = 5;
  localparam integer SEL_W = 4;
  localparam integer SRC_W = AST_ADDR_W * SEL_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [AST_WORDS_W-1:0] geo_words;
  input wire [AST_WORDS_W-1:0] geo_rows;
  input wire [AST_CMUX_LOG2_W-1:0] geo_cmux_log2;
  input wire [ABITS_W-1:0] geo_abits;
  input wire [AST_ENT_ORD_W-1:0] nxt_order;
  input wire nxt_down;
  input wire [I_W-1:0] nxt_i;
  input wire load;
  input wire step;
  output reg [AST_ADDR_W-1:0] addr_is;
  output reg last;

  // ==========================================================================
  // Automaton cell to address bit map
  // ==========================================================================
  // Even cells take row bits and odd cells column bits, lowest first, and the
  // cells left over take the remaining bits of the larger side in order.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SRC_W-1:0] ca_src_map;
    input [ABITS_W-1:0] abits;
    input [AST_CMUX_LOG2_W-1:0] col_bits;
    integer bit_index;
    integer row_bits;
    integer pairs;
    integer row_index;
    integer source;
    begin
      row_bits = {{(32 - ABITS_W) {1'b0}}, abits} - {{(32 - AST_CMUX_LOG2_W) {1'b0}}, col_bits};
      pairs = (row_bits < col_bits) ? row_bits : {{(32 - AST_CMUX_LOG2_W) {1'b0}}, col_bits};
      ca_src_map = {SRC_W{1'b0}};
      for (bit_index = 0; bit_index < AST_ADDR_W; bit_index = bit_index + 1) begin
        row_index = bit_index - {{(32 - AST_CMUX_LOG2_W) {1'b0}}, col_bits};
        if (bit_index < col_bits)
          source = (bit_index < pairs) ? 2 * bit_index + 1 : bit_index + pairs;
        else if (bit_index < abits)
          source = (row_index < pairs) ? 2 * row_index : row_index + pairs;
        else source = bit_index;
        ca_src_map[bit_index*SEL_W+:SEL_W] = source[SEL_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [AST_ADDR_W-1:0] ca_map;
    input [AST_ADDR_W-1:0] cells;
    input [SRC_W-1:0] src;
    integer bit_index;
    begin
      ca_map = {AST_ADDR_W{1'b0}};
      for (bit_index = 0; bit_index < AST_ADDR_W; bit_index = bit_index + 1)
      ca_map[bit_index] = cells[src[bit_index*SEL_W+:SEL_W]];
    end
  endfunction

  function [AST_ADDR_W-1:0] ca_forward;
    input [AST_ADDR_W-1:0] cells;
    input [AST_ADDR_W-1:0] rule;
    begin
      ca_forward = (cells << 1) ^ (cells >> 1) ^ (rule & cells);
    end
  endfunction

  function [AST_ADDR_W-1:0] gray;
    input [AST_ADDR_W-1:0] value;
    begin
      gray = value ^ (value >> 1);
    end
  endfunction

  // ==========================================================================
  // Group geometry, registered
  // ==========================================================================
  reg [AST_ADDR_W-1:0] words_m1_q;
  reg [AST_ADDR_W-1:0] last_row_q;
  reg [AST_ADDR_W-1:0] row_step_q;
  reg [AST_ADDR_W-1:0] col_mask_q;
  reg [ABITS_W-1:0] ca_width_q;
  reg [AST_ADDR_W-1:0] ca_rule_q;
  reg [AST_ADDR_W-1:0] ca_cells_q;
  reg [SRC_W-1:0] ca_src_q;

  // Geometry arithmetic is exact in 16 bits, because every result is below
  // 65,536. Row count 65,536 only occurs with column mux 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire geo_rows_top = geo_rows[AST_WORDS_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AST_ADDR_W-1:0] words_low = geo_words[AST_ADDR_W-1:0];
  wire [AST_ADDR_W-1:0] words_m1 = words_low - 1'b1;
  wire [AST_ADDR_W-1:0] row_step = {{(AST_ADDR_W - 1) {1'b0}}, 1'b1} << geo_cmux_log2;
  wire [AST_ADDR_W-1:0] last_row = (geo_rows[AST_ADDR_W-1:0] - 1'b1) << geo_cmux_log2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_m1_q <= {AST_ADDR_W{1'b0}};
      last_row_q <= {AST_ADDR_W{1'b0}};
      row_step_q <= {AST_ADDR_W{1'b0}};
      col_mask_q <= {AST_ADDR_W{1'b0}};
      ca_width_q <= {ABITS_W{1'b0}};
      ca_rule_q  <= {AST_ADDR_W{1'b0}};
      ca_cells_q <= {AST_ADDR_W{1'b0}};
      ca_src_q   <= {SRC_W{1'b0}};
    end else begin
      words_m1_q <= words_m1;
      last_row_q <= last_row;
      row_step_q <= row_step;
      col_mask_q <= row_step - 1'b1;
      ca_width_q <= geo_abits;
      ca_rule_q  <= ast_ca_rule(geo_abits);
      ca_cells_q <= ~({AST_ADDR_W{1'b1}} << geo_abits);
      ca_src_q   <= ca_src_map(geo_abits, geo_cmux_log2);
    end
  end

  // ==========================================================================
  // Next segment's first state
  // ==========================================================================
  // Computed from the sequencer's next-segment outputs every cycle, so it is
  // ready at the load edge without any path from geometry to addr_is.
  reg [AST_ADDR_W-1:0] pre_addr;
  reg [AST_ADDR_W-1:0] pre_aux;
  reg pre_inc;
  reg [AST_ADDR_W-1:0] pre_mask_q;
  reg [AST_ADDR_W-1:0] pre_stride_q;
  reg [AST_ADDR_W-1:0] pre_hi_base_q;
  reg [AST_ADDR_W-1:0] pre_hi_base_m_q;
  reg [AST_ADDR_W-1:0] pre_lo_lim_q;
  reg [AST_ADDR_W-1:0] pre_up_lim_q;
  reg [AST_ADDR_W-1:0] pre_addr_q;
  reg [AST_ADDR_W-1:0] pre_aux_q;
  reg pre_inc_q;

  wire [AST_ADDR_W-1:0] stride = {{(AST_ADDR_W - 1) {1'b0}}, 1'b1} << nxt_i;
  wire [AST_ADDR_W-1:0] stride_mask = stride - 1'b1;
  wire [AST_ADDR_W-1:0] hi_base = words_low & ~stride_mask;
  wire [AST_ADDR_W-1:0] half = geo_words[AST_WORDS_W-1:1];
  wire [AST_ADDR_W-1:0] ca_last = ast_ca_last(geo_abits);

  always @(*) begin
    pre_addr = {AST_ADDR_W{1'b0}};
    pre_aux  = {AST_ADDR_W{1'b0}};
    pre_inc  = 1'b1;
    case (nxt_order)
      AST_ORD_COMPLEMENT: begin
        if (nxt_down) begin
          pre_addr = half;
          pre_aux  = geo_words[0] ? half + 1'b1 : half - 1'b1;
          pre_inc  = ~geo_words[0];
        end else begin
          pre_aux = words_m1;
        end
      end
      AST_ORD_POW2: begin
        if (nxt_down) pre_addr = hi_base - 1'b1;
      end
      AST_ORD_GRAY: begin
        if (nxt_down) begin
          pre_addr = gray(words_m1);
          pre_aux  = words_m1;
        end
      end
      AST_ORD_CA: begin
        if (nxt_down) begin
          pre_addr = ca_map(ca_last, ca_src_map(geo_abits, geo_cmux_log2));
          pre_aux  = ca_last;
        end
      end
      default: begin
        if (nxt_down) pre_addr = words_m1;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_addr_q      <= {AST_ADDR_W{1'b0}};
      pre_aux_q       <= {AST_ADDR_W{1'b0}};
      pre_inc_q       <= 1'b0;
      pre_mask_q      <= {AST_ADDR_W{1'b0}};
      pre_stride_q    <= {AST_ADDR_W{1'b0}};
      pre_hi_base_q   <= {AST_ADDR_W{1'b0}};
      pre_hi_base_m_q <= {AST_ADDR_W{1'b0}};
      pre_lo_lim_q    <= {AST_ADDR_W{1'b0}};
      pre_up_lim_q    <= {AST_ADDR_W{1'b0}};
    end else begin
      pre_addr_q      <= pre_addr;
      pre_aux_q       <= pre_aux;
      pre_inc_q       <= pre_inc;
      pre_mask_q      <= stride_mask;
      pre_stride_q    <= stride;
      pre_hi_base_q   <= hi_base;
      pre_hi_base_m_q <= hi_base - stride;
      pre_lo_lim_q    <= words_low & stride_mask;
      pre_up_lim_q    <= words_low - stride;
    end
  end

  // ==========================================================================
  // Running segment
  // ==========================================================================
  reg [AST_ENT_ORD_W-1:0] order_q;
  reg down_q;
  reg inc_q;
  reg [AST_ADDR_W-1:0] aux_q;
  reg [AST_ADDR_W-1:0] left_q;
  reg [AST_ADDR_W-1:0] mask_q;
  reg [AST_ADDR_W-1:0] stride_q;
  reg [AST_ADDR_W-1:0] hi_base_q;
  reg [AST_ADDR_W-1:0] hi_base_m_q;
  reg [AST_ADDR_W-1:0] lo_lim_q;
  reg [AST_ADDR_W-1:0] up_lim_q;

  // ==========================================================================
  // Step to the next address
  // ==========================================================================
  reg [AST_ADDR_W-1:0] addr_next;
  reg [AST_ADDR_W-1:0] aux_next;

  wire [AST_ADDR_W-1:0] addr_inc = addr_is + 1'b1;
  wire [AST_ADDR_W-1:0] addr_dec = addr_is - 1'b1;
  wire [AST_ADDR_W-1:0] aux_inc = aux_q + 1'b1;
  wire [AST_ADDR_W-1:0] aux_dec = aux_q - 1'b1;
  wire in_last_row = (addr_is >= last_row_q);
  wire in_first_row = ((addr_is & ~col_mask_q) == {AST_ADDR_W{1'b0}});
  wire in_last_stride = (addr_is >= up_lim_q);
  wire in_first_stride = ((addr_is & ~mask_q) == {AST_ADDR_W{1'b0}});
  wire [AST_ADDR_W-1:0] prev_residue_base = (addr_dec < lo_lim_q) ? hi_base_q : hi_base_m_q;
  wire [AST_ADDR_W-1:0] ca_stepped = ca_forward(aux_q, ca_rule_q) & ca_cells_q;
  wire [AST_ADDR_W-1:0] ca_unstepped = ast_ca_back(ca_width_q, aux_q);
  wire ca_at_zero = (aux_q == {AST_ADDR_W{1'b0}});
  wire ca_at_seed = (left_q == {{(AST_ADDR_W - 1) {1'b0}}, 1'b1});

  // A down element meets the seed one address before its end, and the
  // inserted all-zero state follows it in place of a backward step.
  wire [AST_ADDR_W-1:0] ca_fwd_cells = ca_at_zero ? {{(AST_ADDR_W - 1) {1'b0}}, 1'b1} : ca_stepped;
  wire [AST_ADDR_W-1:0] ca_back_cells = ca_at_seed ? {AST_ADDR_W{1'b0}} : ca_unstepped;

  always @(*) begin
    aux_next = aux_q;
    case (order_q)
      AST_ORD_ROWFAST: begin
        if (!down_q) addr_next = in_last_row ? (addr_is & col_mask_q) + 1'b1 : addr_is + row_step_q;
        else addr_next = in_first_row ? addr_dec + last_row_q : addr_is - row_step_q;
      end
      AST_ORD_COMPLEMENT: begin
        addr_next = aux_q;
        aux_next  = inc_q ? addr_inc : addr_dec;
      end
      AST_ORD_POW2: begin
        if (!down_q) addr_next = in_last_stride ? (addr_is & mask_q) + 1'b1 : addr_is + stride_q;
        else if (in_first_stride) addr_next = prev_residue_base | addr_dec;
        else addr_next = addr_is - stride_q;
      end
      AST_ORD_GRAY: begin
        aux_next  = down_q ? aux_dec : aux_inc;
        addr_next = gray(aux_next);
      end
      AST_ORD_CA: begin
        aux_next  = down_q ? ca_back_cells : ca_fwd_cells;
        addr_next = ca_map(aux_next, ca_src_q);
      end
      default: begin
        addr_next = down_q ? addr_dec : addr_inc;
      end
    endcase
  end

  // ==========================================================================
  // Address, visit counter and last flag
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_is     <= {AST_ADDR_W{1'b0}};
      last        <= 1'b0;
      left_q      <= {AST_ADDR_W{1'b0}};
      aux_q       <= {AST_ADDR_W{1'b0}};
      inc_q       <= 1'b0;
      order_q     <= AST_ORD_LINEAR;
      down_q      <= 1'b0;
      mask_q      <= {AST_ADDR_W{1'b0}};
      stride_q    <= {AST_ADDR_W{1'b0}};
      hi_base_q   <= {AST_ADDR_W{1'b0}};
      hi_base_m_q <= {AST_ADDR_W{1'b0}};
      lo_lim_q    <= {AST_ADDR_W{1'b0}};
      up_lim_q    <= {AST_ADDR_W{1'b0}};
    end else if (load) begin
      addr_is     <= pre_addr_q;
      last        <= (words_m1_q == {AST_ADDR_W{1'b0}});
      left_q      <= words_m1_q;
      aux_q       <= pre_aux_q;
      inc_q       <= pre_inc_q;
      order_q     <= nxt_order;
      down_q      <= nxt_down;
      mask_q      <= pre_mask_q;
      stride_q    <= pre_stride_q;
      hi_base_q   <= pre_hi_base_q;
      hi_base_m_q <= pre_hi_base_m_q;
      lo_lim_q    <= pre_lo_lim_q;
      up_lim_q    <= pre_up_lim_q;
    end else if (step) begin
      addr_is <= addr_next;
      last    <= (left_q == {{(AST_ADDR_W - 1) {1'b0}}, 1'b1});
      left_q  <= left_q - 1'b1;
      aux_q   <= aux_next;
      inc_q   <= ~inc_q;
    end
  end

endmodule
