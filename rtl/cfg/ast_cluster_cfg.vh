// ============================================================================
// ast_cluster_cfg.vh : memory cluster geometry tables
// ============================================================================
// Included in the top module body after the CLUSTER parameter and
// ast_defs.vh. Port 0 sits in the low field of every table, and unused ports
// are all zero. The file has a folder of its own, so an include folder named
// before it (test or synthesis geometries) replaces it for every tool.

// ----------------------------------------------------------------------------
// Cluster numbers
// ----------------------------------------------------------------------------
localparam integer AST_CLUSTER_ADC = 0;
localparam integer AST_CLUSTER_FFT = 1;
localparam integer AST_CLUSTER_TCM = 2;
localparam integer AST_CLUSTER_DMA = 3;

// ----------------------------------------------------------------------------
// ADC capture buffers
// ----------------------------------------------------------------------------
localparam integer AST_ADC_PORTS = 4;
//                                              p7      p6      p5      p4      p3         p2         p1         p0
localparam [8*AST_CFG_WORDS_W-1:0] AST_ADC_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd16384, 17'd16384, 17'd16384, 17'd16384
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_ADC_CMUX = {
  6'd0, 6'd0, 6'd0, 6'd0, 6'd16, 6'd16, 6'd16, 6'd16
};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_ADC_WIDTH = {
  7'd0, 7'd0, 7'd0, 7'd0, 7'd64, 7'd64, 7'd64, 7'd64
};
localparam [8*AST_CFG_LAT_W-1:0] AST_ADC_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd1, 2'd1, 2'd1, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_ADC_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd1, 3'd1, 3'd0, 3'd0};

// ----------------------------------------------------------------------------
// FFT working memory
// ----------------------------------------------------------------------------
localparam integer AST_FFT_PORTS = 8;
localparam [8*AST_CFG_WORDS_W-1:0] AST_FFT_WORDS = {
  17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096, 17'd4096
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_FFT_CMUX = {6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8, 6'd8};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_FFT_WIDTH = {
  7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72, 7'd72
};
localparam [8*AST_CFG_LAT_W-1:0] AST_FFT_LAT = {2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2, 2'd2};
localparam [8*AST_CFG_GROUP_W-1:0] AST_FFT_GROUP = {3'd3, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0, 3'd0};

// ----------------------------------------------------------------------------
// Processor tightly coupled memory
// ----------------------------------------------------------------------------
localparam integer AST_TCM_PORTS = 3;
localparam [8*AST_CFG_WORDS_W-1:0] AST_TCM_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd65536, 17'd32768, 17'd32768
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_TCM_CMUX = {
  6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd32, 6'd16, 6'd16
};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_TCM_WIDTH = {
  7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd72, 7'd39, 7'd39
};
localparam [8*AST_CFG_LAT_W-1:0] AST_TCM_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd1, 2'd1, 2'd1};
localparam [8*AST_CFG_GROUP_W-1:0] AST_TCM_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd1, 3'd0, 3'd0};

// ----------------------------------------------------------------------------
// DMA staging buffers
// ----------------------------------------------------------------------------
localparam integer AST_DMA_PORTS = 3;
localparam [8*AST_CFG_WORDS_W-1:0] AST_DMA_WORDS = {
  17'd0, 17'd0, 17'd0, 17'd0, 17'd0, 17'd1536, 17'd2048, 17'd2048
};
localparam [8*AST_CFG_CMUX_W-1:0] AST_DMA_CMUX = {6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd4, 6'd4, 6'd4};
localparam [8*AST_CFG_WIDTH_W-1:0] AST_DMA_WIDTH = {
  7'd0, 7'd0, 7'd0, 7'd0, 7'd0, 7'd32, 7'd64, 7'd64
};
localparam [8*AST_CFG_LAT_W-1:0] AST_DMA_LAT = {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd3, 2'd3, 2'd2};
localparam [8*AST_CFG_GROUP_W-1:0] AST_DMA_GROUP = {3'd0, 3'd0, 3'd0, 3'd0, 3'd0, 3'd1, 3'd0, 3'd0};

// ----------------------------------------------------------------------------
// Selection by CLUSTER
// ----------------------------------------------------------------------------
localparam integer AST_NUM_PORTS =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_PORTS :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_PORTS :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_PORTS : AST_ADC_PORTS;

localparam [8*AST_CFG_WORDS_W-1:0] AST_PORT_WORDS =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_WORDS :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_WORDS :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_WORDS : AST_ADC_WORDS;

localparam [8*AST_CFG_CMUX_W-1:0] AST_PORT_CMUX =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_CMUX :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_CMUX :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_CMUX : AST_ADC_CMUX;

localparam [8*AST_CFG_WIDTH_W-1:0] AST_PORT_WIDTH =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_WIDTH :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_WIDTH :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_WIDTH : AST_ADC_WIDTH;

localparam [8*AST_CFG_LAT_W-1:0] AST_PORT_LAT =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_LAT :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_LAT :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_LAT : AST_ADC_LAT;

localparam [8*AST_CFG_GROUP_W-1:0] AST_PORT_GROUP =
    (CLUSTER == AST_CLUSTER_FFT) ? AST_FFT_GROUP :
    (CLUSTER == AST_CLUSTER_TCM) ? AST_TCM_GROUP :
    (CLUSTER == AST_CLUSTER_DMA) ? AST_DMA_GROUP : AST_ADC_GROUP;
