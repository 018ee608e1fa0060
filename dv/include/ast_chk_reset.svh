// ============================================================================
// ast_chk_reset.svh : reset guard of the bound checkers
// ============================================================================

// A simulation that starts with rst_n already low gives no reset edge, so
// the checks wait for the first clock edge seen in reset.
logic reset_seen;

initial reset_seen = 1'b0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) reset_seen <= 1'b1;
end

default disable iff (!rst_n || !reset_seen);

// Checks that look back a cycle start one edge after the reset release,
// because the attempt at the release edge sees inputs of the reset cycle.
logic live_q;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) live_q <= 1'b0;
  else live_q <= 1'b1;
end
