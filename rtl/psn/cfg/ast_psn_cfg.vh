// ============================================================================
// ast_psn_cfg.vh : scan network configuration rows
// ============================================================================
// Included in the top module body after the CONFIG parameter,
// ast_psn_defs.vh and ast_psn_cfg_fn.vh. Node 1 sits in the low descriptor
// of every list and unused slots are all zero. The file has a folder of its
// own, so an include folder named before it replaces it for every tool.

// ----------------------------------------------------------------------------
// Row numbers
// ----------------------------------------------------------------------------
localparam integer AST_PSN_CFG_PROD = 0;
localparam integer AST_PSN_CFG_SMALL8 = 1;
localparam integer AST_PSN_CFG_SMALL16 = 2;
localparam integer AST_PSN_CFG_SMALL32 = 3;
localparam integer AST_PSN_CFG_SYSTEM = 4;
localparam integer AST_PSN_CFG_CHAIN3 = 5;
localparam integer AST_PSN_CFG_OVERSIZE = 6;
localparam integer AST_PSN_CFG_SCANONLY = 7;
localparam integer AST_PSN_CFG_LAYOUT = 8;

// ----------------------------------------------------------------------------
// Radar transceiver
// ----------------------------------------------------------------------------
localparam integer AST_PSN_PROD_W = 16;
localparam integer AST_PSN_PROD_NODES = 22;
localparam integer AST_PSN_PROD_FUSE = 4096;
localparam integer AST_PSN_PROD_RDLAT = 2;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_PROD_DESC = {
  {10{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(1536, 4, 32, 1, 1),  // node 22
  ast_psn_repair_desc(2048, 4, 64, 1, 1),  // node 21
  ast_psn_repair_desc(2048, 4, 64, 1, 1),  // node 20
  ast_psn_repair_desc(65536, 32, 72, 2, 2),  // node 19
  ast_psn_repair_desc(32768, 16, 39, 2, 1),  // node 18
  ast_psn_repair_desc(32768, 16, 39, 2, 1),  // node 17
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 16
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 15
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 14
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 13
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 12
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 11
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 10
  ast_psn_repair_desc(4096, 8, 72, 1, 2),  // node 9
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 8
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 7
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 6
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 5
  ast_psn_scan_desc(4),  // node 4
  ast_psn_scan_desc(8),  // node 3
  ast_psn_scan_desc(8),  // node 2
  ast_psn_scan_desc(16)  // node 1
};

// ----------------------------------------------------------------------------
// Small row, W = 8
// ----------------------------------------------------------------------------
localparam integer AST_PSN_SMALL8_W = 8;
localparam integer AST_PSN_SMALL8_NODES = 10;
localparam integer AST_PSN_SMALL8_FUSE = 512;
localparam integer AST_PSN_SMALL8_RDLAT = 1;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_SMALL8_DESC = {
  {22{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(64, 4, 16, 1, 0),  // node 10
  ast_psn_repair_desc(16, 2, 5, 0, 1),  // node 9
  ast_psn_repair_desc(32, 1, 3, 2, 1),  // node 8
  ast_psn_repair_desc(64, 2, 9, 1, 2),  // node 7
  ast_psn_repair_desc(128, 8, 12, 2, 0),  // node 6
  ast_psn_repair_desc(16, 1, 6, 0, 2),  // node 5
  ast_psn_repair_desc(32, 2, 4, 2, 2),  // node 4
  ast_psn_scan_desc(5),  // node 3
  ast_psn_repair_desc(64, 4, 8, 1, 1),  // node 2
  ast_psn_scan_desc(3)  // node 1
};

// ----------------------------------------------------------------------------
// Small row, W = 16
// ----------------------------------------------------------------------------
localparam integer AST_PSN_SMALL16_W = 16;
localparam integer AST_PSN_SMALL16_NODES = 10;
localparam integer AST_PSN_SMALL16_FUSE = 512;
localparam integer AST_PSN_SMALL16_RDLAT = 2;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_SMALL16_DESC = {
  {22{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(64, 4, 16, 1, 0),  // node 10
  ast_psn_repair_desc(16, 2, 5, 0, 1),  // node 9
  ast_psn_repair_desc(32, 1, 3, 2, 1),  // node 8
  ast_psn_repair_desc(64, 2, 9, 1, 2),  // node 7
  ast_psn_repair_desc(128, 8, 12, 2, 0),  // node 6
  ast_psn_repair_desc(16, 1, 6, 0, 2),  // node 5
  ast_psn_repair_desc(32, 2, 4, 2, 2),  // node 4
  ast_psn_scan_desc(5),  // node 3
  ast_psn_repair_desc(64, 4, 8, 1, 1),  // node 2
  ast_psn_scan_desc(3)  // node 1
};

// ----------------------------------------------------------------------------
// Small row, W = 32
// ----------------------------------------------------------------------------
localparam integer AST_PSN_SMALL32_W = 32;
localparam integer AST_PSN_SMALL32_NODES = 10;
localparam integer AST_PSN_SMALL32_FUSE = 512;
localparam integer AST_PSN_SMALL32_RDLAT = 1;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_SMALL32_DESC = {
  {22{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(64, 4, 16, 1, 0),  // node 10
  ast_psn_repair_desc(16, 2, 5, 0, 1),  // node 9
  ast_psn_repair_desc(32, 1, 3, 2, 1),  // node 8
  ast_psn_repair_desc(64, 2, 9, 1, 2),  // node 7
  ast_psn_repair_desc(128, 8, 12, 2, 0),  // node 6
  ast_psn_repair_desc(16, 1, 6, 0, 2),  // node 5
  ast_psn_repair_desc(32, 2, 4, 2, 2),  // node 4
  ast_psn_scan_desc(5),  // node 3
  ast_psn_repair_desc(64, 4, 8, 1, 1),  // node 2
  ast_psn_scan_desc(3)  // node 1
};

// ----------------------------------------------------------------------------
// Memory BIST test geometry
// ----------------------------------------------------------------------------
localparam integer AST_PSN_SYSTEM_W = 16;
localparam integer AST_PSN_SYSTEM_NODES = 9;
localparam integer AST_PSN_SYSTEM_FUSE = 1024;
localparam integer AST_PSN_SYSTEM_RDLAT = 2;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_SYSTEM_DESC = {
  {23{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(16, 1, 40, 0, 1),  // node 9
  ast_psn_repair_desc(16, 1, 8, 1, 0),  // node 8
  ast_psn_repair_desc(48, 4, 72, 2, 2),  // node 7
  ast_psn_repair_desc(48, 4, 33, 2, 1),  // node 6
  ast_psn_repair_desc(48, 4, 24, 1, 2),  // node 5
  ast_psn_repair_desc(32, 2, 16, 0, 2),  // node 4
  ast_psn_repair_desc(64, 4, 9, 2, 0),  // node 3
  ast_psn_repair_desc(64, 4, 72, 1, 1),  // node 2
  ast_psn_scan_desc(4)  // node 1
};

// ----------------------------------------------------------------------------
// Three-node chain
// ----------------------------------------------------------------------------
localparam integer AST_PSN_CHAIN3_W = 8;
localparam integer AST_PSN_CHAIN3_NODES = 3;
localparam integer AST_PSN_CHAIN3_FUSE = 128;
localparam integer AST_PSN_CHAIN3_RDLAT = 1;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_CHAIN3_DESC = {
  {29{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_scan_desc(1),  // node 3
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 2
  ast_psn_scan_desc(2)  // node 1
};

// ----------------------------------------------------------------------------
// 31 nodes, refused
// ----------------------------------------------------------------------------
localparam integer AST_PSN_OVERSIZE_W = 16;
localparam integer AST_PSN_OVERSIZE_NODES = 31;
localparam integer AST_PSN_OVERSIZE_FUSE = 1024;
localparam integer AST_PSN_OVERSIZE_RDLAT = 2;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_OVERSIZE_DESC = {
  {1{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 31
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 30
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 29
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 28
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 27
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 26
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 25
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 24
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 23
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 22
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 21
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 20
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 19
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 18
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 17
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 16
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 15
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 14
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 13
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 12
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 11
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 10
  ast_psn_repair_desc(16, 1, 4, 1, 1),  // node 9
  ast_psn_scan_desc(1),  // node 8
  ast_psn_scan_desc(1),  // node 7
  ast_psn_scan_desc(1),  // node 6
  ast_psn_scan_desc(1),  // node 5
  ast_psn_scan_desc(1),  // node 4
  ast_psn_scan_desc(1),  // node 3
  ast_psn_scan_desc(1),  // node 2
  ast_psn_scan_desc(1)  // node 1
};

// ----------------------------------------------------------------------------
// Scan hosts only
// ----------------------------------------------------------------------------
localparam integer AST_PSN_SCANONLY_W = 16;
localparam integer AST_PSN_SCANONLY_NODES = 2;
localparam integer AST_PSN_SCANONLY_FUSE = 256;
localparam integer AST_PSN_SCANONLY_RDLAT = 1;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_SCANONLY_DESC = {
  {30{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_scan_desc(3),  // node 2
  ast_psn_scan_desc(8)  // node 1
};

// ----------------------------------------------------------------------------
// Layout row, every unit kind of the production row
// ----------------------------------------------------------------------------
localparam integer AST_PSN_LAYOUT_W = 16;
localparam integer AST_PSN_LAYOUT_NODES = 4;
localparam integer AST_PSN_LAYOUT_FUSE = 4096;
localparam integer AST_PSN_LAYOUT_RDLAT = 2;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_LAYOUT_DESC = {
  {28{{AST_PSN_DESC_W{1'b0}}}},
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 4
  ast_psn_scan_desc(4),  // node 3
  ast_psn_repair_desc(16384, 16, 64, 2, 2),  // node 2
  ast_psn_scan_desc(16)  // node 1
};

// ----------------------------------------------------------------------------
// Selection by CONFIG
// ----------------------------------------------------------------------------
localparam integer AST_PSN_W =
    (CONFIG == AST_PSN_CFG_SMALL8) ? AST_PSN_SMALL8_W :
    (CONFIG == AST_PSN_CFG_SMALL16) ? AST_PSN_SMALL16_W :
    (CONFIG == AST_PSN_CFG_SMALL32) ? AST_PSN_SMALL32_W :
    (CONFIG == AST_PSN_CFG_SYSTEM) ? AST_PSN_SYSTEM_W :
    (CONFIG == AST_PSN_CFG_CHAIN3) ? AST_PSN_CHAIN3_W :
    (CONFIG == AST_PSN_CFG_OVERSIZE) ? AST_PSN_OVERSIZE_W :
    (CONFIG == AST_PSN_CFG_SCANONLY) ? AST_PSN_SCANONLY_W :
    (CONFIG == AST_PSN_CFG_LAYOUT) ? AST_PSN_LAYOUT_W :
    AST_PSN_PROD_W;
localparam integer AST_PSN_NUM_NODES =
    (CONFIG == AST_PSN_CFG_SMALL8) ? AST_PSN_SMALL8_NODES :
    (CONFIG == AST_PSN_CFG_SMALL16) ? AST_PSN_SMALL16_NODES :
    (CONFIG == AST_PSN_CFG_SMALL32) ? AST_PSN_SMALL32_NODES :
    (CONFIG == AST_PSN_CFG_SYSTEM) ? AST_PSN_SYSTEM_NODES :
    (CONFIG == AST_PSN_CFG_CHAIN3) ? AST_PSN_CHAIN3_NODES :
    (CONFIG == AST_PSN_CFG_OVERSIZE) ? AST_PSN_OVERSIZE_NODES :
    (CONFIG == AST_PSN_CFG_SCANONLY) ? AST_PSN_SCANONLY_NODES :
    (CONFIG == AST_PSN_CFG_LAYOUT) ? AST_PSN_LAYOUT_NODES :
    AST_PSN_PROD_NODES;
localparam integer AST_PSN_FUSE_BITS =
    (CONFIG == AST_PSN_CFG_SMALL8) ? AST_PSN_SMALL8_FUSE :
    (CONFIG == AST_PSN_CFG_SMALL16) ? AST_PSN_SMALL16_FUSE :
    (CONFIG == AST_PSN_CFG_SMALL32) ? AST_PSN_SMALL32_FUSE :
    (CONFIG == AST_PSN_CFG_SYSTEM) ? AST_PSN_SYSTEM_FUSE :
    (CONFIG == AST_PSN_CFG_CHAIN3) ? AST_PSN_CHAIN3_FUSE :
    (CONFIG == AST_PSN_CFG_OVERSIZE) ? AST_PSN_OVERSIZE_FUSE :
    (CONFIG == AST_PSN_CFG_SCANONLY) ? AST_PSN_SCANONLY_FUSE :
    (CONFIG == AST_PSN_CFG_LAYOUT) ? AST_PSN_LAYOUT_FUSE :
    AST_PSN_PROD_FUSE;
localparam integer AST_PSN_FUSE_RDLAT =
    (CONFIG == AST_PSN_CFG_SMALL8) ? AST_PSN_SMALL8_RDLAT :
    (CONFIG == AST_PSN_CFG_SMALL16) ? AST_PSN_SMALL16_RDLAT :
    (CONFIG == AST_PSN_CFG_SMALL32) ? AST_PSN_SMALL32_RDLAT :
    (CONFIG == AST_PSN_CFG_SYSTEM) ? AST_PSN_SYSTEM_RDLAT :
    (CONFIG == AST_PSN_CFG_CHAIN3) ? AST_PSN_CHAIN3_RDLAT :
    (CONFIG == AST_PSN_CFG_OVERSIZE) ? AST_PSN_OVERSIZE_RDLAT :
    (CONFIG == AST_PSN_CFG_SCANONLY) ? AST_PSN_SCANONLY_RDLAT :
    (CONFIG == AST_PSN_CFG_LAYOUT) ? AST_PSN_LAYOUT_RDLAT :
    AST_PSN_PROD_RDLAT;
localparam [AST_PSN_DESC_SLOTS*AST_PSN_DESC_W-1:0] AST_PSN_NODE_DESC =
    (CONFIG == AST_PSN_CFG_SMALL8) ? AST_PSN_SMALL8_DESC :
    (CONFIG == AST_PSN_CFG_SMALL16) ? AST_PSN_SMALL16_DESC :
    (CONFIG == AST_PSN_CFG_SMALL32) ? AST_PSN_SMALL32_DESC :
    (CONFIG == AST_PSN_CFG_SYSTEM) ? AST_PSN_SYSTEM_DESC :
    (CONFIG == AST_PSN_CFG_CHAIN3) ? AST_PSN_CHAIN3_DESC :
    (CONFIG == AST_PSN_CFG_OVERSIZE) ? AST_PSN_OVERSIZE_DESC :
    (CONFIG == AST_PSN_CFG_SCANONLY) ? AST_PSN_SCANONLY_DESC :
    (CONFIG == AST_PSN_CFG_LAYOUT) ? AST_PSN_LAYOUT_DESC :
    AST_PSN_PROD_DESC;

// ----------------------------------------------------------------------------
// Derived values
// ----------------------------------------------------------------------------
localparam integer AST_PSN_NUM_SCAN = ast_psn_count_kind(
    AST_PSN_NODE_DESC, AST_PSN_NUM_NODES, AST_PSN_NODE_SCAN
);
localparam integer AST_PSN_NUM_REPAIR = ast_psn_count_kind(
    AST_PSN_NODE_DESC, AST_PSN_NUM_NODES, AST_PSN_NODE_REPAIR
);
localparam integer AST_PSN_SCAN_PINS = (AST_PSN_NUM_SCAN < 1) ? 1 : AST_PSN_NUM_SCAN;
localparam integer AST_PSN_REP_PINS = (AST_PSN_NUM_REPAIR < 1) ? 1 : AST_PSN_NUM_REPAIR;
// a row without repair hosts keeps a one-bit repair word, so the fuse
// controller still loads and every record it finds names no repair host
localparam integer AST_PSN_RWMAX_HOSTS = ast_psn_rwmax(AST_PSN_NODE_DESC, AST_PSN_NUM_NODES);
localparam integer AST_PSN_RWMAX = (AST_PSN_RWMAX_HOSTS < 1) ? 1 : AST_PSN_RWMAX_HOSTS;
localparam integer AST_PSN_SLOT_BITS = 7 + AST_PSN_RWMAX;
localparam integer AST_PSN_SLOTS = AST_PSN_FUSE_BITS / AST_PSN_SLOT_BITS;
localparam integer AST_PSN_FUSE_WORDS = AST_PSN_FUSE_BITS / 32;
localparam integer AST_PSN_FUSE_WA = (AST_PSN_FUSE_WORDS > 1) ? ast_psn_clog2(
    AST_PSN_FUSE_WORDS
) : 1;
localparam integer AST_PSN_FUSE_BA = ast_psn_clog2(AST_PSN_FUSE_BITS);
localparam integer AST_PSN_WORDS_PER_REG = 32 / AST_PSN_W;

// A row that breaks a network limit is refused at elaboration.
localparam integer AST_PSN_CFG_OK =
    (AST_PSN_NUM_NODES >= 1) && (AST_PSN_NUM_NODES <= AST_PSN_MAX_NODES) &&
    (AST_PSN_NUM_SCAN <= AST_PSN_MAX_SCAN) && (AST_PSN_NUM_REPAIR <= AST_PSN_MAX_REPAIR) &&
    (AST_PSN_W == 8 || AST_PSN_W == 16 || AST_PSN_W == 32) &&
    (AST_PSN_FUSE_BITS >= 64) && (AST_PSN_FUSE_BITS % 32 == 0) ? 1 : 0;
