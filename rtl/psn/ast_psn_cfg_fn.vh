// ============================================================================
// ast_psn_cfg_fn.vh : node descriptor functions
// ============================================================================
// Included inside module bodies after ast_psn_defs.vh. Every function is a
// constant function, so parameters and localparams can be built from it.

// ----------------------------------------------------------------------------
// Descriptor fields
// ----------------------------------------------------------------------------
localparam integer AST_PSN_DESC_W = 42;
localparam integer AST_PSN_DESC_KIND_LSB = 0;
localparam integer AST_PSN_DESC_CHAINS_LSB = 2;
localparam integer AST_PSN_DESC_WORDS_LSB = 8;
localparam integer AST_PSN_DESC_CMUX_LSB = 25;
localparam integer AST_PSN_DESC_WIDTH_LSB = 31;
localparam integer AST_PSN_DESC_ROWS_LSB = 38;
localparam integer AST_PSN_DESC_COLS_LSB = 40;

localparam integer AST_PSN_NODE_NONE = 0;
localparam integer AST_PSN_NODE_SCAN = 1;
localparam integer AST_PSN_NODE_REPAIR = 2;

// ----------------------------------------------------------------------------
// Builders
// ----------------------------------------------------------------------------
function [AST_PSN_DESC_W-1:0] ast_psn_scan_desc;
  input integer chains;
  begin
    ast_psn_scan_desc = {AST_PSN_DESC_W{1'b0}};
    ast_psn_scan_desc[AST_PSN_DESC_KIND_LSB+:2] = 2'd1;
    ast_psn_scan_desc[AST_PSN_DESC_CHAINS_LSB+:6] = chains[5:0];
  end
endfunction

function [AST_PSN_DESC_W-1:0] ast_psn_repair_desc;
  input integer words;
  input integer cmux;
  input integer width;
  input integer rows;
  input integer cols;
  begin
    ast_psn_repair_desc = {AST_PSN_DESC_W{1'b0}};
    ast_psn_repair_desc[AST_PSN_DESC_KIND_LSB+:2] = 2'd2;
    ast_psn_repair_desc[AST_PSN_DESC_WORDS_LSB+:17] = words[16:0];
    ast_psn_repair_desc[AST_PSN_DESC_CMUX_LSB+:6] = cmux[5:0];
    ast_psn_repair_desc[AST_PSN_DESC_WIDTH_LSB+:7] = width[6:0];
    ast_psn_repair_desc[AST_PSN_DESC_ROWS_LSB+:2] = rows[1:0];
    ast_psn_repair_desc[AST_PSN_DESC_COLS_LSB+:2] = cols[1:0];
  end
endfunction

// ----------------------------------------------------------------------------
// Field access
// ----------------------------------------------------------------------------
function integer ast_psn_clog2;
  input integer value;
  integer v;
  begin
    ast_psn_clog2 = 0;
    for (v = value - 1; v > 0; v = v >> 1) ast_psn_clog2 = ast_psn_clog2 + 1;
  end
endfunction

function integer ast_psn_kind;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_kind = {{30{1'b0}}, desc[AST_PSN_DESC_KIND_LSB+:2]};
endfunction

function integer ast_psn_chains;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_chains = {{26{1'b0}}, desc[AST_PSN_DESC_CHAINS_LSB+:6]};
endfunction

function integer ast_psn_words;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_words = {{15{1'b0}}, desc[AST_PSN_DESC_WORDS_LSB+:17]};
endfunction

function integer ast_psn_cmux;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_cmux = {{26{1'b0}}, desc[AST_PSN_DESC_CMUX_LSB+:6]};
endfunction

function integer ast_psn_width;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_width = {{25{1'b0}}, desc[AST_PSN_DESC_WIDTH_LSB+:7]};
endfunction

function integer ast_psn_rows;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_rows = {{30{1'b0}}, desc[AST_PSN_DESC_ROWS_LSB+:2]};
endfunction

function integer ast_psn_cols;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_cols = {{30{1'b0}}, desc[AST_PSN_DESC_COLS_LSB+:2]};
endfunction

// ----------------------------------------------------------------------------
// Derived repair geometry
// ----------------------------------------------------------------------------
function integer ast_psn_cmux_log2;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_cmux_log2 = ast_psn_clog2(ast_psn_cmux(desc));
endfunction

function integer ast_psn_row_w;
  input [AST_PSN_DESC_W-1:0] desc;
  integer bits;
  begin
    bits = ast_psn_clog2(ast_psn_words(desc) / ast_psn_cmux(desc));
    ast_psn_row_w = (bits < 1) ? 1 : bits;
  end
endfunction

function integer ast_psn_io_w;
  input [AST_PSN_DESC_W-1:0] desc;
  integer bits;
  begin
    bits = ast_psn_clog2(ast_psn_width(desc));
    ast_psn_io_w = (bits < 1) ? 1 : bits;
  end
endfunction

function integer ast_psn_rw;
  input [AST_PSN_DESC_W-1:0] desc;
  ast_psn_rw = ast_psn_rows(
      desc
  ) * (1 + ast_psn_row_w(
      desc
  )) + ast_psn_cols(
      desc
  ) * (1 + ast_psn_io_w(
      desc
  ));
endfunction

// ----------------------------------------------------------------------------
// Node lists
// ----------------------------------------------------------------------------
// Node k (1 to 32) sits at descriptor slot k - 1.
function [AST_PSN_DESC_W-1:0] ast_psn_node_desc;
  input [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] nodes;
  input integer node;
  ast_psn_node_desc = nodes[(node-1)*AST_PSN_DESC_W+:AST_PSN_DESC_W];
endfunction

// nodes of one kind before node k, which is the host number of node k
function integer ast_psn_host_num;
  input [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] nodes;
  input integer node;
  input integer kind;
  integer k;
  begin
    ast_psn_host_num = 0;
    for (k = 1; k < node; k = k + 1)
    if (ast_psn_kind(ast_psn_node_desc(nodes, k)) == kind) ast_psn_host_num = ast_psn_host_num + 1;
  end
endfunction

function integer ast_psn_count_kind;
  input [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] nodes;
  input integer num_nodes;
  input integer kind;
  ast_psn_count_kind = ast_psn_host_num(nodes, num_nodes + 1, kind);
endfunction

function integer ast_psn_rwmax;
  input [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] nodes;
  input integer num_nodes;
  integer k;
  begin
    ast_psn_rwmax = 0;
    for (k = 1; k <= num_nodes; k = k + 1)
    if (ast_psn_kind(
            ast_psn_node_desc(nodes, k)
        ) == AST_PSN_NODE_REPAIR && ast_psn_rw(
            ast_psn_node_desc(nodes, k)
        ) > ast_psn_rwmax)
      ast_psn_rwmax = ast_psn_rw(ast_psn_node_desc(nodes, k));
  end
endfunction
