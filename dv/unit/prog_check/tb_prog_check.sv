// ============================================================================
// tb_prog_check.sv : program check and element ROM unit test
// ============================================================================

module tb_prog_check;

  localparam integer CLUSTER = 4;
  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"

  // --------------------------------------------------------------------------
  // Entry encoders
  // --------------------------------------------------------------------------
  function automatic [31:0] element(input int idx, input int down = 0, input int ord = 0,
                                    input int bg = 0, input int inv = 0);
    return (32'(idx) & 32'h1F) | (32'(down) << 5) | (32'(inv) << 6) | (32'(ord) << 8) |
        (32'(bg) << 12);
  endfunction

  function automatic [31:0] loop_entry(input int level, input int target);
    return 32'h4000_0000 | 32'(level) | (32'(target) << 4);
  endfunction

  function automatic [31:0] pause_entry(input int sel);
    return 32'h8000_0000 | 32'(sel);
  endfunction

  localparam [31:0] END = 32'hC000_0000;

  // --------------------------------------------------------------------------
  // Devices under test: eight-port mixed geometry and one-port geometry
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [511:0] order;
  logic [2:0] loop0_first;
  logic [3:0] loop0_count;
  logic [4:0] loop1_first;
  logic [4:0] loop1_count;
  logic [31:0] pause0;
  logic [31:0] pause1;
  logic [7:0] port_en;
  logic [3:0] err_base;
  logic rerun_ok;
  logic transp_ok;
  logic [3:0] err_one;
  logic rerun_one;
  logic transp_one;

  ast_prog_check #(
      .NUM_PORTS (AST_MIX8_PORTS),
      .PORT_WORDS(AST_MIX8_WORDS),
      .PORT_CMUX (AST_MIX8_CMUX),
      .PORT_GROUP(AST_MIX8_GROUP)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (order),
      .loop0_first(loop0_first),
      .loop0_count(loop0_count),
      .loop1_first(loop1_first),
      .loop1_count(loop1_count),
      .pause0     (pause0),
      .pause1     (pause1),
      .port_en    (port_en),
      .tr_port    (3'd0),
      .tr_size    (3'd0),
      .tr_base    (16'd0),
      .err_base   (err_base),
      .rerun_ok   (rerun_ok),
      .transp_ok  (transp_ok)
  );

  ast_prog_check #(
      .NUM_PORTS (AST_A4_PORTS),
      .PORT_WORDS(AST_A4_WORDS),
      .PORT_CMUX (AST_A4_CMUX),
      .PORT_GROUP(AST_A4_GROUP)
  ) u_dut_one (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (order),
      .loop0_first(loop0_first),
      .loop0_count(loop0_count),
      .loop1_first(loop1_first),
      .loop1_count(loop1_count),
      .pause0     (pause0),
      .pause1     (pause1),
      .port_en    (port_en),
      .tr_port    (3'd0),
      .tr_size    (3'd0),
      .tr_base    (16'd0),
      .err_base   (err_one),
      .rerun_ok   (rerun_one),
      .transp_ok  (transp_one)
  );

  // eight words in four rows, address width 3
  logic [3:0] err_eight;
  logic rerun_eight;
  logic transp_eight;

  ast_prog_check #(
      .NUM_PORTS (AST_TR8_PORTS),
      .PORT_WORDS(AST_TR8_WORDS),
      .PORT_CMUX (AST_TR8_CMUX),
      .PORT_GROUP(AST_TR8_GROUP)
  ) u_dut_eight (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (order),
      .loop0_first(loop0_first),
      .loop0_count(loop0_count),
      .loop1_first(loop1_first),
      .loop1_count(loop1_count),
      .pause0     (pause0),
      .pause1     (pause1),
      .port_en    (port_en),
      .tr_port    (3'd0),
      .tr_size    (3'd0),
      .tr_base    (16'd0),
      .err_base   (err_eight),
      .rerun_ok   (rerun_eight),
      .transp_ok  (transp_eight)
  );

  int errors = 0;
  int checks = 0;

  // --------------------------------------------------------------------------
  // Configuration helpers
  // --------------------------------------------------------------------------
  task automatic reset_config();
    // power-on program: March C-, linear, solid
    order = {16{END}};
    order[0*32+:32] = 32'h0000_0000;
    order[1*32+:32] = 32'h0000_0004;
    order[2*32+:32] = 32'h0000_0005;
    order[3*32+:32] = 32'h0000_0024;
    order[4*32+:32] = 32'h0000_0025;
    order[5*32+:32] = 32'h0000_0002;
    loop0_first = 3'd0;
    loop0_count = 4'd1;
    loop1_first = 5'd0;
    loop1_count = 5'd1;
    pause0 = 32'd1;
    pause1 = 32'd1;
    port_en = 8'hFF;
  endtask

  task automatic set_program(input logic [31:0] entries[$]);
    order = {16{END}};
    foreach (entries[n]) order[n*32+:32] = entries[n];
  endtask

  // The check of new inputs is complete after the second rising edge that
  // samples them.
  task automatic settle();
    repeat (2) @(posedge clk);
    #1;
  endtask

  task automatic expect_code(input string name, input int code, input int rerun = -1,
                             input int transp = -1);
    settle();
    checks++;
    if (err_base !== 4'(code)) begin
      errors++;
      $error("%s: err_base %0d, expected %0d", name, err_base, code);
    end
    if (rerun >= 0 && rerun_ok !== 1'(rerun)) begin
      errors++;
      $error("%s: rerun_ok %0b, expected %0d", name, rerun_ok, rerun);
    end
    if (transp >= 0 && transp_ok !== 1'(transp)) begin
      errors++;
      $error("%s: transp_ok %0b, expected %0d", name, transp_ok, transp);
    end
  endtask

  task automatic expect_code_eight(input string name, input int code);
    settle();
    checks++;
    if (err_eight !== 4'(code)) begin
      errors++;
      $error("%s on eight words: err_base %0d, expected %0d", name, err_eight, code);
    end
  endtask

  // --------------------------------------------------------------------------
  // Element ROM reference in march notation
  // --------------------------------------------------------------------------
  string march[21] = '{
      "w0",
      "w1",
      "r0",
      "r1",
      "r0 w1",
      "r1 w0",
      "r0 w1 r1",
      "r1 w0 r0",
      "r0 w1 w0 w1",
      "r1 w0 w1",
      "r1 w0 w1 w0",
      "r0 w1 w0",
      "r0 w1 r1 w0 r0 w1",
      "r0 r0 w0 r0 w1",
      "r1 r1 w1 r1 w0",
      "w1e r(e1o0)",
      "w1o r1",
      "w0e r(e0o1)",
      "w0o r0",
      "wm1 r(m1u0)",
      "wm0 r0"
  };

  // op as {RD, CLS, PA, PB, PB_MATTERS}
  function automatic logic [5:0] parse_op(input string token);
    logic rd;
    logic [1:0] cls;
    logic pa;
    logic pb;
    logic pb_used;
    rd = (token[0] == "r");
    pb = 1'b0;
    pb_used = 1'b0;
    if (token.len() == 2) begin
      cls = AST_CLS_ALL;
      pa  = (token[1] == "1");
    end else if (token[0] == "w") begin
      pa  = (token[1] == "1");
      cls = (token[2] == "e") ? AST_CLS_EVEN : (token[2] == "o") ? AST_CLS_ODD : AST_CLS_MASK;
      if (token[1] == "m") begin
        pa  = (token[2] == "1");
        cls = AST_CLS_MASK;
      end
    end else begin
      // r(XaYb): class A named first
      cls = (token[2] == "e") ? AST_CLS_EVEN : (token[2] == "o") ? AST_CLS_ODD : AST_CLS_MASK;
      pa = (token[3] == "1");
      pb = (token[5] == "1");
      pb_used = 1'b1;
    end
    return {rd, cls, pa, pb, pb_used};
  endfunction

  logic [ 4:0] rom_index;
  logic [32:0] rom_element;

  ast_element_rom u_rom (
      .index  (rom_index),
      .element(rom_element)
  );

  task automatic check_rom();
    string tokens[$];
    string text;
    string token;
    logic [5:0] expected;
    logic [4:0] got;
    for (int index = 0; index < 32; index++) begin
      rom_index = 5'(index);
      #1;
      tokens.delete();
      if (index < 21) begin
        text  = {march[index], " "};
        token = "";
        for (int c = 0; c < text.len(); c++) begin
          if (text[c] == " ") begin
            if (token.len() > 0) tokens.push_back(token);
            token = "";
          end else token = {token, string'(text[c])};
        end
      end
      checks++;
      if (rom_element[2:0] !== 3'(tokens.size())) begin
        errors++;
        $error("ROM %0d: op count %0d, expected %0d", index, rom_element[2:0], tokens.size());
      end
      for (int j = 0; j < 6; j++) begin
        got = rom_element[3+5*j+:5];
        if (j >= tokens.size()) begin
          if (got !== 5'd0) begin
            errors++;
            $error("ROM %0d op %0d: unused slot %b", index, j, got);
          end
        end else begin
          expected = parse_op(tokens[j]);
          if (got[4:1] !== expected[5:2] || (expected[0] && got[0] !== expected[1])) begin
            errors++;
            $error("ROM %0d op %0d (%s): %b", index, j, tokens[j], got);
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  task automatic expect_power_on(input string name);
    checks++;
    if (err_base !== AST_ERR_NONE || rerun_ok !== 1'b1 || transp_ok !== 1'b0 ||
        err_one !== AST_ERR_NONE || err_eight !== AST_ERR_NONE) begin
      errors++;
      $error("%s: err_base %0d %0d %0d, rerun_ok %b, transp_ok %b", name, err_base, err_one,
             err_eight, rerun_ok, transp_ok);
    end
  endtask

  initial begin
    // The registers of both stages reset to the check of the power-on
    // configuration, so the outputs keep it through the first edges.
    reset_config();
    @(posedge clk);
    #1;
    expect_power_on("in reset");
    check_rom();
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    expect_power_on("out of reset");
    @(posedge clk);
    #1;
    expect_power_on("first edge out of reset");
    @(posedge clk);
    #1;
    expect_power_on("second edge out of reset");

    // power-on program
    expect_code("power-on program", 0, 1, 0);
    checks++;
    if (err_one !== 4'd0) begin
      errors++;
      $error("power-on program on one port: %0d", err_one);
    end

    // PORTS
    reset_config();
    port_en = 8'h00;
    expect_code("no port enabled", AST_ERR_PORTS);
    port_en = 8'hFE;
    settle();
    checks++;
    if (err_one !== AST_ERR_PORTS) begin
      errors++;
      $error("only missing ports enabled: %0d", err_one);
    end

    // ENTRY
    reset_config();
    set_program('{element(0), element(21), END});
    expect_code("ROM index 21", AST_ERR_ENTRY);
    set_program('{element(0), element(2, 0, 6), END});
    expect_code("order 6", AST_ERR_ENTRY);
    set_program('{element(0), element(2, 0, 0, 5), END});
    expect_code("background 5", AST_ERR_ENTRY);
    set_program('{element(0), element(2, 0, 0, 6), END});
    expect_code("background 6", AST_ERR_ENTRY);
    set_program('{element(0), END, element(31, 0, 6, 6)});
    expect_code("bad entry after END", 0);

    // LOOP
    set_program('{element(0), element(2), loop_entry(0, 2), END});
    expect_code("target equals index", AST_ERR_LOOP);
    set_program('{element(0), pause_entry(0), element(2), loop_entry(0, 4), END});
    expect_code("target above index", AST_ERR_LOOP);
    set_program('{element(0), loop_entry(1, 1), element(2), END});
    expect_code("empty body", AST_ERR_LOOP);
    set_program('{element(0), loop_entry(0, 0), loop_entry(1, 1), END});
    expect_code("body of another LOOP alone", AST_ERR_LOOP);
    set_program('{element(0), element(4), element(5), loop_entry(0, 1), loop_entry(1, 2), END});
    expect_code("overlapping bodies", AST_ERR_LOOP);
    set_program('{element(0), element(4), loop_entry(0, 1), element(5), loop_entry(0, 0), END});
    expect_code("nested loops of one level", AST_ERR_LOOP);
    set_program('{element(0), element(4), loop_entry(0, 1), element(5), loop_entry(1, 0), END});
    loop0_count = 4'd3;
    loop1_count = 5'd2;
    expect_code("nested loops of two levels", 0);
    loop0_count = 4'd0;
    expect_code("LOOP0 COUNT 0", AST_ERR_LOOP);
    loop0_count = 4'd1;
    loop1_count = 5'd17;
    expect_code("LOOP1 COUNT 17", AST_ERR_LOOP);
    loop1_count = 5'd16;
    expect_code("LOOP1 COUNT 16", 0);
    set_program('{element(0), element(2, 0, 0, 7), loop_entry(0, 1), END});
    loop0_first = 3'd1;
    loop0_count = 4'd4;
    expect_code("background variable 1 to 4", 0);
    loop0_count = 4'd5;
    expect_code("background variable reaches 5", AST_ERR_LOOP);
    reset_config();
    set_program('{element(0), element(2, 0, 7), loop_entry(1, 1), END});
    loop1_first = 5'd3;
    loop1_count = 5'd4;
    expect_code("order variable reaches 6", AST_ERR_LOOP);

    // background variable outside the loop-0 body is FIRST only
    reset_config();
    set_program('{element(0, 0, 0, AST_BG_LOOPVAR), element(4), loop_entry(0, 1), END});
    loop0_first = 3'd2;
    loop0_count = 4'd5;
    expect_code("background variable outside the body, FIRST 2 COUNT 5", 0);
    set_program('{element(0, 0, 0, AST_BG_LOOPVAR), element(4), element(5), END});
    loop0_first = 3'd4;
    loop0_count = 4'd15;
    expect_code("background variable with no loop, FIRST 4 COUNT 15", 0);
    set_program('{element(0), element(4, 0, 0, AST_BG_LOOPVAR), loop_entry(0, 1), END});
    loop0_first = 3'd2;
    loop0_count = 4'd5;
    expect_code("background variable inside the body, FIRST 2 COUNT 5", AST_ERR_LOOP);

    // PAUSE
    reset_config();
    set_program('{element(0), pause_entry(1), element(2), END});
    expect_code("pause before element", 0);
    pause1 = 32'd0;
    expect_code("pause register 0", AST_ERR_PAUSE);
    pause1 = 32'd5;
    set_program('{element(0), pause_entry(0), END});
    expect_code("pause before END", AST_ERR_PAUSE);
    set_program('{element(0), pause_entry(0), pause_entry(0), element(2), END});
    expect_code("two pauses", AST_ERR_PAUSE);
    order = {16{element(2)}};
    order[15*32+:32] = pause_entry(0);
    expect_code("pause in entry 15", AST_ERR_PAUSE);

    // ORDER: group 2 has 12 rows, group 3 has address width 4
    reset_config();
    set_program('{element(0, 0, AST_ORD_GRAY), END});
    expect_code("Gray on 12 rows", AST_ERR_ORDER);
    set_program('{element(0, 0, AST_ORD_CA), END});
    expect_code("automaton on 12 rows", AST_ERR_ORDER);
    port_en = 8'hC7;
    expect_code("automaton with that group disabled", 0);
    set_program('{element(0, 0, AST_ORD_POW2), END});
    loop1_first = 5'd4;
    expect_code("2^4 on a 4-bit group", AST_ERR_ORDER);
    port_en = 8'h3F;
    expect_code("2^4 on 5- and 6-bit groups", 0);
    reset_config();
    set_program('{element(0), element(4, 0, AST_ORD_POW2), loop_entry(1, 1), END});
    loop1_count = 5'd0;
    expect_code("2^i over every address bit", 0);
    loop1_first = 5'd1;
    expect_code("2^i over every address bit from 1", AST_ERR_ORDER);
    reset_config();
    set_program('{element(0, 0, AST_ORD_LOOPVAR), loop_entry(1, 0), END});
    loop1_first = 5'd2;
    loop1_count = 5'd3;
    expect_code("order variable takes Gray on 12 rows", AST_ERR_ORDER);

    // order variable on eight words (A = 3): only v = 3 is a 2^i order
    reset_config();
    set_program('{element(0), element(4, 0, AST_ORD_LOOPVAR), loop_entry(1, 1), END});
    loop1_first = 5'd0;
    loop1_count = 5'd3;
    expect_code_eight("order variable 0 to 2", 0);
    loop1_count = 5'd0;
    expect_code_eight("order variable over every address bit", 0);
    loop1_first = 5'd4;
    loop1_count = 5'd2;
    expect_code_eight("order variable 4 to 5", 0);
    loop1_first = 5'd2;
    loop1_count = 5'd2;
    expect_code_eight("order variable 2 to 3", AST_ERR_ORDER);
    expect_code("order variable 2 to 3", 0);

    // every address bit of the widest enabled group (A = 6): from FIRST 1 the
    // variable reaches 6, a refused order code
    reset_config();
    set_program('{element(0, 0, AST_ORD_LOOPVAR), loop_entry(1, 0), END});
    loop1_first = 5'd1;
    loop1_count = 5'd0;
    expect_code("order variable 1 over every address bit of six", AST_ERR_LOOP);
    // on the 16-row group alone it takes 1 to 4, all possible there
    port_en = 8'hC0;
    expect_code("order variable 1 over every address bit of four", 0);

    // lowest code wins
    reset_config();
    set_program('{element(21), pause_entry(0), END});
    expect_code("ENTRY and PAUSE", AST_ERR_ENTRY);
    port_en = 8'h00;
    expect_code("PORTS and ENTRY", AST_ERR_PORTS);
    reset_config();
    set_program('{element(0, 0, AST_ORD_GRAY), pause_entry(0), END});
    expect_code("PAUSE and ORDER", AST_ERR_PAUSE);
    loop0_count = 4'd0;
    expect_code("LOOP and PAUSE", AST_ERR_LOOP);

    // rerun form of entry 0
    reset_config();
    set_program('{element(2), END});
    expect_code("read first", 0, 0);
    set_program('{element(15), END});
    expect_code("class EVEN write first", 0, 0);
    set_program('{element(1), element(3), END});
    expect_code("w1 first", 0, 1);
    set_program('{pause_entry(0), element(0), END});
    expect_code("pause first", 0, 0);

    // transparent form
    set_program('{element(4), element(5, 1), element(2), END});
    expect_code("transparent march", 0, 0, 1);
    set_program('{element(4), END});
    expect_code("content left inverted", 0, 0, 0);
    set_program('{element(4), element(5, 0, 1), END});
    expect_code("two orders", 0, 0, 0);
    set_program('{element(4), element(5, 0, 0, 0, 1), END});
    expect_code("random inversion", 0, 0, 0);
    set_program('{element(6), element(7), END});
    expect_code("three-op elements", 0, 0, 0);
    set_program('{element(4), element(3), element(5), loop_entry(0, 0), END});
    expect_code("loop in transparent program", 0, 0, 0);
    set_program('{element(3), END});
    expect_code("read of the wrong polarity", 0, 0, 0);

    // two edges from a change to its check, the old check held in between
    reset_config();
    expect_code("before the latency change", 0);
    @(posedge clk);
    #1;
    port_en = 8'h00;
    @(posedge clk);
    #1;
    checks++;
    if (err_base !== AST_ERR_NONE) begin
      errors++;
      $error("one edge after a change: err_base %0d, expected the old check 0", err_base);
    end
    @(posedge clk);
    #1;
    checks++;
    if (err_base !== AST_ERR_PORTS) begin
      errors++;
      $error("two edges after a change: err_base %0d, expected %0d", err_base, AST_ERR_PORTS);
    end

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
