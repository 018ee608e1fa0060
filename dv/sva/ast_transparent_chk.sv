// ============================================================================
// ast_transparent_chk.sv : transparent engine assertions
// ============================================================================

module ast_transparent_chk (
    clk,
    rst_n,
    tr_go,
    state,
    slice_log2,
    slice_base,
    grp_lat,
    width_mask,
    cap_data_cs,
    tr_valid_is,
    tr_read_is,
    tr_addr_is,
    tr_wdata_is,
    tag_predict_is,
    tr_busy,
    tr_end,
    tr_fail_ks,
    read_index,
    write_index,
    cur_has_write
);

  `include "ast_defs.vh"

  localparam integer MAX_SLICE = 256;
  localparam integer INDEX_W = 9;
  localparam integer LAG = 8;
  localparam integer TAP_MAX = 6;

  input logic clk;
  input logic rst_n;
  input logic tr_go;
  input logic [1:0] state;
  input logic [3:0] slice_log2;
  input logic [AST_ADDR_W-1:0] slice_base;
  input logic [AST_LAT_W-1:0] grp_lat;
  input logic [AST_DATA_W-1:0] width_mask;
  input logic [AST_DATA_W-1:0] cap_data_cs;
  input logic tr_valid_is;
  input logic tr_read_is;
  input logic [AST_ADDR_W-1:0] tr_addr_is;
  input logic [AST_DATA_W-1:0] tr_wdata_is;
  input logic tag_predict_is;
  input logic tr_busy;
  input logic tr_end;
  input logic tr_fail_ks;
  input logic [INDEX_W-1:0] read_index;
  input logic [INDEX_W-1:0] write_index;
  input logic cur_has_write;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [AST_ADDR_W-1:0] slice_mask = (AST_ADDR_W'(1) << slice_log2) - 1'b1;

  // ==========================================================================
  // Issue
  // ==========================================================================
  // one op per cycle from the cycle after the grant to the last op
  a_issue_every_cycle :
  assert property (tr_busy && state != 2'd3 |=> tr_valid_is);

  a_no_issue_idle :
  assert property (!tr_busy && !$past(tr_busy) |-> !tr_valid_is);

  a_in_slice :
  assert property (tr_valid_is |-> (tr_addr_is & ~slice_mask) == (slice_base & ~slice_mask));

  // a write trails its read by the lag, never more
  a_lag_bound :
  assert property (state == 2'd2 && cur_has_write |-> read_index - write_index <= LAG);

  a_end_pulse :
  assert property (tr_end |=> !tr_end && !tr_busy);

  a_go_when_idle :
  assert property (tr_go |-> !tr_busy);

  // ==========================================================================
  // Content restore
  // ==========================================================================
  // The prediction pass reads the whole slice before any write, so its data
  // is the original content. A run without a signature mismatch must leave
  // the last value written to every address equal to that content.
  logic [AST_DATA_W-1:0] original[MAX_SLICE];
  logic [AST_DATA_W-1:0] written[MAX_SLICE];
  logic [MAX_SLICE-1:0] seen;
  logic [MAX_SLICE-1:0] touched;
  logic [TAP_MAX*(AST_ADDR_W+2)-1:0] read_pipe;
  logic mismatch_seen;
  logic restore_ok;

  wire [AST_ADDR_W+1:0] read_tag_cs = read_pipe[(grp_lat+1)*(AST_ADDR_W+2)+:AST_ADDR_W+2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe     <= '0;
      seen          <= '0;
      touched       <= '0;
      mismatch_seen <= 1'b0;
    end else begin
      read_pipe <= {
        read_pipe[0+:(TAP_MAX-1)*(AST_ADDR_W+2)],
        tr_valid_is && tr_read_is,
        tag_predict_is,
        tr_addr_is & slice_mask
      };
      if (tr_go) begin
        seen          <= '0;
        touched       <= '0;
        mismatch_seen <= 1'b0;
      end
      if (tr_fail_ks) mismatch_seen <= 1'b1;

      // read_pipe slot k holds the op of I + k + 1, data is at I + 2 + Lg
      if (read_tag_cs[AST_ADDR_W+1] && read_tag_cs[AST_ADDR_W]) begin
        original[read_tag_cs[AST_ADDR_W-1:0]] <= cap_data_cs & width_mask;
        seen[read_tag_cs[AST_ADDR_W-1:0]]     <= 1'b1;
      end
      if (tr_valid_is && !tr_read_is) begin
        written[tr_addr_is&slice_mask] <= tr_wdata_is & width_mask;
        touched[tr_addr_is&slice_mask] <= 1'b1;
      end
    end
  end

  always_comb begin
    restore_ok = 1'b1;
    for (int a = 0; a < MAX_SLICE; a++) begin
      if (a <= slice_mask && (!seen[a] || (touched[a] && written[a] != original[a])))
        restore_ok = 1'b0;
    end
  end

  a_restore :
  assert property (tr_end && !mismatch_seen && !tr_fail_ks |-> restore_ok);

endmodule
