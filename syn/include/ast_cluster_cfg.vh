// ============================================================================
// ast_cluster_cfg.vh : full-size geometry for synthesis
// ============================================================================
// Replaces the production tables when syn/include comes first on the include
// path. Every CLUSTER value selects the one table below, which holds the
// largest geometry of the specification in every port.

// ----------------------------------------------------------------------------
// Cluster numbers
// ----------------------------------------------------------------------------
localparam integer AST_CLUSTER_FULL = 4;

// ----------------------------------------------------------------------------
// Eight full-size ports, two per group
// ----------------------------------------------------------------------------
localparam integer AST_FULL_PORTS = 8;
//                                               p7         p6         p5         p4         p3         p2         p1         p0
localparam [8*AST_CFG_WORDS_W-1:0] AST_FULL_WORDS = {
  17'd65536, 17'd65536, 17'd65536, 17'd65536, 17'd65536, 17'd65536, 17'd65536, 17'd65536
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_FULL_CMUX = {
  6'd32, 6'd32, 6'd32, 6'd32, 6'd32, 6'd32, 6'd32, 6'd32
};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_FULL_WIDTH = {
  7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72
};
localparam [8*AST_CFG_LAT_W-1:0] AST_FULL_LAT = {2'd3, 2'd3, 2'd3, 2'd3, 2'd3, 2'd3, 2'd3, 2'd3};
localparam [8*AST_CFG_GROUP_W-1:0] AST_FULL_GROUP = {
  3'd3, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0, 3'd0
};

// ----------------------------------------------------------------------------
// Selection
// ----------------------------------------------------------------------------
localparam integer AST_NUM_PORTS = AST_FULL_PORTS;
localparam [8*AST_CFG_WORDS_W-1:0] AST_PORT_WORDS = AST_FULL_WORDS;
localparam [8*AST_CFG_CMUX_W-1:0] AST_PORT_CMUX = AST_FULL_CMUX;
localparam [8*AST_CFG_WIDTH_W-1:0] AST_PORT_WIDTH = AST_FULL_WIDTH;
localparam [8*AST_CFG_LAT_W-1:0] AST_PORT_LAT = AST_FULL_LAT;
localparam [8*AST_CFG_GROUP_W-1:0] AST_PORT_GROUP = AST_FULL_GROUP;
