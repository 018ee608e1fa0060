// ============================================================================
// fv_stc_start.sv : formal harness, start low time and fresh grant
// ============================================================================

module fv_stc_start #(
    parameter integer CONFIG = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [ 7:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire        por_go,
    input wire [15:0] eng_done,
    input wire [15:0] eng_pass,
    input wire        sys_hold_ack
);

  `include "ast_stc_defs.vh"
  `include "ast_stc_cfg.vh"
  `include "fv_stc_env.svh"

  // ==========================================================================
  // Start history
  // ==========================================================================
  reg  [NE-1:0] start_q;
  reg           req_q;
  reg           grant_q;
  wire [NE-1:0] rises = eng_start & ~start_q;

  always @(posedge clk or negedge pready) begin
    if (!pready) begin
      start_q <= {NE{1'b0}};
      req_q   <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      start_q <= eng_start;
      req_q   <= sys_hold_req;
      grant_q <= sys_hold_req && (grant_q || a_rise);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  for (genvar j = 0; j < NE; j++) begin : g_port
    wire      go = u_stc.g_engine[j].u_engine.go;
    reg       go_q;
    reg [6:0] low_q;

    // cycles in which the start has been low, up to 127
    always @(posedge clk or negedge pready) begin
      if (!pready) begin
        go_q  <= 1'b0;
        low_q <= 7'h7F;
      end else begin
        go_q  <= go;
        low_q <= eng_start[j] ? 7'd0 : ((low_q == 7'h7F) ? low_q : low_q + 7'd1);
      end
    end

    always @(posedge clk) begin
      if (live && rises[j]) begin
        // start low at least G cycles between two runs
        assert (low_q >= G);

        // a start rises only at a step start edge
        assert (go_q);
      end
    end
  end

  always @(posedge clk) begin
    if (live) begin
      // all starts of a step rise at one edge, when every start is low
      if (rises != {NE{1'b0}}) assert (start_q == {NE{1'b0}});

      // a field start needs an acknowledge rise seen after the request rose
      if (rises != {NE{1'b0}} && sys_release) assert (grant_q && sys_hold_req);

      // the request rises only while the acknowledge is seen low
      if (sys_hold_req && !req_q) assert (!ack_prev_q);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (live) begin
      cover (rises == {NE{1'b1}} && !sys_release);
      cover (rises == {NE{1'b1}} && sys_release);
    end
  end

endmodule
