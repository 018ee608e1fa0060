// ============================================================================
// ast_cluster_cfg.vh : small test geometries
// ============================================================================
// Replaces the production tables when dv/include comes first on the include
// path. Cluster 5 has eight words, below the production minimum, for the
// transparent-mode proof only.

// ----------------------------------------------------------------------------
// Cluster numbers
// ----------------------------------------------------------------------------
localparam integer AST_CLUSTER_A4 = 0;
localparam integer AST_CLUSTER_A6 = 1;
localparam integer AST_CLUSTER_L2 = 2;
localparam integer AST_CLUSTER_L3 = 3;
localparam integer AST_CLUSTER_MIX8 = 4;
localparam integer AST_CLUSTER_TR8 = 5;
localparam integer AST_CLUSTER_G2 = 6;
localparam integer AST_CLUSTER_ST4 = 7;
localparam integer AST_CLUSTER_TR256 = 8;
localparam integer AST_CLUSTER_W8 = 9;

// ----------------------------------------------------------------------------
// Tables, port 0 in the low field
// ----------------------------------------------------------------------------
//                                     p7      p6      p5      p4      p3      p2      p1      p0
// 4-bit address, one port
localparam integer AST_A4_PORTS = 1;
localparam [8*AST_CFG_WORDS_W-1:0] AST_A4_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd16
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_A4_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_A4_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd8};
localparam [8*AST_CFG_LAT_W-1:0] AST_A4_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_A4_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// 6-bit address, one port
localparam integer AST_A6_PORTS = 1;
localparam [8*AST_CFG_WORDS_W-1:0] AST_A6_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd64
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_A6_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd8};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_A6_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd16};
localparam [8*AST_CFG_LAT_W-1:0] AST_A6_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_A6_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// latency 2, full width
localparam integer AST_L2_PORTS = 1;
localparam [8*AST_CFG_WORDS_W-1:0] AST_L2_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd64
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_L2_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_L2_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd72};
localparam [8*AST_CFG_LAT_W-1:0] AST_L2_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd2};
localparam [8*AST_CFG_GROUP_W-1:0] AST_L2_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// latency 3, 24 rows
localparam integer AST_L3_PORTS = 1;
localparam [8*AST_CFG_WORDS_W-1:0] AST_L3_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd48
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_L3_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd2};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_L3_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd13};
localparam [8*AST_CFG_LAT_W-1:0] AST_L3_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd3};
localparam [8*AST_CFG_GROUP_W-1:0] AST_L3_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// eight ports, mixed latencies, four groups
localparam integer AST_MIX8_PORTS = 8;
localparam [8*AST_CFG_WORDS_W-1:0] AST_MIX8_WORDS = {
  17'd16, 17'd16, 17'd48, 17'd48, 17'd48, 17'd32, 17'd64, 17'd64
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_MIX8_CMUX = {6'd1, 6'd1, 6'd4, 6'd4, 6'd4, 6'd2, 6'd4, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_MIX8_WIDTH = {
  7'd40, 7'd8, 7'd72, 7'd33, 7'd24, 7'd16, 7'd9, 7'd72
};
localparam [8*AST_CFG_LAT_W-1:0] AST_MIX8_LAT = {2'd3, 2'd3, 2'd3, 2'd2, 2'd1, 2'd2, 2'd3, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_MIX8_GROUP = {
  3'd3, 3'd3, 3'd2, 3'd2, 3'd2, 3'd1, 3'd0, 3'd0
};

// eight words, transparent proof
localparam integer AST_TR8_PORTS = 1;
localparam [8*AST_CFG_WORDS_W-1:0] AST_TR8_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd8
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_TR8_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd2};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_TR8_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd8};
localparam [8*AST_CFG_LAT_W-1:0] AST_TR8_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_TR8_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// two ports in one group, latencies 1 and 3
localparam integer AST_G2_PORTS = 2;
localparam [8*AST_CFG_WORDS_W-1:0] AST_G2_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd32, 17'd32
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_G2_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd2, 6'd2};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_G2_WIDTH = {7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd5, 7'd72};
localparam [8*AST_CFG_LAT_W-1:0] AST_G2_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd3, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_G2_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// four ports, one per group
localparam integer AST_ST4_PORTS = 4;
localparam [8*AST_CFG_WORDS_W-1:0] AST_ST4_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd16, 17'd24, 17'd32, 17'd16
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_ST4_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd4, 6'd2, 6'd2, 6'd1};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_ST4_WIDTH = {
  7'd0, 7'd0, 7'd0, 7'd0, 7'd72, 7'd8, 7'd8, 7'd8
};
localparam [8*AST_CFG_LAT_W-1:0] AST_ST4_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd1, 2'd3, 2'd2, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_ST4_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd3, 3'd2, 3'd1, 3'd0};


