// ============================================================================
// ast_cluster_cfg.vh : reduced geometry for the layout
// ============================================================================
// Replaces the production tables when syn/layout/include comes first on the
// include path. Every CLUSTER value selects the one table below. The ports
// keep the FFT cluster's count, depth, column mux and groups, with latencies
// 1 to 3, and are 6 bits wide, so the block stays under 40,000 cells.

// ----------------------------------------------------------------------------
// Cluster numbers
// ----------------------------------------------------------------------------
localparam integer AST_CLUSTER_LAYOUT = 5;

// ----------------------------------------------------------------------------
// Eight ports of 4,096 x 6, two per group
// ----------------------------------------------------------------------------
localparam integer AST_LAYOUT_PORTS = 8;
//                                                 p7        p6        p5        p4        p3        p2        p1        p0
localparam [8*AST_CFG_WORDS_W-1:0] AST_LAYOUT_WORDS = {
  17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_LAYOUT_CMUX = {
  6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8
};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_LAYOUT_WIDTH = {
  7'd6, 7'd6, 7'd6, 7'd6, 7'd6, 7'd6, 7'd6, 7'd6
};
localparam [8*AST_CFG_LAT_W-1:0] AST_LAYOUT_LAT = {2'd3, 2'd3, 2'd2, 2'd2, 2'd2, 2'd2, 2'd1, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_LAYOUT_GROUP = {
  3'd3, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0, 3'd0
};

// ----------------------------------------------------------------------------
// Selection
// ----------------------------------------------------------------------------
localparam integer AST_NUM_PORTS = AST_LAYOUT_PORTS;
localparam [8*AST_CFG_WORDS_W-1:0] AST_PORT_WORDS = AST_LAYOUT_WORDS;
localparam [8*AST_CFG_CMUX_W-1:0] AST_PORT_CMUX = AST_LAYOUT_CMUX;
localparam [8*AST_CFG_WIDTH_W-1:0] AST_PORT_WIDTH = AST_LAYOUT_WIDTH;
localparam [8*AST_CFG_LAT_W-1:0] AST_PORT_LAT = AST_LAYOUT_LAT;
localparam [8*AST_CFG_GROUP_W-1:0] AST_PORT_GROUP = AST_LAYOUT_GROUP;
