// ============================================================================
// tb_misr.sv : MISR steps against polynomial arithmetic
// ============================================================================

module tb_misr;

  localparam int W = 72;
  localparam int RANDOM_STEPS = 20000;
  localparam int CHAIN_LEN = 300;

  // x^72 + x^66 + x^25 + x^19 + 1 with the x^72 term
  localparam logic [W:0] FULL_POLY = (73'd1 << 72) | (73'd1 << 66) | (73'd1 << 25) |
      (73'd1 << 19) | 73'd1;

  logic [W-1:0] state;
  logic [W-1:0] data;
  logic [W-1:0] forward;
  logic [W-1:0] inverse;

  ast_misr dut (
      .state  (state),
      .data   (data),
      .forward(forward),
      .inverse(inverse)
  );

  int errors = 0;
  int checks = 0;

  // ==========================================================================
  // Reference: multiply by x modulo the polynomial, then add the data
  // ==========================================================================
  function automatic logic [W-1:0] ref_forward(input logic [W-1:0] s, input logic [W-1:0] d);
    logic [W:0] product;
    product = {s, 1'b0};
    if (product[W]) product = product ^ FULL_POLY;
    return product[W-1:0] ^ d;
  endfunction

  function automatic logic [W-1:0] random_word();
    return {$urandom, $urandom, $urandom} & {W{1'b1}};
  endfunction

  task automatic check(input string what, input logic [W-1:0] got, input logic [W-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $error("%s: got %018h, expected %018h", what, got, want);
    end
  endtask

  logic [W-1:0] start;
  logic [W-1:0] after;
  logic [W-1:0] chain_data  [CHAIN_LEN];
  logic [W-1:0] chain_state;

  initial begin
    // corner words first, then random ones
    for (int i = 0; i < RANDOM_STEPS; i++) begin
      case (i)
        0: begin
          state = '0;
          data  = '0;
        end
        1: begin
          state = {1'b1, {(W - 1) {1'b0}}};
          data  = '0;
        end
        2: begin
          state = '1;
          data  = '1;
        end
        3: begin
          state = 72'd1;
          data  = {1'b1, {(W - 1) {1'b0}}};
        end
        default: begin
          state = random_word();
          data  = random_word();
        end
      endcase
      start = state;
      #1;
      check($sformatf("forward %0d", i), forward, ref_forward(start, data));

      // forward then inverse with the same word
      after = forward;
      state = after;
      #1;
      check($sformatf("inverse of forward %0d", i), inverse, start);

      // inverse then forward
      state = start;
      #1;
      after = inverse;
      state = after;
      #1;
      check($sformatf("forward of inverse %0d", i), forward, start);
    end

    // a down element undoes an up element word by word
    for (int round = 0; round < 20; round++) begin
      chain_state = '0;
      for (int k = 0; k < CHAIN_LEN; k++) begin
        chain_data[k] = random_word();
        chain_state   = ref_forward(chain_state, chain_data[k]);
      end
      state = chain_state;
      for (int k = CHAIN_LEN - 1; k >= 0; k--) begin
        data = chain_data[k];
        #1;
        state = inverse;
      end
      #1;
      check($sformatf("chain %0d back to zero", round), state, '0);
    end

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
