// ============================================================================
// ast_transparent_chk.sv : transparent engine assertions
// ============================================================================

module ast_transparent_chk (
    clk,
    rst_n,
    tr_go,
    cfg_order,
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
    tr_mismatch,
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
  input logic [AST_ORDER_DEPTH*AST_ENTRY_BITS-1:0] cfg_order;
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
  input logic tr_mismatch;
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
  logic [TAP_MAX*(AST_DATA_W+1)-1:0] expect_pipe;
  logic mismatch_seen;
  logic reads_consistent;
  logic restore_ok;

  wire [AST_ADDR_W+1:0] read_tag_cs = read_pipe[(grp_lat+1)*(AST_ADDR_W+2)+:AST_ADDR_W+2];
  wire [AST_DATA_W:0] expect_cs = expect_pipe[(grp_lat+1)*(AST_DATA_W+1)+:AST_DATA_W+1];
  wire [AST_ADDR_W-1:0] issue_offset = tr_addr_is & slice_mask;
  wire [AST_ADDR_W-1:0] capture_offset = read_tag_cs[AST_ADDR_W-1:0];
  wire element_capture = read_tag_cs[AST_ADDR_W+1] && !read_tag_cs[AST_ADDR_W];

  // a fault-free memory returns the last write, or the predicted content
  wire [AST_DATA_W-1:0] fault_free_data =
      expect_cs[AST_DATA_W] ? expect_cs[AST_DATA_W-1:0] : original[capture_offset];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe        <= '0;
      expect_pipe      <= '0;
      seen             <= '0;
      touched          <= '0;
      mismatch_seen    <= 1'b0;
      reads_consistent <= 1'b1;
    end else begin
      read_pipe <= {
        read_pipe[0+:(TAP_MAX-1)*(AST_ADDR_W+2)],
        tr_valid_is && tr_read_is,
        tag_predict_is,
        issue_offset
      };
      expect_pipe <= {
        expect_pipe[0+:(TAP_MAX-1)*(AST_DATA_W+1)], touched[issue_offset], written[issue_offset]
      };
      if (tr_go) begin
        seen             <= '0;
        touched          <= '0;
        mismatch_seen    <= 1'b0;
        reads_consistent <= 1'b1;
      end
      if (tr_fail_ks) mismatch_seen <= 1'b1;
      if (element_capture && (!seen[capture_offset] ||
                              (cap_data_cs & width_mask) != fault_free_data))
        reads_consistent <= 1'b0;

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

  // Every read of the run returned what a fault-free memory holds, so no
  // signature may differ.
  a_clean_run_passes :
  assert property (tr_end && reads_consistent |-> !mismatch_seen && !tr_fail_ks);

  a_mismatch_status :
  assert property (tr_fail_ks |-> tr_mismatch);

  // ==========================================================================
  // Run length
  // ==========================================================================
  // The release edge is g + (k+1)*S + Lg + 4, with k the ops per address of
  // the program. Op counts are those of the element ROM table.
  localparam integer ELAPSED_W = 16;
  localparam integer OPS_W = 6;

  function automatic logic [OPS_W-1:0] element_ops(input logic [AST_ENT_ELEM_W-1:0] index);
    case (index)
      5'd0, 5'd1, 5'd2, 5'd3: return OPS_W'(1);
      5'd4, 5'd5: return OPS_W'(2);
      5'd6, 5'd7, 5'd9, 5'd11: return OPS_W'(3);
      5'd8, 5'd10: return OPS_W'(4);
      5'd12: return OPS_W'(6);
      5'd13, 5'd14: return OPS_W'(5);
      5'd15, 5'd16, 5'd17, 5'd18, 5'd19, 5'd20: return OPS_W'(2);
      default: return OPS_W'(0);
    endcase
  endfunction

  logic [OPS_W-1:0] program_ops;
  logic program_fits;

  // ops per address up to the first END, and whether the program is of
  // transparent form as far as the run length depends on it
  always_comb begin
    logic ended;
    logic [AST_ENTRY_BITS-1:0] entry;
    logic [OPS_W-1:0] ops;
    program_ops  = '0;
    program_fits = 1'b1;
    ended        = 1'b0;
    for (int n = 0; n < AST_ORDER_DEPTH; n++) begin
      entry = cfg_order[n*AST_ENTRY_BITS+:AST_ENTRY_BITS];
      ops   = element_ops(entry[AST_ENT_ELEM_LSB+:AST_ENT_ELEM_W]);
      if (!ended) begin
        if (entry[AST_ENT_KIND_LSB+:2] == AST_KIND_END) begin
          ended = 1'b1;
        end else if (entry[AST_ENT_KIND_LSB+:2] != AST_KIND_ELEMENT) begin
          program_fits = 1'b0;
          ended = 1'b1;
        end else begin
          program_ops = program_ops + ops;
          if (ops == OPS_W'(0) || ops > OPS_W'(2)) program_fits = 1'b0;
        end
      end
    end
  end

  logic run_timed;
  logic [ELAPSED_W-1:0] run_elapsed;
  logic [ELAPSED_W-1:0] run_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_timed   <= 1'b0;
      run_elapsed <= '0;
      run_window  <= '0;
    end else if (tr_go && !tr_busy) begin
      run_timed <= program_fits;
      run_elapsed <= ELAPSED_W'(1);
      run_window  <= ((ELAPSED_W'(program_ops) + 1'b1) << slice_log2) + ELAPSED_W'(grp_lat) +
          ELAPSED_W'(4);
    end else if (tr_busy && run_elapsed != '1) begin
      run_elapsed <= run_elapsed + 1'b1;
    end
  end

  a_release_edge :
  assert property (tr_end && run_timed |-> run_elapsed == run_window);

  a_run_bounded :
  assert property (tr_busy && run_timed |-> run_elapsed <= run_window);

  c_timed_run :
  cover property (tr_end && run_timed);

  int timed_runs = 0;
  int clean_runs = 0;

  always @(posedge clk) begin
    if (rst_n && tr_end && run_timed) timed_runs++;
    if (rst_n && tr_end && reads_consistent) clean_runs++;
  end

  final
    $display(
        "ast_transparent_chk: %0d runs timed, %0d runs with fault-free reads",
        timed_runs,
        clean_runs
    );

endmodule

bind ast_transparent ast_transparent_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tr_go         (tr_go),
    .cfg_order     (cfg_order),
    .state         (state),
    .slice_log2    (slice_log2),
    .slice_base    (slice_base),
    .grp_lat       (grp_lat),
    .width_mask    (width_mask),
    .cap_data_cs   (cap_data_cs),
    .tr_valid_is   (tr_valid_is),
    .tr_read_is    (tr_read_is),
    .tr_addr_is    (tr_addr_is),
    .tr_wdata_is   (tr_wdata_is),
    .tr_mismatch   (tr_mismatch),
    .tag_predict_is(tag_predict_is),
    .tr_busy       (tr_busy),
    .tr_end        (tr_end),
    .tr_fail_ks    (tr_fail_ks),
    .read_index    (read_index),
    .write_index   (write_index),
    .cur_has_write (cur_has_write)
);
