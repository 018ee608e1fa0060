// ============================================================================
// psn_fuse_array.sv : fuse array macro model with port checks
// ============================================================================

module psn_fuse_array #(
    parameter integer BITS  = 512,
    parameter integer RDLAT = 1,
    parameter integer WA    = 4,
    parameter integer BA    = 9
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          rd_en,
    input  logic [WA-1:0] rd_addr,
    output logic [  31:0] rd_data,
    input  logic          pgm_en,
    input  logic [BA-1:0] pgm_addr
);

  localparam integer WORDS = BITS / 32;
  localparam integer PULSE_RESET = 100;

  // Outside a read's return cycle the data pins carry this pattern, so a
  // controller that samples the wrong cycle sees a word it cannot mistake
  // for a blank one.
  localparam logic [31:0] IDLE_DATA = 32'hDEAD_BEEF;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic [31:0] image                     [WORDS];
  bit          stuck                     [ BITS];
  int          pulse_width = PULSE_RESET;
  int          errors = 0;
  int          pulses = 0;
  int          blown = 0;
  int          dead_pulses = 0;
  int          interrupted_pulses = 0;
  int          blow_log                  [    $];
  int          dead_first                [    $];
  int          dead_count                [    $];

  logic [31:0] pipe_data                 [  1:2];
  logic        pipe_valid                [  1:2];

  initial begin
    string name;
    if (RDLAT < 1 || RDLAT > 2) $fatal(1, "psn_fuse_array: RDLAT %0d out of range", RDLAT);
    if (BITS % 32 != 0) $fatal(1, "psn_fuse_array: BITS %0d not a multiple of 32", BITS);
    for (int i = 0; i < WORDS; i++) image[i] = '0;
    for (int i = 0; i < BITS; i++) stuck[i] = 1'b0;
    for (int i = 1; i <= 2; i++) begin
      pipe_data[i]  = IDLE_DATA;
      pipe_valid[i] = 1'b0;
    end
    if ($value$plusargs("fuse_pulse=%d", pulse_width)) begin
      if (pulse_width < 1) $fatal(1, "psn_fuse_array: +fuse_pulse=%0d out of range", pulse_width);
    end
    if ($value$plusargs("fuse_image=%s", name)) load_image(name);
    if ($value$plusargs("fuse_stuck=%s", name)) load_stuck(name);
    if ($value$plusargs("fuse_dead=%s", name)) load_dead(name);
  end

  // --------------------------------------------------------------------------
  // Set-up and inspection
  // --------------------------------------------------------------------------
  task automatic load_image(input string name);
    int fd;
    int code;
    int index;
    logic [31:0] word;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "psn_fuse_array: cannot open image %s", name);
    index = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) break;
      if (index >= WORDS) $fatal(1, "psn_fuse_array: image %s longer than %0d words", name, WORDS);
      image[index] = word;
      index++;
    end
    $fclose(fd);
  endtask

  task automatic load_stuck(input string name);
    int fd;
    int code;
    int bit_addr;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "psn_fuse_array: cannot open stuck list %s", name);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d\n", bit_addr);
      if (code != 1) break;
      if (bit_addr < 0 || bit_addr >= BITS)
        $fatal(1, "psn_fuse_array: stuck bit %0d out of range", bit_addr);
      stuck[bit_addr] = 1'b1;
    end
    $fclose(fd);
  endtask

  // Each line gives a first pulse and a count of pulses that blow nothing.
  // Pulses are numbered from 0 as they end, and interrupted ones are not
  // counted.
  task automatic load_dead(input string name);
    int fd;
    int code;
    int first;
    int count;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "psn_fuse_array: cannot open dead pulse list %s", name);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d\n", first, count);
      if (code != 2) break;
      set_dead(first, count);
    end
    $fclose(fd);
  endtask

  task automatic dump_image(input string name);
    int fd;
    fd = $fopen(name, "w");
    if (fd == 0) $fatal(1, "psn_fuse_array: cannot write %s", name);
    for (int i = 0; i < WORDS; i++) $fdisplay(fd, "%08h", image[i]);
    $fclose(fd);
  endtask

  task automatic set_pulse_width(input int cycles);
    if (cycles < 1) $fatal(1, "psn_fuse_array: pulse width %0d out of range", cycles);
    pulse_width = cycles;
  endtask

  task automatic set_word(input int index, input logic [31:0] word);
    image[index] = word;
  endtask

  task automatic set_stuck(input int bit_addr);
    stuck[bit_addr] = 1'b1;
  endtask

  task automatic set_dead(input int first, input int count);
    if (first < 0 || count < 1)
      $fatal(1, "psn_fuse_array: dead pulses %0d, %0d out of range", first, count);
    dead_first.push_back(first);
    dead_count.push_back(count);
  endtask

  function automatic bit is_dead(input int number);
    for (int i = 0; i < dead_first.size(); i++) begin
      if (number >= dead_first[i] && number < dead_first[i] + dead_count[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_all();
    for (int i = 0; i < WORDS; i++) image[i] = '0;
    for (int i = 0; i < BITS; i++) stuck[i] = 1'b0;
    blow_log.delete();
    dead_first.delete();
    dead_count.delete();
  endtask

  function automatic logic [31:0] get_word(input int index);
    return image[index];
  endfunction

  function automatic bit get_bit(input int bit_addr);
    return image[bit_addr/32][bit_addr%32];
  endfunction

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    pipe_valid[1] <= rd_en && rst_n;
    pipe_data[1]  <= IDLE_DATA;
    if (rd_en && rst_n) begin
      if (int'(rd_addr) >= WORDS) begin
        errors++;
        $error("psn_fuse_array: read address %0d beyond %0d words", rd_addr, WORDS);
      end else begin
        pipe_data[1] <= image[rd_addr];
      end
    end
    pipe_valid[2] <= pipe_valid[1];
    pipe_data[2]  <= pipe_valid[1] ? pipe_data[1] : IDLE_DATA;
  end

  assign rd_data = pipe_valid[RDLAT] ? pipe_data[RDLAT] : IDLE_DATA;

  // --------------------------------------------------------------------------
  // Program port
  // --------------------------------------------------------------------------
  logic          prev_pgm_en = 1'b0;
  logic          prev_rd_en = 1'b0;
  logic [BA-1:0] prev_pgm_addr = '0;
  int            width_count = 0;
  bit            reset_in_pulse = 1'b0;
  bit            in_pulse = 1'b0;
  int            pulse_number = 0;

  // The controller resets fuse_pgm_en asynchronously, so a pulse can end
  // between edges and is then neither checked nor allowed to blow its bit.
  always @(negedge rst_n) begin
    if (in_pulse || pgm_en) reset_in_pulse = 1'b1;
  end

  // The pins are only looked at out of reset: before the first edge in
  // reset a simulator may start the controller's outputs at any value.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_pulse) interrupted_pulses++;
      in_pulse = 1'b0;
      reset_in_pulse = 1'b0;
    end else if (pgm_en && !prev_pgm_en) begin
      // rise, one setup cycle before it
      in_pulse = 1'b1;
      reset_in_pulse = 1'b0;
      width_count = 1;
      if (pgm_addr !== prev_pgm_addr) begin
        errors++;
        $error(
            "psn_fuse_array: program address %0d not set up one cycle before the pulse (was %0d)",
            pgm_addr, prev_pgm_addr);
      end
      if (prev_rd_en || rd_en) begin
        errors++;
        $error("psn_fuse_array: read in the setup or first cycle of a program pulse");
      end
    end else if (pgm_en && prev_pgm_en) begin
      width_count++;
      if (pgm_addr !== prev_pgm_addr) begin
        errors++;
        $error("psn_fuse_array: program address changed during the pulse (%0d to %0d)",
               prev_pgm_addr, pgm_addr);
      end
      if (rd_en) begin
        errors++;
        $error("psn_fuse_array: read during a program pulse");
      end
    end else if (!pgm_en && in_pulse) begin
      // first cycle after the fall
      in_pulse = 1'b0;
      if (reset_in_pulse || !rst_n) begin
        interrupted_pulses++;
      end else begin
        pulse_number = pulses;
        pulses++;
        if (pgm_addr !== prev_pgm_addr) begin
          errors++;
          $error("psn_fuse_array: program address %0d not held one cycle after the pulse (now %0d)",
                 prev_pgm_addr, pgm_addr);
        end
        if (rd_en) begin
          errors++;
          $error("psn_fuse_array: read in the hold cycle of a program pulse");
        end
        if (width_count != pulse_width) begin
          errors++;
          $error("psn_fuse_array: program pulse of %0d cycles at bit %0d, expected %0d",
                 width_count, prev_pgm_addr, pulse_width);
        end
        if (width_count >= pulse_width) blow(int'(prev_pgm_addr), pulse_number);
      end
      reset_in_pulse = 1'b0;
    end
    prev_pgm_en   <= pgm_en;
    prev_rd_en    <= rd_en;
    prev_pgm_addr <= pgm_addr;
  end

  task automatic blow(input int bit_addr, input int number);
    if (bit_addr >= BITS) begin
      errors++;
      $error("psn_fuse_array: program address %0d beyond %0d bits", bit_addr, BITS);
      return;
    end
    blow_log.push_back(bit_addr);
    if (is_dead(number)) begin
      dead_pulses++;
    end else if (!stuck[bit_addr]) begin
      image[bit_addr/32][bit_addr%32] = 1'b1;
      blown++;
    end
  endtask

endmodule
