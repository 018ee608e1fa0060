// ============================================================================
// tb_stc_engine.sv : behavioural self-test engine with run programs
// ============================================================================

module tb_stc_engine #(
    parameter integer INDEX = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    input  logic start,
    input  logic own_toggle,
    input  int   own_run,
    input  logic own_pass,
    output logic done,
    output logic pass
);

  localparam integer MAX_PROGRAMS = 512;

  // states
  localparam integer IDLE = 0;
  localparam integer LAT = 1;
  localparam integer RUN = 2;
  localparam integer LATE = 3;
  localparam integer LAT_PULSE = 4;
  localparam integer LOW_PULSE = 5;

  // program kinds
  localparam integer ACCEPT = 0;
  localparam integer REFUSE = 1;
  localparam integer PULSE = 2;

  // ==========================================================================
  // Programs
  // ==========================================================================
  int   div = 1;
  int   phase = 0;
  int   esync = 0;
  int   programs = 0;
  int   prog_number   [  MAX_PROGRAMS];
  int   prog_kind     [MAX_PROGRAMS+2];
  int   prog_lat      [MAX_PROGRAMS+2];
  int   prog_run      [MAX_PROGRAMS+2];
  logic prog_pass     [MAX_PROGRAMS+2];
  logic prog_late     [MAX_PROGRAMS+2];
  int   prog_width    [MAX_PROGRAMS+2];
  bit   loaded = 1'b0;

  function automatic int kind_code(string kind);
    if (kind == "A") return ACCEPT;
    if (kind == "R") return REFUSE;
    if (kind == "P") return PULSE;
    return -1;
  endfunction

  // A queued program serves the start rise of its number, counted from time
  // 0; the default program in the last slot serves every other rise.
  task automatic load(string dir);
    int fd;
    int line_no;
    int index;
    int a, b, c, d, e, f, g, h;
    string line;
    string command;
    string kind;
    fd = $fopen({dir, "/engines.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_stc_engine %0d: cannot open %s/engines.txt", INDEX, dir);
    line_no = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_no++;
      command = "";
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%s %d", command, index) != 2)
        $fatal(1, "tb_stc_engine %0d: engines.txt line %0d unparsed", INDEX, line_no);
      if (index != INDEX) continue;
      if (command == "setup") begin
        if ($sscanf(
                line,
                "%s %d %d %d %d %s %d %d %d %d %d",
                command,
                index,
                a,
                b,
                c,
                kind,
                d,
                e,
                f,
                g,
                h
            ) != 11 || kind_code(
                kind
            ) < 0)
          $fatal(1, "tb_stc_engine %0d: engines.txt line %0d unparsed", INDEX, line_no);
        div = a;
        phase = b;
        esync = c;
        prog_kind[MAX_PROGRAMS] = kind_code(kind);
        prog_lat[MAX_PROGRAMS] = d;
        prog_run[MAX_PROGRAMS] = e;
        prog_pass[MAX_PROGRAMS] = f[0];
        prog_late[MAX_PROGRAMS] = g[0];
        prog_width[MAX_PROGRAMS] = h;
        loaded = 1'b1;
      end else if (command == "prog") begin
        if ($sscanf(
                line, "%s %d %d %s %d %d %d %d %d", command, index, h, kind, a, b, c, d, e
            ) != 9 || kind_code(
                kind
            ) < 0 || h < 0)
          $fatal(1, "tb_stc_engine %0d: engines.txt line %0d unparsed", INDEX, line_no);
        if (programs >= MAX_PROGRAMS)
          $fatal(1, "tb_stc_engine %0d: more than %0d programs", INDEX, MAX_PROGRAMS);
        prog_number[programs] = h;
        prog_kind[programs] = kind_code(kind);
        prog_lat[programs] = a;
        prog_run[programs] = b;
        prog_pass[programs] = c[0];
        prog_late[programs] = d[0];
        prog_width[programs] = e;
        programs++;
      end else begin
        $fatal(1, "tb_stc_engine %0d: engines.txt line %0d unparsed", INDEX, line_no);
      end
    end
    $fclose(fd);
    if (!loaded) $fatal(1, "tb_stc_engine %0d: engines.txt has no setup line", INDEX);
    if (div < 1 || phase < 0 || phase >= div || esync < 0 || esync > 2)
      $fatal(
          1, "tb_stc_engine %0d: clock %0d/%0d or sync %0d out of range", INDEX, div, phase, esync
      );
  endtask

  // ==========================================================================
  // Engine
  // ==========================================================================
  int   state;
  int   count;
  int   taken = 0;
  int   current = MAX_PROGRAMS;
  logic chain0;
  logic chain1;
  logic start_prev;
  logic own_seen;
  logic own_pass_q;

  // The engine's clock is clk gated at every div-th edge, at the edges t
  // with t % div == phase; its flops change only there. cycle holds t in
  // the cycle that edge t ends.
  always @(posedge clk or negedge rst_n) begin
    logic seen_start;
    logic rise;
    logic own_request;
    int   slot;
    if (!rst_n) begin
      done       <= 1'b0;
      pass       <= 1'b0;
      state      <= IDLE;
      count      <= 0;
      chain0     <= 1'b0;
      chain1     <= 1'b0;
      start_prev <= 1'b0;
      own_seen   <= own_toggle;
    end else if (cycle % div == phase) begin
      seen_start = esync == 0 ? start : esync == 1 ? chain0 : chain1;
      rise = seen_start && !start_prev;
      own_request = own_toggle != own_seen;
      chain0 <= start;
      chain1 <= chain0;
      start_prev <= seen_start;
      own_seen <= own_toggle;
      case (state)
        IDLE: begin
          if (own_request) begin
            done    <= 1'b0;
            pass    <= 1'b0;
            count   <= own_run;
            own_pass_q <= own_pass;
            current <= MAX_PROGRAMS + 1;
            state   <= RUN;
          end else if (rise) begin
            slot = MAX_PROGRAMS;
            for (int p = 0; p < programs; p++) if (prog_number[p] == taken) slot = p;
            current <= slot;
            taken   <= taken + 1;
            if (prog_kind[slot] == ACCEPT) begin
              if (prog_lat[slot] == 0) begin
                done  <= 1'b0;
                pass  <= 1'b0;
                count <= prog_run[slot];
                state <= RUN;
              end else begin
                count <= prog_lat[slot];
                state <= LAT;
              end
            end else if (prog_kind[slot] == PULSE) begin
              if (prog_lat[slot] == 0) begin
                done  <= 1'b0;
                count <= prog_width[slot];
                state <= LOW_PULSE;
              end else begin
                count <= prog_lat[slot];
                state <= LAT_PULSE;
              end
            end
          end
        end
        LAT: begin
          if (count == 1) begin
            done  <= 1'b0;
            pass  <= 1'b0;
            count <= prog_run[current];
            state <= RUN;
          end else begin
            count <= count - 1;
          end
        end
        RUN: begin
          if (count == 1) begin
            done <= 1'b1;
            if (current <= MAX_PROGRAMS && prog_late[current]) begin
              pass  <= !prog_pass[current];
              state <= LATE;
            end else begin
              pass  <= current <= MAX_PROGRAMS ? prog_pass[current] : own_pass_q;
              state <= IDLE;
            end
          end else begin
            count <= count - 1;
          end
        end
        LATE: begin
          pass  <= prog_pass[current];
          state <= IDLE;
        end
        LAT_PULSE: begin
          if (count == 1) begin
            done  <= 1'b0;
            count <= prog_width[current];
            state <= LOW_PULSE;
          end else begin
            count <= count - 1;
          end
        end
        LOW_PULSE: begin
          if (count == 1) begin
            done  <= 1'b1;
            state <= IDLE;
          end else begin
            count <= count - 1;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("case_dir=%s", dir)) $fatal(1, "tb_stc_engine: +case_dir= is missing");
    load(dir);
  end

endmodule
