// ============================================================================
// tb_psn_sys.sv : memory BIST and scan network repair system test
// ============================================================================

module tb_psn_sys;

  localparam integer CLUSTER = 4;
  localparam integer CONFIG = 4;

  `include "ast_defs.vh"
  `include "ast_cluster_cfg.vh"
  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  localparam integer NP = AST_MAX_PORTS;
  localparam integer DW = AST_DATA_W;
  localparam integer AW = AST_ADDR_W;
  localparam integer W = AST_PSN_W;
  localparam integer WPR = 32 / W;
  localparam integer NR = AST_PSN_REP_PINS;
  localparam integer NS = AST_PSN_SCAN_PINS;
  localparam integer NODES = AST_PSN_NUM_NODES;

  // spare rows and IOs of repair host m, which serves memory BIST port m
  // and sits at node m + 2
  localparam [8*2-1:0] SPEC_ROWS = {2'd0, 2'd1, 2'd2, 2'd2, 2'd1, 2'd0, 2'd2, 2'd1};
  localparam [8*2-1:0] SPEC_COLS = {2'd1, 2'd0, 2'd2, 2'd1, 2'd2, 2'd2, 2'd0, 2'd1};
  localparam integer FIRST_REPAIR_NODE = 2;
  localparam integer MAX_SUBS = 6;

  // memory BIST registers
  localparam logic [11:0] MB_CTRL = 12'h004;
  localparam logic [11:0] MB_STATUS = 12'h008;

  // tester opcodes and repair host commands
  localparam logic [3:0] OP_WRITE = 4'h1;
  localparam logic [3:0] OP_READ = 4'h2;
  localparam logic [31:0] RH_CLEAR = 32'h1;
  localparam logic [31:0] RH_TRANSFER = 32'h2;
  localparam integer PULSE = 16;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  function automatic integer port_words(input integer p);
    port_words = AST_PORT_WORDS[p*AST_CFG_WORDS_W+:AST_CFG_WORDS_W];
  endfunction

  function automatic integer port_cmux(input integer p);
    port_cmux = AST_PORT_CMUX[p*AST_CFG_CMUX_W+:AST_CFG_CMUX_W];
  endfunction

  function automatic integer port_width(input integer p);
    port_width = AST_PORT_WIDTH[p*AST_CFG_WIDTH_W+:AST_CFG_WIDTH_W];
  endfunction

  function automatic integer port_lat(input integer p);
    port_lat = AST_PORT_LAT[p*AST_CFG_LAT_W+:AST_CFG_LAT_W];
  endfunction

  function automatic int log2up(input int value);
    int bits;
    bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  function automatic int spec_r(input int m);
    return int'(SPEC_ROWS[m*2+:2]);
  endfunction

  function automatic int spec_c(input int m);
    return int'(SPEC_COLS[m*2+:2]);
  endfunction

  function automatic int row_bits(input int m);
    int bits;
    bits = log2up(port_words(m) / port_cmux(m));
    return bits < 1 ? 1 : bits;
  endfunction

  function automatic int io_bits(input int m);
    int bits;
    bits = log2up(port_width(m));
    return bits < 1 ? 1 : bits;
  endfunction

  function automatic int word_bits(input int m);
    return spec_r(m) * (1 + row_bits(m)) + spec_c(m) * (1 + io_bits(m));
  endfunction

  function automatic int slot_size();
    int widest;
    widest = 0;
    for (int m = 0; m < NR; m++) if (word_bits(m) > widest) widest = word_bits(m);
    return 7 + widest;
  endfunction

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic reset_seen = 1'b0;

  // A falling edge at time 1 resets every register before the first clock
  // edge, also when the simulator starts them from random values.
  initial #1 rst_n = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // memory BIST
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic [                  11:0] paddr = '0;
  logic [                  31:0] pwdata = '0;
  logic [                   3:0] pstrb = '0;
  wire  [                  31:0] prdata;
  wire                           pready;
  wire                           pslverr;
  wire                           tdo;
  wire                           bist_done;
  wire                           bist_pass;
  wire  [             NP*DW-1:0] func_rdata;
  wire  [                NP-1:0] mem_req;
  wire  [                NP-1:0] mem_we;
  wire  [             NP*AW-1:0] mem_addr;
  wire  [             NP*DW-1:0] mem_wdata;
  wire  [             NP*DW-1:0] mem_wmask;
  wire  [             NP*DW-1:0] mem_rdata;
  wire  [                NP-1:0] hold_req;
  wire  [                NP-1:0] fail_event_valid;
  wire  [             NP*AW-1:0] fail_event_addr;
  wire  [             NP*DW-1:0] fail_event_bits;

  // scan network
  logic                          in_valid = 1'b0;
  logic [                 W-1:0] in_data = '0;
  wire                           out_valid;
  wire  [                 W-1:0] out_data;
  wire                           repair_done;
  wire  [                NS-1:0] scan_en;
  wire  [                NS-1:0] scan_shift;
  wire  [                NS-1:0] capture_en;
  wire  [NS*AST_PSN_CHAIN_W-1:0] scan_in;
  wire  [              NR*2-1:0] rep_row_en;
  wire  [             NR*32-1:0] rep_row_addr;
  wire  [              NR*2-1:0] rep_col_en;
  wire  [             NR*14-1:0] rep_col_io;
  wire                           fuse_rd_en;
  wire  [   AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  wire  [                  31:0] fuse_rd_data;
  wire                           fuse_pgm_en;
  wire  [   AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  // ==========================================================================
  // Design
  // ==========================================================================
  ast_mbist #(
      .CLUSTER(CLUSTER)
  ) u_mbist (
      .clk             (clk),
      .rst_n           (rst_n),
      .por_start       (repair_done),
      .done            (bist_done),
      .pass            (bist_pass),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (3'b000),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .tck             (1'b0),
      .trst_n          (1'b0),
      .tdr_sel         (1'b0),
      .tdr_capture     (1'b0),
      .tdr_shift       (1'b0),
      .tdr_update      (1'b0),
      .tdi             (1'b0),
      .tdo             (tdo),
      .func_req        ({NP{1'b0}}),
      .func_we         ({NP{1'b0}}),
      .func_addr       ({(NP * AW) {1'b0}}),
      .func_wdata      ({(NP * DW) {1'b0}}),
      .func_wmask      ({(NP * DW) {1'b0}}),
      .func_rdata      (func_rdata),
      .mem_req         (mem_req),
      .mem_we          (mem_we),
      .mem_addr        (mem_addr),
      .mem_wdata       (mem_wdata),
      .mem_wmask       (mem_wmask),
      .mem_rdata       (mem_rdata),
      .hold_req        (hold_req),
      .hold_ack        ({NP{1'b1}}),
      .fail_event_valid(fail_event_valid),
      .fail_event_addr (fail_event_addr),
      .fail_event_bits (fail_event_bits)
  );

  ast_psn #(
      .CONFIG(CONFIG)
  ) u_psn (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .repair_done  (repair_done),
      .scan_en      (scan_en),
      .scan_shift   (scan_shift),
      .capture_en   (capture_en),
      .scan_in      (scan_in),
      .scan_out     ({(NS * AST_PSN_CHAIN_W) {1'b0}}),
      .fail_valid   (fail_event_valid),
      .fail_addr    (fail_event_addr),
      .fail_bits    (fail_event_bits),
      .rep_row_en   (rep_row_en),
      .rep_row_addr (rep_row_addr),
      .rep_col_en   (rep_col_en),
      .rep_col_io   (rep_col_io),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

  psn_fuse_array #(
      .BITS (AST_PSN_FUSE_BITS),
      .RDLAT(AST_PSN_FUSE_RDLAT),
      .WA   (AST_PSN_FUSE_WA),
      .BA   (AST_PSN_FUSE_BA)
  ) u_fuse (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   (fuse_rd_en),
      .rd_addr (fuse_rd_addr),
      .rd_data (fuse_rd_data),
      .pgm_en  (fuse_pgm_en),
      .pgm_addr(fuse_pgm_addr)
  );

  // ==========================================================================
  // Clock, watchdog and checks
  // ==========================================================================
  always #5 clk = ~clk;

  int edge_n = 0;
  int max_cycles = 3_000_000;
  int error_count = 0;

  always @(posedge clk) begin
    edge_n <= edge_n + 1;
    if (edge_n > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= 60) $error("[edge %0d] %s", edge_n, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Memories with spares
  // ==========================================================================
  for (genvar p = 0; p < NP; p++) begin : g_port
    psn_mem_model #(
        .WORDS(port_words(p)),
        .WIDTH(port_width(p)),
        .LAT  (port_lat(p)),
        .CMUX (port_cmux(p))
    ) u_mem (
        .clk         (clk),
        .active      (reset_seen),
        .req         (mem_req[p]),
        .we          (mem_we[p]),
        .addr        (mem_addr[p*AW+:AW]),
        .wdata       (mem_wdata[p*DW+:DW]),
        .wmask       (mem_wmask[p*DW+:DW]),
        .rdata       (mem_rdata[p*DW+:DW]),
        .rep_row_en  (rep_row_en[p*2+:2]),
        .rep_row_addr(rep_row_addr[p*32+:32]),
        .rep_col_en  (rep_col_en[p*2+:2]),
        .rep_col_io  (rep_col_io[p*14+:14])
    );

    always @(u_mem.errors) begin
      if (u_mem.errors > 0)
        fail($sformatf("port %0d: memory saw %0d bad operations", p, u_mem.errors));
    end

    // a repair register must not change while its memory is held by a run
    logic [63:0] pins_prev = '0;
    always @(posedge clk) begin
      logic [63:0] pins_now;
      pins_now = {
        rep_row_en[p*2+:2], rep_row_addr[p*32+:32], rep_col_en[p*2+:2], rep_col_io[p*14+:14]
      };
      if (rst_n && hold_req[p] && pins_now !== pins_prev)
        fail($sformatf("port %0d: spare pins changed while the memory BIST holds the memory", p));
      pins_prev <= pins_now;
    end
  end

  always @(u_fuse.errors) begin
    if (u_fuse.errors > 0) fail($sformatf("fuse array saw %0d port timing faults", u_fuse.errors));
  end

  // ==========================================================================
  // Faults
  // ==========================================================================
  typedef struct {
    int row;
    int io;
  } cell_t;

  cell_t fault_cells[NR][$];
  int unsigned rng_state = 1;

  function automatic int random_below(input int limit);
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return int'((rng_state >> 8) % limit);
  endfunction

  function automatic bit has_cell(input int m, input int row, input int io);
    for (int i = 0; i < fault_cells[m].size(); i++) begin
      if (fault_cells[m][i].row == row && fault_cells[m][i].io == io) return 1'b1;
    end
    return 1'b0;
  endfunction

  // stuck cell in word 'a', bit 'b', of port m
  task automatic stuck_cell(input int m, input int a, input int b);
    cell_t entry;
    int    shift;
    shift = log2up(port_cmux(m));
    entry.row = a >> shift;
    entry.io = b;
    case (m)
      0: g_port[0].u_mem.add_stuck(a, b, random_below(2));
      1: g_port[1].u_mem.add_stuck(a, b, random_below(2));
      2: g_port[2].u_mem.add_stuck(a, b, random_below(2));
      3: g_port[3].u_mem.add_stuck(a, b, random_below(2));
      4: g_port[4].u_mem.add_stuck(a, b, random_below(2));
      5: g_port[5].u_mem.add_stuck(a, b, random_below(2));
      6: g_port[6].u_mem.add_stuck(a, b, random_below(2));
      default: g_port[7].u_mem.add_stuck(a, b, random_below(2));
    endcase
    if (!has_cell(m, entry.row, entry.io)) fault_cells[m].push_back(entry);
  endtask

  function automatic int rows_of(input int m);
    return port_words(m) / port_cmux(m);
  endfunction

  // a row with more failing IOs than the spare IOs can take
  task automatic row_fault(input int m, input int row);
    int count;
    int first;
    count = spec_c(m) + 2;
    if (count > port_width(m)) count = port_width(m);
    first = random_below(port_width(m));
    for (int k = 0; k < count; k++)
      stuck_cell(m, (row * port_cmux(m)) + random_below(port_cmux(m)), (first + k) % port_width(m));
  endtask

  // an IO failing in more rows than the spare rows can take
  task automatic io_fault(input int m, input int io);
    int count;
    int first;
    count = spec_r(m) + 2;
    if (count > rows_of(m)) count = rows_of(m);
    first = random_below(rows_of(m));
    for (int k = 0; k < count; k++)
      stuck_cell(m, (((first + k) % rows_of(m)) * port_cmux(m)) + random_below(port_cmux(m)), io);
  endtask

  task automatic plan_faults(input string test);
    for (int m = 0; m < NR; m++) begin
      int r;
      int c;
      r = spec_r(m);
      c = spec_c(m);
      case (test)
        "sys_rows": begin
          for (int k = 0; k < r; k++) row_fault(m, (k * 5 + random_below(3)) % rows_of(m));
        end
        "sys_cols": begin
          for (int k = 0; k < c; k++) io_fault(m, (k * 7 + random_below(3)) % port_width(m));
        end
        "sys_mixed": begin
          if (r > 0) row_fault(m, random_below(rows_of(m)));
          if (c > 0) io_fault(m, random_below(port_width(m)));
        end
        default: begin
          // random cells, redrawn until the memory is repairable
          int tries;
          int cells;
          tries = 0;
          do begin
            fault_cells[m].delete();
            case (m)
              0: g_port[0].u_mem.clear();
              1: g_port[1].u_mem.clear();
              2: g_port[2].u_mem.clear();
              3: g_port[3].u_mem.clear();
              4: g_port[4].u_mem.clear();
              5: g_port[5].u_mem.clear();
              6: g_port[6].u_mem.clear();
              default: g_port[7].u_mem.clear();
            endcase
            cells = 1 + random_below(5);
            for (int k = 0; k < cells; k++) begin
              stuck_cell(m, random_below(port_words(m)), random_below(port_width(m)));
            end
            tries++;
          end while (exhaustive_min(
              m
          ) < 0 && tries < 100);
          if (exhaustive_min(m) < 0) $fatal(1, "port %0d: no repairable random map found", m);
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Repairability by search over spare rows
  // ==========================================================================
  // fewest spares that cover every fault cell of port m, -1 when none does
  function automatic int exhaustive_min(input int m);
    int rows [$];
    int best;
    best = -1;
    for (int i = 0; i < fault_cells[m].size(); i++) begin
      bit seen;
      seen = 1'b0;
      foreach (rows[k]) if (rows[k] == fault_cells[m][i].row) seen = 1'b1;
      if (!seen) rows.push_back(fault_cells[m][i].row);
    end
    // row choices: none, one, two
    for (int first = -1; first < rows.size(); first++) begin
      for (int second = first; second < rows.size(); second++) begin
        int chosen;
        int ios[$];
        if (first < 0 && second >= 0) continue;
        if (first >= 0 && second == first) chosen = 1;
        else if (first < 0) chosen = 0;
        else chosen = 2;
        if (chosen > spec_r(m)) continue;
        for (int i = 0; i < fault_cells[m].size(); i++) begin
          bit covered;
          bit seen;
          covered = (first >= 0 && fault_cells[m][i].row == rows[first]) ||
              (chosen == 2 && fault_cells[m][i].row == rows[second]);
          if (!covered) begin
            seen = 1'b0;
            foreach (ios[k]) if (ios[k] == fault_cells[m][i].io) seen = 1'b1;
            if (!seen) ios.push_back(fault_cells[m][i].io);
          end
        end
        if (ios.size() <= spec_c(m) && (best < 0 || chosen + ios.size() < best))
          best = chosen + ios.size();
        if (first < 0) break;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Reference analyzer, one sub-analyzer per token order
  // ==========================================================================
  int    ref_subs   [NR];
  bit    ref_token  [NR] [MAX_SUBS] [4];  // 0 row token, 1 IO token
  int    ref_row    [NR] [MAX_SUBS] [2];  // -1 free
  int    ref_io     [NR] [MAX_SUBS] [2];
  int    ref_pos    [NR] [MAX_SUBS];
  bit    ref_failed [NR] [MAX_SUBS];
  int    ref_count  [NR];
  bit    ref_clean  [NR];
  cell_t event_cells[NR] [       $];

  // orders by ascending value with the first token most significant
  function automatic void ref_orders(input int m);
    int tokens;
    tokens = spec_r(m) + spec_c(m);
    ref_subs[m] = 0;
    for (int v = 0; v < (1 << tokens); v++) begin
      if ($countones(v) == spec_c(m)) begin
        for (int k = 0; k < tokens; k++) ref_token[m][ref_subs[m]][k] = v[tokens-1-k];
        ref_subs[m]++;
      end
    end
  endfunction

  function automatic void ref_clear(input int m);
    for (int s = 0; s < MAX_SUBS; s++) begin
      for (int i = 0; i < 2; i++) begin
        ref_row[m][s][i] = -1;
        ref_io[m][s][i]  = -1;
      end
      ref_pos[m][s]    = 0;
      ref_failed[m][s] = 1'b0;
    end
    ref_count[m] = 0;
    ref_clean[m] = 1'b1;
    event_cells[m].delete();
  endfunction

  function automatic bit ref_free(input int m, input int s, input bit io_token);
    if (!io_token) begin
      for (int i = 0; i < spec_r(m); i++) if (ref_row[m][s][i] < 0) return 1'b1;
    end else begin
      for (int i = 0; i < spec_c(m); i++) if (ref_io[m][s][i] < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void ref_event(input int m, input int a, input logic [DW-1:0] bits);
    int row;
    row = a >> log2up(port_cmux(m));
    if (ref_count[m] < 16'hFFFF) ref_count[m]++;
    for (int b = 0; b < port_width(m); b++) begin
      if (bits[b]) begin
        cell_t entry;
        bit    seen;
        ref_clean[m] = 1'b0;
        entry.row = row;
        entry.io = b;
        seen = 1'b0;
        for (int i = 0; i < event_cells[m].size(); i++) begin
          if (event_cells[m][i].row == row && event_cells[m][i].io == b) seen = 1'b1;
        end
        if (!seen) event_cells[m].push_back(entry);
      end
    end
    for (int s = 0; s < ref_subs[m]; s++) begin
      bit done;
      if (ref_failed[m][s] || ref_row[m][s][0] == row || ref_row[m][s][1] == row) continue;
      done = 1'b0;
      for (int b = 0; b < port_width(m) && !done; b++) begin
        int k;
        if (!bits[b] || ref_io[m][s][0] == b || ref_io[m][s][1] == b) continue;
        k = ref_pos[m][s];
        while (k < spec_r(m) + spec_c(m) && !ref_free(m, s, ref_token[m][s][k])) k++;
        if (k == spec_r(m) + spec_c(m)) begin
          ref_failed[m][s] = 1'b1;
          done = 1'b1;
        end else begin
          ref_pos[m][s] = k + 1;
          if (!ref_token[m][s][k]) begin
            if (ref_row[m][s][0] < 0) ref_row[m][s][0] = row;
            else ref_row[m][s][1] = row;
            done = 1'b1;
          end else begin
            if (ref_io[m][s][0] < 0) ref_io[m][s][0] = b;
            else ref_io[m][s][1] = b;
          end
        end
      end
    end
  endfunction

  function automatic int ref_spares(input int m, input int s);
    int count;
    count = 0;
    for (int i = 0; i < 2; i++) begin
      if (ref_row[m][s][i] >= 0) count++;
      if (ref_io[m][s][i] >= 0) count++;
    end
    return count;
  endfunction

  function automatic int ref_choice(input int m);
    int best;
    best = -1;
    for (int s = 0; s < ref_subs[m]; s++) begin
      if (!ref_failed[m][s] && (best < 0 || ref_spares(m, s) < ref_spares(m, best))) best = s;
    end
    return best;
  endfunction

  function automatic logic [63:0] pack_word(input int m, input int rows[2], input int ios[2]);
    logic [63:0] word;
    int          offset;
    word   = '0;
    offset = 0;
    for (int i = 0; i < spec_r(m); i++) begin
      if (rows[i] >= 0) word |= (64'(rows[i]) << 1 | 64'd1) << offset;
      offset += 1 + row_bits(m);
    end
    for (int i = 0; i < spec_c(m); i++) begin
      if (ios[i] >= 0) word |= (64'(ios[i]) << 1 | 64'd1) << offset;
      offset += 1 + io_bits(m);
    end
    return word;
  endfunction

  function automatic logic [63:0] ref_solution(input int m);
    int s;
    int rows[2];
    int ios [2];
    s = ref_choice(m);
    if (s < 0) return '0;
    for (int i = 0; i < 2; i++) begin
      rows[i] = ref_row[m][s][i];
      ios[i]  = ref_io[m][s][i];
    end
    return pack_word(m, rows, ios);
  endfunction

  // enabled spares of a repair word
  function automatic void unpack_word(input int m, input logic [63:0] word, output int rows[2],
                                      output int ios[2]);
    int offset;
    offset = 0;
    for (int i = 0; i < 2; i++) begin
      rows[i] = -1;
      ios[i]  = -1;
    end
    for (int i = 0; i < spec_r(m); i++) begin
      if (word[offset]) rows[i] = int'((word >> (offset + 1)) & ((64'd1 << row_bits(m)) - 1));
      offset += 1 + row_bits(m);
    end
    for (int i = 0; i < spec_c(m); i++) begin
      if (word[offset]) ios[i] = int'((word >> (offset + 1)) & ((64'd1 << io_bits(m)) - 1));
      offset += 1 + io_bits(m);
    end
  endfunction

  function automatic bit word_covers(input int m, input logic [63:0] word);
    int rows[2];
    int ios [2];
    unpack_word(m, word, rows, ios);
    for (int i = 0; i < fault_cells[m].size(); i++) begin
      if (!(fault_cells[m][i].row == rows[0] || fault_cells[m][i].row == rows[1] ||
            fault_cells[m][i].io == ios[0] || fault_cells[m][i].io == ios[1]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // events the repair hosts take while their ENABLE is set
  bit analyze_on = 1'b0;

  always @(posedge clk) begin
    if (analyze_on) begin
      for (int m = 0; m < NR; m++) begin
        if (fail_event_valid[m] === 1'b1)
          ref_event(m, int'(fail_event_addr[m*AW+:AW]), fail_event_bits[m*DW+:DW]);
      end
    end
  end

  // ==========================================================================
  // Tester port
  // ==========================================================================
  logic [W-1:0] egress_q         [$];
  int           ingress_n = 0;
  bit           tester_on = 1'b0;

  always @(posedge clk) begin
    if (tester_on && out_valid === 1'b1) egress_q.push_back(out_data);
  end

  function automatic logic [7:0] crc8(input logic [23:0] body);
    logic [7:0] crc;
    crc = '0;
    for (int i = 23; i >= 0; i--) begin
      logic top;
      top = crc[7] ^ body[i];
      crc = {crc[6:0], 1'b0};
      if (top) crc ^= 8'h07;
    end
    return crc;
  endfunction

  function automatic logic [31:0] header(input logic [3:0] opcode, input int node, input int index,
                                         input int length);
    logic [23:0] body;
    body = {10'(length), 5'(index), 5'(node), opcode};
    return {crc8(body), body};
  endfunction

  task automatic send_word(input logic [W-1:0] data);
    in_valid = 1'b1;
    in_data  = data;
    ingress_n++;
    tick();
    in_valid = 1'b0;
  endtask

  task automatic send_value(input logic [31:0] value);
    for (int k = 0; k < WPR; k++) send_word(W'(value >> (k * W)));
  endtask

  task automatic tester_begin();
    egress_q.delete();
    ingress_n = 0;
    tester_on = 1'b1;
    tick(2);
    send_value(AST_PSN_SYNC_HEADER);
  endtask

  task automatic reg_write(input int node, input int index, input logic [31:0] value);
    send_value(header(OP_WRITE, node, index, 1));
    send_value(value);
  endtask

  task automatic reg_read(input int node, input int index, output logic [31:0] value);
    int first;
    int waited;
    send_value(header(OP_READ, node, index, 1));
    first = ingress_n;
    for (int k = 0; k < WPR; k++) send_word(W'($urandom));
    waited = 0;
    while (egress_q.size() < ingress_n) begin
      if (waited > NODES + 20) begin
        fail($sformatf(
             "read of node %0d register %0d: %0d words left, %0d sent",
             node,
             index,
             egress_q.size(),
             ingress_n
             ));
        value = 'x;
        return;
      end
      tick();
      waited++;
    end
    value = '0;
    for (int k = 0; k < WPR; k++) value |= 32'(egress_q[first+k]) << (k * W);
  endtask

  // ==========================================================================
  // Memory BIST port
  // ==========================================================================
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    tick();
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    read_data = prdata;
    check(pslverr === 1'b0, $sformatf("APB access to %03h got pslverr", address));
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic bist_run(output bit passed);
    logic [31:0] status;
    apb(1'b1, MB_CTRL, 32'h1, status);
    for (int n = 0;; n++) begin
      apb(1'b0, MB_STATUS, 32'h0, status);
      if (status[1] && !status[0]) break;
      if (n > 200000) begin
        fail("memory BIST run never ended");
        break;
      end
      tick(8);
    end
    passed = status[2];
  endtask

  // ==========================================================================
  // Flow steps
  // ==========================================================================
  int load_start = -1;
  int load_done = -1;
  int load_bound;

  task automatic part_reset();
    tester_on = 1'b0;
    analyze_on = 1'b0;
    rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    // the synchronizer releases at the second edge, the load starts after it
    load_start = edge_n + 3;
    for (int n = 0; repair_done !== 1'b1; n++) begin
      if (n > 4 * load_bound) begin
        fail("repair_done never rose after reset");
        return;
      end
      tick();
    end
    load_done = edge_n + 1;
    check(load_done - load_start <= load_bound, $sformatf(
          "load took %0d cycles, bound %0d", load_done - load_start, load_bound));
    $display("load after reset: %0d cycles, bound %0d", load_done - load_start, load_bound);
  endtask

  task automatic power_on_result(output bit passed);
    for (int n = 0; bist_done !== 1'b1; n++) begin
      if (n > 1_000_000) begin
        fail("power-on test never ended");
        break;
      end
      tick();
    end
    passed = bist_pass;
  endtask

  function automatic logic [63:0] pins_word(input int m);
    int rows[2];
    int ios [2];
    for (int i = 0; i < 2; i++) begin
      rows[i] = rep_row_en[m*2+i] ? int'(rep_row_addr[(m*2+i)*16+:16]) : -1;
      ios[i]  = rep_col_en[m*2+i] ? int'(rep_col_io[(m*2+i)*7+:7]) : -1;
      if (!rep_row_en[m*2+i] && rep_row_addr[(m*2+i)*16+:16] != 0)
        fail($sformatf("host %0d: disabled spare row %0d drives an address", m, i));
      if (!rep_col_en[m*2+i] && rep_col_io[(m*2+i)*7+:7] != 0)
        fail($sformatf("host %0d: disabled spare IO %0d drives an index", m, i));
      if (i >= spec_r(m) && rep_row_en[m*2+i])
        fail($sformatf("host %0d: spare row %0d enabled", m, i));
      if (i >= spec_c(m) && rep_col_en[m*2+i])
        fail($sformatf("host %0d: spare IO %0d enabled", m, i));
    end
    return pack_word(m, rows, ios);
  endfunction

  logic [63:0] expected_word  [NR];
  int          programmed = 0;

  task automatic program_record(input int m, input logic [63:0] word);
    logic [31:0] status;
    reg_write(0, AST_PSN_R_FUSE_NODE, FIRST_REPAIR_NODE + m);
    reg_write(0, AST_PSN_R_FUSE_REC_LO, word[31:0]);
    reg_write(0, AST_PSN_R_FUSE_REC_HI, word[63:32]);
    reg_write(0, AST_PSN_R_FUSE_CMD, 32'h1 << AST_PSN_FC_PROGRAM);
    tick(4);
    for (int n = 0;; n++) begin
      reg_read(0, AST_PSN_R_FUSE_STATUS, status);
      if (!status[AST_PSN_FS_BUSY]) break;
      if (n > 2000) begin
        fail("PROGRAM never ended");
        break;
      end
      tick(20);
    end
    check(status[AST_PSN_FS_DONE] && !status[AST_PSN_FS_VERIFY] && !status[AST_PSN_FS_FULL],
          $sformatf("PROGRAM of host %0d: FUSE_STATUS %08h", m, status));
    reg_read(0, AST_PSN_R_FUSE_SLOT, status);
    check(status == programmed, $sformatf(
          "PROGRAM of host %0d went to slot %0d, expected %0d", m, status, programmed));
    reg_write(0, AST_PSN_R_FUSE_STATUS, 32'h1 << AST_PSN_FS_DONE);
    programmed++;
  endtask

  // fuse image of the programmed records, slot by slot
  task automatic check_image();
    int size;
    int slot;
    size = slot_size();
    slot = 0;
    for (int b = 0; b < AST_PSN_FUSE_BITS; b++) begin
      bit expected;
      expected = 1'b0;
      slot = 0;
      for (int m = 0; m < NR; m++) begin
        if (expected_word[m] != 0) begin
          logic [127:0] value;
          logic [  4:0] node;
          node = 5'(FIRST_REPAIR_NODE + m);
          value = {64'd0, expected_word[m]} << 7;
          value[6:2] = node;
          value[1] = ^{node, expected_word[m]};
          value[0] = 1'b1;
          if (b >= slot * size && b < (slot + 1) * size) expected = value[b-slot*size];
          slot++;
        end
      end
      check(u_fuse.get_bit(b) == expected, $sformatf(
            "fuse bit %0d is %0d, expected %0d", b, u_fuse.get_bit(b), expected));
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  string test_name;

  initial begin
    bit          passed;
    logic [31:0] value;
    logic [63:0] word;
    int          seed;

    if (!$value$plusargs("test=%s", test_name)) test_name = "sys_mixed";
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = seed * 7919 + test_name.len();
    load_bound = (AST_PSN_FUSE_RDLAT + 1) * AST_PSN_FUSE_WORDS +
        (5 + 3 * AST_PSN_SLOTS) * WPR + NODES + 32;
    $display("system test %s, seed %0d", test_name, seed);

    // both blocks see the same memories
    check(NR == AST_NUM_PORTS, "repair host count differs from the memory BIST ports");
    for (int m = 0; m < NR; m++) begin
      logic [AST_PSN_DESC_W-1:0] desc;
      desc = ast_psn_node_desc(AST_PSN_NODE_DESC, FIRST_REPAIR_NODE + m);
      check(ast_psn_words(desc) == port_words(m) && ast_psn_cmux(desc) == port_cmux(m
            ) && ast_psn_width(desc) == port_width(m) && ast_psn_rows(desc) == spec_r(m
            ) && ast_psn_cols(desc) == spec_c(m), $sformatf(
            "host %0d geometry differs from port %0d", m, m));
      ref_orders(m);
      ref_clear(m);
      expected_word[m] = '0;
    end

    // after the memory models have cleared themselves
    #1;
    plan_faults(test_name);
    for (int m = 0; m < NR; m++) begin
      $display("host %0d (R %0d, C %0d): %0d fault cells, fewest spares %0d", m, spec_r(m), spec_c(
               m), fault_cells[m].size(), exhaustive_min(m));
    end

    // power-on of an unfused part fails
    part_reset();
    power_on_result(passed);
    check(!passed, "power-on test passed before repair");
    for (int m = 0; m < NR; m++) begin
      check(pins_word(m) == 0, $sformatf("host %0d repaired before any fuse", m));
    end

    // analysis of one BIST run
    tester_begin();
    reg_write(AST_PSN_BCAST_ID, AST_PSN_R_RH_CTRL, 32'h1);
    reg_write(AST_PSN_BCAST_ID, AST_PSN_R_RH_CMD, RH_CLEAR);
    tick(NODES + 8);
    for (int m = 0; m < NR; m++) begin
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_STATUS, value);
      check(value == 32'h0000_000B, $sformatf("host %0d status after CLEAR %08h", m, value));
    end
    analyze_on = 1'b1;
    bist_run(passed);
    check(!passed, "BIST run passed with faults");
    tick(10);
    analyze_on = 1'b0;

    for (int m = 0; m < NR; m++) begin
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      int          best;
      int          choice;
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_STATUS, status);
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_SOL_LO, low);
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_SOL_HI, high);
      word   = {high, low};
      best   = exhaustive_min(m);
      choice = ref_choice(m);

      // the fail events name exactly the fault cells
      check(event_cells[m].size() == fault_cells[m].size(), $sformatf(
            "host %0d: %0d failing cells seen, %0d faults",
            m,
            event_cells[m].size(),
            fault_cells[m].size()
            ));
      for (int i = 0; i < event_cells[m].size(); i++) begin
        check(has_cell(m, event_cells[m][i].row, event_cells[m][i].io), $sformatf(
              "host %0d: cell %0d.%0d failed without a fault",
              m,
              event_cells[m][i].row,
              event_cells[m][i].io
              ));
      end

      check(status[AST_PSN_RHS_UNREPAIRABLE] == (best < 0), $sformatf(
            "host %0d: UNREPAIRABLE %0d, search says %0s",
            m,
            status[AST_PSN_RHS_UNREPAIRABLE],
            best < 0 ? "unrepairable" : "repairable"
            ));
      check(status[AST_PSN_RHS_REPAIRABLE] == (best >= 0), $sformatf(
            "host %0d: REPAIRABLE %0d", m, status[AST_PSN_RHS_REPAIRABLE]));
      check((choice < 0) == (best < 0), $sformatf(
            "host %0d: reference analyzer and search disagree", m));
      check(status[AST_PSN_RHS_CLEAN] == (fault_cells[m].size() == 0), $sformatf(
            "host %0d: CLEAN %0d", m, status[AST_PSN_RHS_CLEAN]));
      check(status[31:16] == ref_count[m], $sformatf(
            "host %0d: event count %0d, expected %0d", m, status[31:16], ref_count[m]));
      if (best >= 0) begin
        check(word_covers(m, word), $sformatf(
              "host %0d: solution %016h leaves a fault uncovered", m, word));
        check(status[9:8] + status[11:10] == best, $sformatf(
              "host %0d: %0d + %0d spares, fewest %0d", m, status[9:8], status[11:10], best));
        check(word == ref_solution(m), $sformatf(
              "host %0d: solution %016h, reference %016h", m, word, ref_solution(m)));
      end
      expected_word[m] = ref_solution(m);
    end

    // soft repair, then a clean rerun
    reg_write(AST_PSN_BCAST_ID, AST_PSN_R_RH_CMD, RH_TRANSFER);
    tick(NODES + 8);
    for (int m = 0; m < NR; m++) begin
      check(pins_word(m) == expected_word[m], $sformatf(
            "host %0d: pins %016h after TRANSFER, expected %016h", m, pins_word(m), expected_word[m]
            ));
    end
    bist_run(passed);
    check(passed, "BIST rerun failed after TRANSFER");

    // fuses
    reg_write(0, AST_PSN_R_FUSE_PULSE, PULSE);
    u_fuse.set_pulse_width(PULSE);
    for (int m = 0; m < NR; m++) if (expected_word[m] != 0) program_record(m, expected_word[m]);
    check_image();
    for (int m = 0; m < NR; m++) begin
      check(pins_word(m) == expected_word[m], $sformatf("host %0d: PROGRAM changed the pins", m));
    end

    // reset of the fused part: load, then the power-on test
    part_reset();
    for (int m = 0; m < NR; m++) begin
      check(pins_word(m) == expected_word[m], $sformatf(
            "host %0d: pins %016h after load, expected %016h", m, pins_word(m), expected_word[m]));
    end
    power_on_result(passed);
    check(passed, "power-on test of the fused part failed");
    tester_begin();
    for (int m = 0; m < NR; m++) begin
      logic [31:0] low;
      logic [31:0] high;
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_REP_LO, low);
      reg_read(FIRST_REPAIR_NODE + m, AST_PSN_R_RH_REP_HI, high);
      check({high, low} == expected_word[m], $sformatf(
            "host %0d: RH_REP %08h_%08h, expected %016h", m, high, low, expected_word[m]));
    end
    reg_read(0, AST_PSN_R_FUSE_STATUS, value);
    check(value[AST_PSN_FS_LOADED] && !value[AST_PSN_FS_BUSY] && value[23:16] == programmed,
          $sformatf("FUSE_STATUS %08h after load, %0d records", value, programmed));
    reg_read(0, AST_PSN_R_ROOT_STATUS, value);
    check(value == 0, $sformatf("ROOT_STATUS %08h", value));
    bist_run(passed);
    check(passed, "BIST run of the fused part failed");

    tick(20);
    if (error_count == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", error_count);
    $finish;
  end

endmodule
