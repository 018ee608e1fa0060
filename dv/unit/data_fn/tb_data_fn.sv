// ============================================================================
// tb_data_fn.sv : data and random functions against a reference model
// ============================================================================

module tb_data_fn;

  `include "ast_defs.vh"
  `include "ast_ca_rules.vh"

  // ==========================================================================
  // Designs under test
  // ==========================================================================
  logic [     AST_ADDR_W-1:0] addr;
  logic [AST_CMUX_LOG2_W-1:0] cmux_log2;
  logic [   AST_ENT_BG_W-1:0] bg;
  logic [                1:0] cls;
  logic                       pa;
  logic                       pb;
  logic                       inv;
  logic                       rnd_in;
  logic [     AST_DATA_W-1:0] mask;
  logic [     AST_ADDR_W-1:0] seed;
  logic [     AST_DATA_W-1:0] data;
  logic [     AST_DATA_W-1:0] class_a;
  logic                       rnd;
  logic                       gen_rnd;
  logic [     AST_DATA_W-1:0] gen_wdata;
  logic [     AST_DATA_W-1:0] gen_wmask;

  ast_data_fn u_data_fn (
      .addr     (addr),
      .cmux_log2(cmux_log2),
      .bg       (bg),
      .cls      (cls),
      .pa       (pa),
      .pb       (pb),
      .inv      (inv),
      .rnd      (rnd_in),
      .mask     (mask),
      .data     (data),
      .class_a  (class_a)
  );

  ast_rnd_fn u_rnd_fn (
      .addr(addr),
      .seed(seed),
      .rnd (rnd)
  );

  ast_data_gen u_data_gen (
      .addr_is  (addr),
      .bg       (bg),
      .cls      (cls),
      .pa       (pa),
      .pb       (pb),
      .inv      (inv),
      .cmux_log2(cmux_log2),
      .mask     (mask),
      .seed     (seed),
      .rnd_is   (gen_rnd),
      .wdata_is (gen_wdata),
      .wmask_is (gen_wmask)
  );

  // ==========================================================================
  // Reference model of the data rules
  // ==========================================================================
  function automatic bit ref_rnd(int address, int seed_value);
    int rule = ast_ca_rule(5'd16);
    int cells = (address ^ seed_value) & 16'hffff;
    bit parity = 1'b0;
    for (int m = 0; m < 16; m++) begin
      bit left = (m > 0) ? cells[m-1] : 1'b0;
      bit right = (m < 15) ? cells[m+1] : 1'b0;
      parity ^= (left ^ right ^ (rule[m] & cells[m])) & cells[(m+5)%16];
    end
    return parity;
  endfunction

  function automatic bit ref_class_a(int class_code, int j, logic [AST_DATA_W-1:0] mask_value);
    case (class_code)
      0: return 1'b1;
      1: return (j % 2 == 0);
      2: return (j % 2 == 1);
      default: return mask_value[j];
    endcase
  endfunction

  function automatic bit ref_data_bit(int address, int col_bits, int bg_code, int class_code,
                                      bit pa_value, bit pb_value, bit inv_value, bit rnd_value,
                                      logic [AST_DATA_W-1:0] mask_value, int j);
    int cols = 1 << col_bits;
    int row = address / cols;
    int col = address % cols;
    int phys_col = j * cols + col;
    bit background;
    case (bg_code)
      0: background = 1'b0;
      1: background = (row + phys_col) % 2;
      2: background = row % 2;
      3: background = phys_col % 2;
      default: background = rnd_value;
    endcase
    return background ^ (ref_class_a(
        class_code, j, mask_value
    ) ? pa_value : pb_value) ^ (inv_value & rnd_value);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;
  int checks = 0;
  logic [AST_ADDR_W-1:0] seed_list[2] = '{16'h0001, 16'hb5e3};

  task automatic check_bit(string what, bit got, bit want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $error("%s: got %0b, expected %0b", what, got, want);
    end
  endtask

  task automatic check_word();
    bit want_rnd = ref_rnd(addr, seed);
    check_bit($sformatf("rnd addr %h seed %h", addr, seed), rnd, want_rnd);
    check_bit($sformatf("data_gen rnd addr %h", addr), gen_rnd, want_rnd);
    for (int j = 0; j < AST_DATA_W; j++) begin
      bit want_a = ref_class_a(cls, j, mask);
      bit want_fn = ref_data_bit(addr, cmux_log2, bg, cls, pa, pb, inv, rnd_in, mask, j);
      bit want_gen = ref_data_bit(addr, cmux_log2, bg, cls, pa, pb, inv, want_rnd, mask, j);
      string where = $sformatf(
          "addr %h k %0d bg %0d cls %0d pa %0b pb %0b inv %0b bit %0d",
          addr,
          cmux_log2,
          bg,
          cls,
          pa,
          pb,
          inv,
          j
      );
      check_bit({"class_a ", where}, class_a[j], want_a);
      check_bit({"data ", where}, data[j], want_fn);
      check_bit({"wmask ", where}, gen_wmask[j], want_a);
      check_bit({"wdata ", where}, gen_wdata[j], want_gen);
    end
  endtask

  initial begin
    // every background, class and polarity set, random words
    for (int k = 0; k <= 5; k++) begin
      for (int b = 0; b <= 4; b++) begin
        for (int c = 0; c <= 3; c++) begin
          for (int p = 0; p < 16; p++) begin
            repeat (24) begin
              cmux_log2 = k[2:0];
              bg = b[2:0];
              cls = c[1:0];
              {rnd_in, inv, pb, pa} = p[3:0];
              addr = 16'($urandom);
              seed = 16'($urandom);
              mask = {$urandom, $urandom, $urandom};
              #1;
              check_word();
            end
          end
        end
      end
    end

    // random bit over every address for two seeds
    foreach (seed_list[s]) begin
      seed = seed_list[s];
      for (int a = 0; a < 65536; a++) begin
        addr = a[15:0];
        #1;
        check_bit($sformatf("rnd addr %h seed %h", addr, seed), rnd, ref_rnd(a, seed));
      end
    end

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    if (errors != 0) $fatal(1, "data function test failed");
    $finish;
  end

endmodule