// 256 words per latency, transparent slices up to S 256
localparam integer AST_TR256_PORTS = 3;
localparam [8*AST_CFG_WORDS_W-1:0] AST_TR256_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd256, 17'd256, 17'd256
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_TR256_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd4, 6'd4, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_TR256_WIDTH = {
  7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd40, 7'd16, 7'd72
};
localparam [8*AST_CFG_LAT_W-1:0] AST_TR256_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd3, 2'd2, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_TR256_GROUP = {
  3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd2, 3'd1, 3'd0
};

// eight ports in one group, latencies 1 to 3
localparam integer AST_W8_PORTS = 8;
localparam [8*AST_CFG_WORDS_W-1:0] AST_W8_WORDS = {
  17'd32, 17'd32, 17'd32, 17'd32, 17'd32, 17'd32, 17'd32, 17'd32
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_W8_CMUX = {6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_W8_WIDTH = {
  7'd64, 7'd24, 7'd40, 7'd3, 7'd16, 7'd33, 7'd8, 7'd72
};
localparam [8*AST_CFG_LAT_W-1:0] AST_W8_LAT = {2'd2, 2'd1, 2'd3, 2'd2, 2'd1, 2'd3, 2'd2, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_W8_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd0};

// ----------------------------------------------------------------------------
// Selection by CLUSTER
// ----------------------------------------------------------------------------
localparam integer AST_NUM_PORTS =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_PORTS :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_PORTS   :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_PORTS   :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_PORTS   :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_PORTS   :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_PORTS :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_PORTS  :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_PORTS   :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_PORTS  : AST_A4_PORTS;

localparam [8*AST_CFG_WORDS_W-1:0] AST_PORT_WORDS =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_WORDS :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_WORDS   :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_WORDS   :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_WORDS   :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_WORDS   :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_WORDS :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_WORDS  :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_WORDS   :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_WORDS  : AST_A4_WORDS;

localparam [8*AST_CFG_CMUX_W-1:0] AST_PORT_CMUX =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_CMUX :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_CMUX    :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_CMUX    :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_CMUX    :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_CMUX    :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_CMUX  :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_CMUX   :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_CMUX    :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_CMUX   : AST_A4_CMUX;

localparam [8*AST_CFG_WIDTH_W-1:0] AST_PORT_WIDTH =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_WIDTH :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_WIDTH   :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_WIDTH   :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_WIDTH   :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_WIDTH   :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_WIDTH :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_WIDTH  :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_WIDTH   :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_WIDTH  : AST_A4_WIDTH;

localparam [8*AST_CFG_LAT_W-1:0] AST_PORT_LAT =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_LAT :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_LAT     :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_LAT     :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_LAT     :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_LAT     :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_LAT   :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_LAT    :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_LAT     :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_LAT    : AST_A4_LAT;

localparam [8*AST_CFG_GROUP_W-1:0] AST_PORT_GROUP =
    (CLUSTER == AST_CLUSTER_TR256) ? AST_TR256_GROUP :
    (CLUSTER == AST_CLUSTER_W8)   ? AST_W8_GROUP   :
    (CLUSTER == AST_CLUSTER_A6)   ? AST_A6_GROUP   :
    (CLUSTER == AST_CLUSTER_L2)   ? AST_L2_GROUP   :
    (CLUSTER == AST_CLUSTER_L3)   ? AST_L3_GROUP   :
    (CLUSTER == AST_CLUSTER_MIX8) ? AST_MIX8_GROUP :
    (CLUSTER == AST_CLUSTER_TR8)  ? AST_TR8_GROUP  :
    (CLUSTER == AST_CLUSTER_G2)   ? AST_G2_GROUP   :
    (CLUSTER == AST_CLUSTER_ST4)  ? AST_ST4_GROUP  : AST_A4_GROUP;
