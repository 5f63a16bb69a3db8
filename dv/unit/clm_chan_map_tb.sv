module clm_chan_map_tb;
  import clm_pkg::*;

  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int BUILDS = 2;
  localparam int PORTS_OF[BUILDS] = '{LARGE_PORTS, SMALL_PORTS};
  localparam int DEV_AW_OF[BUILDS] = '{LARGE_DEV_AW, SMALL_DEV_AW};

  logic clk;
  longint cycle;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT))
      $fatal(1, "clm_chan_map_tb: watchdog expired at cycle %0d", cycle);
  end

  chan_cfg_t               cfg;
  logic      [LINE_AW-1:0] dev_line;
  logic      [LINES_W-1:0] lines;

  logic                    split    [BUILDS];
  logic      [ PORT_W-1:0] port0    [BUILDS];
  logic      [LINES_W-1:0] lines0   [BUILDS];
  logic      [LINE_AW-1:0] local0   [BUILDS];
  logic      [ PORT_W-1:0] port1    [BUILDS];
  logic      [LINES_W-1:0] lines1   [BUILDS];
  logic      [LINE_AW-1:0] local1   [BUILDS];

  for (genvar b = 0; b < BUILDS; b++) begin : g_dut
    clm_chan_map #(
        .NUM_PORTS(PORTS_OF[b]),
        .DEV_AW   (DEV_AW_OF[b])
    ) u_dut (
        .i_cfg     (cfg),
        .i_dev_line(dev_line),
        .i_lines   (lines),
        .o_split   (split[b]),
        .o_port0   (port0[b]),
        .o_lines0  (lines0[b]),
        .o_local0  (local0[b]),
        .o_port1   (port1[b]),
        .o_lines1  (lines1[b]),
        .o_local1  (local1[b])
    );
  end

  // reference, one line at a time in byte addresses
  function automatic int unsigned model_port(longint unsigned line, int gran_log, int ports_log,
                                             bit fold);
    longint unsigned chunk;
    int unsigned     select;
    chunk  = (line << 6) >> gran_log;
    select = int'(chunk % (64'd1 << ports_log));
    if (fold) select = select ^ int'((chunk >> ports_log) % (64'd1 << ports_log));
    return select;
  endfunction

  function automatic longint unsigned model_local(longint unsigned line, int gran_log,
                                                  int ports_log);
    longint unsigned byte_addr;
    longint unsigned local_byte;
    byte_addr = line << 6;
    local_byte = ((byte_addr >> (gran_log + ports_log)) << gran_log) |
        (byte_addr % (64'd1 << gran_log));
    return local_byte >> 6;
  endfunction

  typedef struct {
    bit              split;
    int unsigned     port0;
    int unsigned     lines0;
    longint unsigned local0;
    int unsigned     port1;
    int unsigned     lines1;
    longint unsigned local1;
  } pieces_t;

  // group the lines into runs on one port with consecutive local lines
  function automatic pieces_t model_pieces(longint unsigned line, int count, int gran_log,
                                           int ports_log, bit fold);
    pieces_t         result;
    int unsigned     port      [MAX_LINES];
    longint unsigned local_line[MAX_LINES];
    int              cut;
    for (int i = 0; i < count; i++) begin
      port[i] = model_port(line + longint'(i), gran_log, ports_log, fold);
      local_line[i] = model_local(line + longint'(i), gran_log, ports_log);
    end
    cut = count;
    for (int i = 1; i < count; i++) begin
      if (cut == count && port[i] != port[0]) cut = i;
    end
    for (int i = 1; i < count; i++) begin
      if (i != cut && (port[i] != port[i-1] || local_line[i] != local_line[i-1] + 1)) begin
        $error("clm_chan_map_tb: line %0d of the burst at 0x%0h needs a third piece", i, line);
        errors++;
      end
    end
    result.split  = (cut != count);
    result.port0  = port[0];
    result.lines0 = cut;
    result.local0 = local_line[0];
    result.port1  = result.split ? port[cut] : 0;
    result.lines1 = count - cut;
    result.local1 = result.split ? local_line[cut] : 0;
    return result;
  endfunction

  function automatic bit legal_for(int b, int ports_log, longint unsigned line, int count);
    if ((1 << ports_log) > PORTS_OF[b]) return 1'b0;
    return (line < (64'd1 << (DEV_AW_OF[b] - 6))) &&
        ((line + longint'(count)) <= (64'd1 << (DEV_AW_OF[b] - 6)));
  endfunction

  task automatic check_build(int b, pieces_t expected);
    checks++;
    if (split[b] !== expected.split || port0[b] !== PORT_W'(expected.port0) ||
        lines0[b] !== LINES_W'(expected.lines0) || local0[b] !== LINE_AW'(expected.local0) ||
        lines1[b] !== LINES_W'(expected.lines1) ||
        (expected.split && (port1[b] !== PORT_W'(expected.port1) ||
                            local1[b] !== LINE_AW'(expected.local1)))) begin
      errors++;
      $error(
          "clm_chan_map_tb: build %0d ports_log %0d gran %0d fold %0d line 0x%0h lines %0d: got split %0d p0 %0d n0 %0d l0 0x%0h p1 %0d n1 %0d l1 0x%0h, expected split %0d p0 %0d n0 %0d l0 0x%0h p1 %0d n1 %0d l1 0x%0h",
          b, cfg.ports_log, cfg.gran_log, cfg.fold, dev_line, lines, split[b], port0[b], lines0[b],
          local0[b], port1[b], lines1[b], local1[b], expected.split, expected.port0,
          expected.lines0, expected.local0, expected.port1, expected.lines1, expected.local1);
    end
  endtask

  task automatic run_case(int ports_log, int gran_log, bit fold, longint unsigned line, int count);
    pieces_t expected;
    @(negedge clk);
    cfg.ports_log = 2'(ports_log);
    cfg.gran_log = 4'(gran_log);
    cfg.fold = fold;
    dev_line = LINE_AW'(line);
    lines = LINES_W'(count);
    @(posedge clk);
    expected = model_pieces(line, count, gran_log, ports_log, fold);
    for (int b = 0; b < BUILDS; b++) begin
      if (legal_for(b, ports_log, line, count)) check_build(b, expected);
    end
  endtask

  // granule indices that carry into the select and fold fields
  function automatic longint unsigned chunk_pattern(int index, int top_bits);
    longint unsigned top;
    top = (64'd1 << top_bits) - 1;
    case (index)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 3;
      4: return 7;
      5: return 15;
      6: return 31;
      7: return 63;
      8: return 64'h55;
      9: return 64'haa;
      10: return 64'h1ff;
      11: return 64'h3fe;
      12: return top;
      13: return top - 1;
      14: return top >> 1;
      15: return (top >> 1) + 1;
      16: return 64'h5555_5555 & top;
      17: return 64'hdead_beef & top;
      default: return {$urandom, $urandom} & top;
    endcase
  endfunction

  task automatic sweep();
    int gran_lines;
    for (int ports_log = 0; ports_log <= 3; ports_log++) begin
      for (int gran_log = CGRAN_LOG_MIN; gran_log <= CGRAN_LOG_MAX; gran_log++) begin
        for (int fold = 0; fold <= 1; fold++) begin
          gran_lines = 1 << (gran_log - 6);
          for (int pattern = 0; pattern < 24; pattern++) begin
            longint unsigned chunk;
            chunk = chunk_pattern(pattern, SMALL_DEV_AW - gran_log);
            for (int offset = 0; offset < gran_lines; offset++) begin
              if (offset > 1 && offset < gran_lines - 5) continue;
              for (int count = 1; count <= MAX_LINES; count++) begin
                run_case(ports_log, gran_log, fold[0],
                         chunk * longint'(gran_lines) + longint'(offset), count);
              end
            end
          end
          // granule ends at the top of the large device
          for (int pattern = 0; pattern < 20; pattern++) begin
            longint unsigned chunk;
            chunk = chunk_pattern(pattern, LARGE_DEV_AW - gran_log);
            for (int count = 1; count <= MAX_LINES; count++) begin
              for (int back = 1; back <= MAX_LINES && back <= gran_lines; back++) begin
                run_case(ports_log, gran_log, fold[0],
                         chunk * longint'(gran_lines) + longint'(gran_lines) - longint'(back),
                         count);
              end
            end
          end
        end
      end
    end
  endtask

  task automatic random_cases(int count);
    for (int i = 0; i < count; i++) begin
      int              ports_log;
      int              gran_log;
      longint unsigned line;
      ports_log = $urandom_range(3);
      gran_log = $urandom_range(CGRAN_LOG_MAX, CGRAN_LOG_MIN);
      line = {$urandom, $urandom} & ((64'd1 << (LARGE_DEV_AW - 6)) - 1);
      if ($urandom_range(1) == 1) line = line & ((64'd1 << (SMALL_DEV_AW - 6)) - 1);
      run_case(ports_log, gran_log, 1'($urandom_range(1)), line, $urandom_range(MAX_LINES, 1));
    end
  endtask

  // hand-worked cases, checked against constants rather than the reference
  task automatic directed();
    pieces_t expected;

    // fold with a carry into the folded bit: both sides land on port 1
    run_case(1, 8, 1'b1, 64'h1c0 >> 6, 4);
    expected = '{
        split: 1'b0,
        port0: 1,
        lines0: 4,
        local0: 3,
        port1: 0,
        lines1: 0,
        local1: 0
    };
    check_build(1, expected);

    // no fold: lines 7 and 8 sit on ports 1 and 0
    run_case(1, 8, 1'b0, 64'h1c0 >> 6, 4);
    expected = '{
        split: 1'b1,
        port0: 1,
        lines0: 1,
        local0: 3,
        port1: 0,
        lines1: 3,
        local1: 4
    };
    check_build(1, expected);

    // eight ports, 4 KiB granule, burst across the boundary into port 3
    run_case(3, 12, 1'b0, 64'h2000 / 64 + 62, 5);
    expected = '{
        split: 1'b1,
        port0: 2,
        lines0: 2,
        local0: 62,
        port1: 3,
        lines1: 3,
        local1: 0
    };
    check_build(0, expected);
  endtask

  initial begin
    void'($urandom(32'h6c0a_11));
    errors = 0;
    checks = 0;
    cfg = '0;
    dev_line = '0;
    lines = 3'd1;
    directed();
    sweep();
    random_cases(40000);
    if ($test$plusargs("verbose")) $display("clm_chan_map_tb: %0d checks", checks);
    if (errors != 0) $fatal(1, "clm_chan_map_tb: %0d errors in %0d checks", errors, checks);
    $display("PASS clm_chan_map_tb");
    $finish;
  end

endmodule
