// ============================================================================
// ast_collar.v : per-port test multiplexer and read capture
// ============================================================================

module ast_collar #(
    parameter integer WIDTH     = 72,
    parameter integer LAT       = 1,
    parameter integer GROUP_LAT = 1
) (
    clk,
    rst_n,
    test_mode,
    op_valid_is,
    op_read_is,
    op_sel_is,
    addr_is,
    wdata_is,
    wmask_is,
    func_req,
    func_we,
    func_addr,
    func_wdata,
    func_wmask,
    func_rdata,
    mem_req,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_wmask,
    mem_rdata,
    cap_data_cs,
    blocked
);

  `include "ast_defs.vh"

  // bits below the port width
  localparam [AST_DATA_W-1:0] WIDTH_MASK = (WIDTH >= AST_DATA_W) ?
      {AST_DATA_W{1'b1}} : ({AST_DATA_W{1'b1}} >> (AST_DATA_W - WIDTH));

  // capture stages behind the first one
  localparam integer ALIGN_STAGES = GROUP_LAT - LAT;

  input wire clk;
  input wire rst_n;
  input wire test_mode;

  input wire op_valid_is;
  input wire op_read_is;
  input wire op_sel_is;
  input wire [AST_ADDR_W-1:0] addr_is;
  input wire [AST_DATA_W-1:0] wdata_is;
  input wire [AST_DATA_W-1:0] wmask_is;

  input wire func_req;
  input wire func_we;
  input wire [AST_ADDR_W-1:0] func_addr;
  input wire [AST_DATA_W-1:0] func_wdata;
  input wire [AST_DATA_W-1:0] func_wmask;
  output wire [AST_DATA_W-1:0] func_rdata;

  output wire mem_req;
  output wire mem_we;
  output wire [AST_ADDR_W-1:0] mem_addr;
  output wire [AST_DATA_W-1:0] mem_wdata;
  output wire [AST_DATA_W-1:0] mem_wmask;
  input wire [AST_DATA_W-1:0] mem_rdata;

  output wire [AST_DATA_W-1:0] cap_data_cs;
  output reg blocked;

  // ==========================================================================
  // Mode select
  // ==========================================================================
  reg test_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_sel_q <= 1'b0;
    end else begin
      test_sel_q <= test_mode;
    end
  end

  // ==========================================================================
  // Stage M
  // ==========================================================================
  reg req_ms;
  reg we_ms;
  reg [AST_ADDR_W-1:0] addr_ms;
  reg [AST_DATA_W-1:0] wdata_ms;
  reg [AST_DATA_W-1:0] wmask_ms;

  wire op_hit_is = op_valid_is & op_sel_is;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ms   <= 1'b0;
      we_ms    <= 1'b0;
      addr_ms  <= {AST_ADDR_W{1'b0}};
      wdata_ms <= {AST_DATA_W{1'b0}};
      wmask_ms <= {AST_DATA_W{1'b0}};
    end else begin
      req_ms <= op_hit_is;
      if (op_hit_is) begin
        we_ms    <= ~op_read_is;
        addr_ms  <= addr_is;
        wdata_ms <= wdata_is & WIDTH_MASK;
        wmask_ms <= wmask_is & WIDTH_MASK;
      end
    end
  end

  // ==========================================================================
  // Pin multiplexer
  // ==========================================================================
  assign mem_req    = test_sel_q ? req_ms : func_req;
  assign mem_we     = test_sel_q ? we_ms : func_we;
  assign mem_addr   = test_sel_q ? addr_ms : func_addr;
  assign mem_wdata  = test_sel_q ? wdata_ms : func_wdata;
  assign mem_wmask  = test_sel_q ? wmask_ms : func_wmask;
  assign func_rdata = mem_rdata;

  // ==========================================================================
  // Blocked functional access
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= 1'b0;
    end else begin
      blocked <= test_sel_q & func_req;
    end
  end

  // ==========================================================================
  // Read tracking
  // ==========================================================================
  // read_pipe[k] is set k cycles after the SRAM sampled a test read
  reg     [LAT-1:0] read_pipe;
  wire              read_ms = req_ms & ~we_ms & test_sel_q;
  integer           tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= {LAT{1'b0}};
    end else begin
      read_pipe[0] <= read_ms;
      for (tap = 1; tap < LAT; tap = tap + 1) begin
        read_pipe[tap] <= read_pipe[tap-1];
      end
    end
  end

  // ==========================================================================
  // Capture and latency alignment
  // ==========================================================================
  reg [AST_DATA_W-1:0] capture_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= {AST_DATA_W{1'b0}};
    end else if (read_pipe[LAT-1]) begin
      capture_q <= mem_rdata & WIDTH_MASK;
    end
  end

  generate
    if (ALIGN_STAGES == 0) begin : g_aligned
      assign cap_data_cs = capture_q;
    end else begin : g_delay
      localparam integer ALIGN_W = ALIGN_STAGES * AST_DATA_W;
      reg [ALIGN_W-1:0] align_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          align_q <= {ALIGN_W{1'b0}};
        end else begin
          align_q[0+:AST_DATA_W] <= capture_q;
          for (tap = 1; tap < ALIGN_STAGES; tap = tap + 1) begin
            align_q[tap*AST_DATA_W+:AST_DATA_W] <= align_q[(tap-1)*AST_DATA_W+:AST_DATA_W];
          end
        end
      end

      assign cap_data_cs = align_q[ALIGN_W-1-:AST_DATA_W];
    end
  endgenerate

endmodule
