module clm_host_decode_tb;
  import clm_pkg::*;

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int BUILDS = 2;
  localparam int FMAP_OF[BUILDS] = '{LARGE_FMAP_ENTRIES, SMALL_FMAP_ENTRIES};
  localparam int STAGES = 3;
  localparam int DIV_W = 49;
  localparam int WAYS_SETTINGS = 8;
  localparam int WAYS_OF[WAYS_SETTINGS] = '{1, 2, 3, 4, 6, 8, 12, 16};
  localparam longint unsigned UNIT_BYTES = 64'd1 << UNIT_SHIFT;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  int     checks;
  int     translated_checks;
  int     outcome_count     [4];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $fatal(1, "clm_host_decode_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  // stimulus
  logic                      flush;
  logic                      stall;
  logic                      valid;
  logic                      write;
  logic     [     TAG_W-1:0] tag;
  logic     [   HADDR_W-1:0] addr;
  logic     [           7:0] len;
  logic     [           2:0] size;
  logic     [           1:0] burst;
  logic     [   LINES_W-1:0] lines;
  logic                      burst_error;
  win_cfg_t [   WINDOWS-1:0] win;
  logic     [ EXT_LOG_W-1:0] ext_log;

  logic                      ready       [BUILDS];
  logic                      out_valid   [BUILDS];
  logic                      out_write   [BUILDS];
  logic     [     TAG_W-1:0] out_tag     [BUILDS];
  dec_err_e                  out_err     [BUILDS];
  logic     [   LINES_W-1:0] out_lines   [BUILDS];
  logic     [      LX_W-1:0] out_lx      [BUILDS];
  logic     [EXT_LINE_W-1:0] out_ext_line[BUILDS];

  for (genvar b = 0; b < BUILDS; b++) begin : g_dut
    clm_host_decode #(
        .FMAP_ENTRIES(FMAP_OF[b])
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_flush      (flush),
        .i_stall      (stall),
        .o_ready      (ready[b]),
        .i_valid      (valid),
        .i_write      (write),
        .i_tag        (tag),
        .i_addr       (addr),
        .i_len        (len),
        .i_size       (size),
        .i_burst      (burst),
        .i_lines      (lines),
        .i_burst_error(burst_error),
        .i_win        (win),
        .i_ext_log    (ext_log),
        .o_valid      (out_valid[b]),
        .o_write      (out_write[b]),
        .o_tag        (out_tag[b]),
        .o_err        (out_err[b]),
        .o_lines      (out_lines[b]),
        .o_lx         (out_lx[b]),
        .o_ext_line   (out_ext_line[b])
    );
  end

  // reference model, plain arithmetic on 64-bit values
  typedef struct {
    dec_err_e        err;
    int              lines;
    bit              translated;
    longint unsigned lx;
    longint unsigned ext_line;
  } expect_t;

  typedef struct {
    bit              error;
    int              lines;
    longint unsigned first_line;
    longint unsigned last;
  } shape_t;

  // burst rules, which the allocation applies and hands to the decode
  function automatic shape_t burst_shape(longint unsigned address, int length, int beat_log,
                                         int burst_type);
    shape_t          result;
    longint unsigned bytes;
    longint unsigned start;

    bytes = (longint'(length) + 1) << beat_log;
    result.error = (burst_type == 0) || (burst_type == 3) || (beat_log > 6) || (bytes > 256);
    if (burst_type == 2) begin
      if (!(length inside {1, 3, 7, 15})) result.error = 1'b1;
      if (address % (64'd1 << beat_log) != 0) result.error = 1'b1;
      start = address & ~(bytes - 1);
      result.first_line = start >> 6;
    end else begin
      start = address & ~((64'd1 << beat_log) - 1);
      result.first_line = address >> 6;
    end
    result.last = start + bytes - 1;
    if (burst_type == 1 && (address >> 12) != (result.last >> 12)) result.error = 1'b1;

    // a failed burst holds one buffer slot
    if (result.error) result.lines = 1;
    else result.lines = int'((result.last >> 6) - result.first_line + 1);
    return result;
  endfunction

  function automatic expect_t model(longint unsigned address, int length, int beat_log,
                                    int burst_type, win_cfg_t windows[WINDOWS], int extent_log,
                                    int fmap_entries);
    expect_t         result;
    shape_t          shape;
    longint unsigned first_line;
    longint unsigned last;
    bit              burst_error;
    bit              decode_error;
    bit              hit;
    int              sel;
    longint unsigned unit;
    longint unsigned offset;
    longint unsigned ways;
    longint unsigned multiple;
    longint unsigned chunk;
    longint unsigned gran_offset;
    longint unsigned position;
    longint unsigned local_chunk;
    longint unsigned local_offset;
    longint unsigned logical;
    int              gran;
    int              ways_log;

    shape = burst_shape(address, length, beat_log, burst_type);
    burst_error = shape.error;
    first_line = shape.first_line;
    last = shape.last;
    result.lines = shape.lines;

    hit = 1'b0;
    sel = 0;
    unit = address >> UNIT_SHIFT;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if (windows[w].enable && unit >= longint'(windows[w].base) &&
          unit - longint'(windows[w].base) < longint'(windows[w].size)) begin
        hit = 1'b1;
        sel = w;
      end
    end

    decode_error = !hit;
    result.translated = hit && !burst_error;
    result.lx = 0;
    result.ext_line = 0;
    if (hit) begin
      gran = int'(windows[sel].gran_log);
      ways_log = int'(windows[sel].ways_log);
      multiple = windows[sel].ways3 ? 3 : 1;
      ways = multiple << ways_log;
      offset = (first_line << 6) - (longint'(windows[sel].base) << UNIT_SHIFT);
      chunk = offset >> gran;
      gran_offset = offset % (64'd1 << gran);
      position = (((chunk >> ways_log) % multiple) << ways_log) | (chunk % (64'd1 << ways_log));
      local_chunk = (chunk >> ways_log) / multiple;
      local_offset = (local_chunk << gran) | gran_offset;
      if (ways > 1) begin
        if (position != longint'(windows[sel].pos)) decode_error = 1'b1;
        if (((first_line << 6) >> gran) != (last >> gran)) decode_error = 1'b1;
      end
      logical = (longint'(windows[sel].lbase) << LBASE_SHIFT) + local_offset;
      result.lx = logical >> extent_log;
      result.ext_line = (logical % (64'd1 << extent_log)) >> 6;
    end

    if (burst_error) result.err = DERR_BURST;
    else if (decode_error) result.err = DERR_DECODE;
    else if (result.lx >= longint'(fmap_entries)) result.err = DERR_RANGE;
    else result.err = DERR_NONE;
    return result;
  endfunction

  // shadow pipeline, cycle by cycle
  typedef struct {
    bit               valid;
    bit               write;
    logic [TAG_W-1:0] tag;
    expect_t          expected[BUILDS];
  } shadow_t;

  shadow_t pipe[STAGES];

  task automatic compare_output(int b, shadow_t entry);
    expect_t e;
    checks++;
    if (out_valid[b] !== entry.valid) begin
      errors++;
      $error("clm_host_decode_tb: build %0d cycle %0d valid %0d, expected %0d", b, cycle,
             out_valid[b], entry.valid);
      return;
    end
    if (!entry.valid) return;
    e = entry.expected[b];
    outcome_count[e.err]++;
    if (out_write[b] !== entry.write || out_tag[b] !== entry.tag || out_err[b] !== e.err ||
        out_lines[b] !== LINES_W'(e.lines)) begin
      errors++;
      $error(
          "clm_host_decode_tb: build %0d cycle %0d tag %0d: write %0d err %0d lines %0d, expected write %0d err %0d lines %0d",
          b, cycle, out_tag[b], out_write[b], out_err[b], out_lines[b], entry.write, e.err,
          e.lines);
    end
    if (e.translated) begin
      translated_checks++;
      if (out_lx[b] !== LX_W'(e.lx) || out_ext_line[b] !== EXT_LINE_W'(e.ext_line)) begin
        errors++;
        $error(
            "clm_host_decode_tb: build %0d cycle %0d tag %0d: lx 0x%0h ext_line 0x%0h, expected lx 0x%0h ext_line 0x%0h",
            b, cycle, out_tag[b], out_lx[b], out_ext_line[b], LX_W'(e.lx), EXT_LINE_W'(e.ext_line));
      end
    end
  endtask

  always @(posedge clk) begin
    win_cfg_t windows[WINDOWS];
    shadow_t  entry;

    // outputs seen before this edge
    for (int b = 0; b < BUILDS; b++) begin
      if (rst_n) compare_output(b, pipe[STAGES-1]);
      if (ready[b] !== !stall) begin
        errors++;
        $error("clm_host_decode_tb: o_ready %0d with stall %0d", ready[b], stall);
      end
    end

    if (!rst_n || flush) begin
      for (int s = 0; s < STAGES; s++) pipe[s].valid = 1'b0;
    end else if (!stall) begin
      for (int s = STAGES - 1; s > 0; s--) pipe[s] = pipe[s-1];
      entry.valid = valid;
      entry.write = write;
      entry.tag   = tag;
      if (valid) begin
        for (int w = 0; w < WINDOWS; w++) windows[w] = win[w];
        for (int b = 0; b < BUILDS; b++) begin
          entry.expected[b] = model(longint'(addr), int'(len), int'(size), int'(burst), windows,
                                    int'(ext_log), FMAP_OF[b]);
        end
      end
      pipe[0] = entry;
    end
  end

  // driver
  int stall_percent;
  int flush_per_mille;
  int bubble_percent;

  task automatic idle_cycle();
    @(negedge clk);
    valid = 1'b0;
    stall = ($urandom_range(99) < stall_percent);
    flush = ($urandom_range(999) < flush_per_mille);
  endtask

  task automatic send(longint unsigned address, int length, int beat_log, int burst_type);
    shape_t shape;
    while ($urandom_range(99) < bubble_percent) idle_cycle();
    forever begin
      @(negedge clk);
      stall = ($urandom_range(99) < stall_percent);
      flush = ($urandom_range(999) < flush_per_mille);
      if (!stall) break;
      valid = 1'b0;
    end
    valid = 1'b1;
    write = 1'($urandom_range(1));
    tag = TAG_W'($urandom);
    addr = HADDR_W'(address);
    len = 8'(length);
    size = 3'(beat_log);
    burst = 2'(burst_type);
    shape = burst_shape(address, length, beat_log, burst_type);
    lines = LINES_W'(shape.lines);
    burst_error = shape.error;
  endtask

  task automatic drain();
    @(negedge clk);
    valid = 1'b0;
    stall = 1'b0;
    flush = 1'b0;
    repeat (STAGES + 1) @(negedge clk);
  endtask

  task automatic configure(win_cfg_t windows[WINDOWS], int extent_log);
    drain();
    for (int w = 0; w < WINDOWS; w++) win[w] = windows[w];
    ext_log = EXT_LOG_W'(extent_log);
  endtask

  // request shapes
  task automatic send_line(longint unsigned address);
    send(address & ~64'd63, 0, 6, 1);
  endtask

  // a legal burst touching the given byte
  task automatic send_legal(longint unsigned address);
    int              beat_log;
    int              length;
    longint unsigned bytes;
    if ($urandom_range(3) == 0) begin
      beat_log = $urandom_range(6);
      case ($urandom_range(
          3
      ))
        0: length = 1;
        1: length = 3;
        2: length = 7;
        default: length = 15;
      endcase
      while (((longint'(length) + 1) << beat_log) > 256) beat_log--;
      send(address & ~((64'd1 << beat_log) - 1), length, beat_log, 2);
    end else begin
      beat_log = $urandom_range(6);
      length = $urandom_range((256 >> beat_log) - 1);
      bytes = (longint'(length) + 1) << beat_log;
      if ((address % 4096) + bytes > 4096) address = (address & ~64'hfff) + 4096 - bytes;
      send(address, length, beat_log, 1);
    end
  endtask

  task automatic send_random();
    send({$urandom, $urandom}, $urandom_range(255), $urandom_range(7), $urandom_range(3));
  endtask

  function automatic win_cfg_t make_window(longint unsigned base, longint unsigned unit_count,
                                           int ways_index, int gran, int pos,
                                           longint unsigned lbase);
    win_cfg_t window;
    int       ways;
    ways = WAYS_OF[ways_index];
    window.enable = 1'b1;
    window.base = UNIT_W'(base);
    window.size = UNIT_W'(unit_count);
    window.ways3 = (ways % 3 == 0);
    window.ways_log = 3'($clog2(window.ways3 ? ways / 3 : ways));
    window.gran_log = 4'(gran);
    window.pos = 4'(pos);
    window.lbase = LBASE_W'(lbase);
    return window;
  endfunction

  function automatic longint unsigned random_lbase();
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return longint'($urandom_range(255));
      2: return longint'($urandom_range(1 << 20));
      default: return {$urandom, $urandom} & ((64'd1 << LBASE_W) - 1);
    endcase
  endfunction

  // bursts near the last and first chunks of a window
  task automatic window_ends(win_cfg_t window);
    longint unsigned base_byte;
    longint unsigned window_bytes;
    longint unsigned chunks;
    longint unsigned chunk;
    longint unsigned gran_bytes;
    int              ways;
    base_byte = longint'(window.base) << UNIT_SHIFT;
    window_bytes = longint'(window.size) << UNIT_SHIFT;
    gran_bytes = 64'd1 << window.gran_log;
    chunks = window_bytes / gran_bytes;
    ways = (window.ways3 ? 3 : 1) << window.ways_log;
    for (int j = 0; j < 2 * ways + 2; j++) begin
      chunk = chunks - 1 - longint'(j);
      send_line(base_byte + chunk * gran_bytes + gran_bytes - 64);
      send_line(base_byte + chunk * gran_bytes + ({$urandom, $urandom} % gran_bytes));
      send_legal(base_byte + chunk * gran_bytes + ({$urandom, $urandom} % gran_bytes));
    end
    for (int j = 0; j < 3; j++) begin
      send_line(base_byte + longint'(j) * gran_bytes);
      send_legal(base_byte + longint'(j) * gran_bytes + ({$urandom, $urandom} % gran_bytes));
    end

    // the last bytes of the window, and a five-line narrow burst across a granule end
    send(base_byte + window_bytes - 256, 3, 6, 1);
    send(base_byte + window_bytes - 256, 15, 4, 2);
    send(base_byte + window_bytes - gran_bytes - 224, 7, 5, 1);
    send(base_byte + window_bytes - 1, 0, 0, 1);
    for (int j = 0; j < 4; j++) send_legal(base_byte + ({$urandom, $urandom} % window_bytes));
  endtask

  // every ways and granule setting at the ends of windows of several sizes
  task automatic sweep_interleave();
    longint unsigned sizes  [WINDOWS];
    win_cfg_t        windows[WINDOWS];
    longint unsigned base;
    int              ways;
    sizes = '{1, 2, 3, 5, 7, 12, 64'h4000, 64'h2aab};
    for (int ways_index = 0; ways_index < WAYS_SETTINGS; ways_index++) begin
      for (int gran = HGRAN_LOG_MIN; gran <= HGRAN_LOG_MAX; gran++) begin
        ways = WAYS_OF[ways_index];
        base = longint'($urandom_range(1 << 20));
        for (int w = 0; w < WINDOWS; w++) begin
          windows[w] = make_window(base, sizes[w], ways_index, gran, $urandom_range(ways - 1),
                                   random_lbase());
          base = base + sizes[w] + longint'($urandom_range(3));
        end
        configure(windows, $urandom_range(EXT_LOG_MAX, EXT_LOG_MIN));
        for (int w = 0; w < WINDOWS; w++) window_ends(windows[w]);
      end
    end
  endtask

  // windows as large as the host space and as the large device, at the top of the space
  task automatic sweep_large_windows();
    win_cfg_t windows[WINDOWS];
    int       ways;
    for (int ways_index = 0; ways_index < WAYS_SETTINGS; ways_index++) begin
      for (int gran = HGRAN_LOG_MIN; gran <= HGRAN_LOG_MAX; gran++) begin
        ways = WAYS_OF[ways_index];
        for (int shape = 0; shape < 3; shape++) begin
          for (int w = 0; w < WINDOWS; w++) windows[w] = '0;
          case (shape)
            0:
            windows[0] = make_window(1, (64'd1 << UNIT_W) - 1, ways_index, gran,
                                     $urandom_range(ways - 1), random_lbase());
            1:
            windows[0] = make_window(
                (64'd1 << UNIT_W) - 64'h4000,
                64'h4000,
                ways_index,
                gran,
                $urandom_range(
                    ways - 1
                ),
                random_lbase()
            );
            default: begin
              windows[0] =
                  make_window(64'h4000, 64'h4000, ways_index, gran, $urandom_range(ways - 1), 0);
              windows[1] = make_window(0, 64'h8000, ways_index, gran, $urandom_range(ways - 1),
                                       random_lbase());
            end
          endcase
          configure(windows, $urandom_range(EXT_LOG_MAX, EXT_LOG_MIN));
          window_ends(windows[0]);
          if (shape == 2) window_ends(windows[1]);
        end
      end
    end
  endtask

  // random windows, overlaps and disabled windows included
  task automatic random_traffic(int configs, int requests);
    win_cfg_t windows[WINDOWS];
    for (int c = 0; c < configs; c++) begin
      for (int w = 0; w < WINDOWS; w++) begin
        longint unsigned base;
        longint unsigned unit_count;
        int              ways_index;
        ways_index = $urandom_range(WAYS_SETTINGS - 1);
        base = longint'($urandom_range(1 << 16));
        if ($urandom_range(3) == 0) base = longint'($urandom) & ((64'd1 << UNIT_W) - 1);
        unit_count = longint'($urandom_range(64)) + 1;
        if ($urandom_range(3) == 0) unit_count = longint'($urandom_range(1 << 16)) + 1;
        if (base + unit_count > (64'd1 << UNIT_W)) unit_count = (64'd1 << UNIT_W) - base;
        windows[w] = make_window(
            base,
            unit_count,
            ways_index,
            $urandom_range(
                HGRAN_LOG_MAX, HGRAN_LOG_MIN
            ),
            $urandom_range(
                WAYS_OF[ways_index] - 1
            ),
            random_lbase()
        );
        windows[w].enable = ($urandom_range(7) != 0);
      end
      configure(windows, $urandom_range(EXT_LOG_MAX, EXT_LOG_MIN));
      for (int r = 0; r < requests; r++) begin
        int w;
        w = $urandom_range(WINDOWS - 1);
        case ($urandom_range(
            4
        ))
          0: send_random();
          1:
          send_line(
              (longint'(windows[w].base) << UNIT_SHIFT) +
                       ({$urandom, $urandom} % (longint'(windows[w].size) << UNIT_SHIFT)));
          default:
          send_legal(
              (longint'(windows[w].base) << UNIT_SHIFT) +
                     ({$urandom, $urandom} % (longint'(windows[w].size) << UNIT_SHIFT)));
        endcase
      end
    end
  endtask

  // burst rules worked by hand, which the reference must also match
  typedef struct {
    longint unsigned address;
    int              length;
    int              beat_log;
    int              burst_type;
    bit              fails;
    int              lines;
  } burst_case_t;

  task automatic burst_rules();
    win_cfg_t    windows[WINDOWS];
    burst_case_t cases  [      $];
    expect_t     e;
    for (int w = 0; w < WINDOWS; w++) windows[w] = '0;
    windows[0] = make_window(0, 64'h10, 0, 8, 0, 0);
    cases = '{
        '{64'h1000, 0, 6, 0, 1, 1},  // fixed
        '{64'h1000, 1, 2, 3, 1, 1},  // reserved burst type
        '{64'h1000, 0, 7, 1, 1, 1},  // beat of 128 bytes
        '{64'h1000, 3, 6, 1, 0, 4},  // 256 bytes aligned
        '{64'h1000, 4, 6, 1, 1, 1},  // 320 bytes
        '{64'h1000, 255, 0, 1, 0, 4},  // 256 single-byte beats
        '{64'h1000, 255, 1, 1, 1, 1},  // 512 bytes
        '{64'h1020, 7, 5, 1, 0, 5},  // unaligned narrow 256 bytes, five lines
        '{64'h1f00, 3, 6, 1, 0, 4},  // ends on the last byte of the page
        '{64'h1fc0, 1, 6, 1, 1, 1},  // crosses a 4 KiB page
        '{64'h1ff8, 1, 3, 1, 1, 1},  // crosses a 4 KiB page with narrow beats
        '{64'h1ffe, 0, 2, 1, 0, 1},  // unaligned narrow beat inside the page
        '{64'h1003, 3, 0, 1, 0, 1},  // byte beats
        '{64'h1000, 0, 6, 2, 1, 1},  // wrap of one beat
        '{64'h1000, 2, 6, 2, 1, 1},  // wrap of three beats
        '{64'h1000, 4, 4, 2, 1, 1},  // wrap of five beats
        '{64'h1010, 15, 6, 2, 1, 1},  // wrap of 1 KiB
        '{64'h1038, 7, 3, 2, 0, 1},  // wrap of 64 bytes
        '{64'h1030, 1, 4, 2, 0, 1},  // wrap of 32 bytes
        '{64'h10c0, 3, 6, 2, 0, 4},  // wrap of 256 bytes, container 0x1000
        '{64'h1ff0, 15, 4, 2, 0, 4},  // wrap of 256 bytes at the page end
        '{64'h1060, 7, 5, 2, 0, 4},  // wrap of 256 bytes with 32-byte beats
        '{64'h1002, 3, 2, 2, 1, 1},  // unaligned wrap
        '{64'h1044, 1, 3, 2, 1, 1}  // unaligned wrap
    };
    configure(windows, 16);
    foreach (cases[i]) begin
      e = model(
          cases[i].address,
          cases[i].length,
          cases[i].beat_log,
          cases[i].burst_type,
          windows,
          16,
          LARGE_FMAP_ENTRIES
      );
      if ((e.err == DERR_BURST) != cases[i].fails || e.lines != cases[i].lines) begin
        errors++;
        $error("clm_host_decode_tb: reference disagrees with burst case %0d", i);
      end
      send(cases[i].address, cases[i].length, cases[i].beat_log, cases[i].burst_type);
    end
  endtask

  // interleave cases worked by hand
  typedef struct {
    win_cfg_t        window;
    int              extent_log;
    longint unsigned address;
    int              length;
    dec_err_e        err_large;
    dec_err_e        err_small;
    longint unsigned lx;
    longint unsigned ext_line;
  } hand_case_t;

  task automatic hand_cases();
    win_cfg_t   windows[WINDOWS];
    hand_case_t cases[$];
    expect_t    e;
    for (int w = 0; w < WINDOWS; w++) windows[w] = '0;
    cases = '{
        // two ways, 256 B, position 1, chunk 1
        '{
            make_window(64'h10, 64'h10, 1, 8, 1, 64'h100),
            16,
            64'h1_0000_0100,
            0,
            DERR_NONE,
            DERR_NONE,
            64'h100,
            0
        },
        // same window, chunk 0 belongs to position 0
        '{
            make_window(64'h10, 64'h10, 1, 8, 1, 64'h100),
            16,
            64'h1_0000_0000,
            0,
            DERR_DECODE,
            DERR_DECODE,
            64'h100,
            0
        },
        // lines 7 and 8 straddle a granule
        '{
            make_window(64'h10, 64'h10, 1, 8, 1, 64'h100),
            16,
            64'h1_0000_01c0,
            1,
            DERR_DECODE,
            DERR_DECODE,
            64'h100,
            3
        },
        // twelve ways at 16 KiB, last chunk of a 256 MiB window: position 3, local chunk 1365
        '{
            make_window(64'h20, 1, 6, 14, 3, 0),
            16,
            64'h2_0fff_ffc0,
            0,
            DERR_NONE,
            DERR_NONE,
            341,
            511
        },
        // three ways at 16 KiB, last chunk: position 0, local chunk 5461, beyond 512 extents
        '{
            make_window(64'h20, 1, 2, 14, 0, 0),
            16,
            64'h2_0fff_ffc0,
            0,
            DERR_NONE,
            DERR_RANGE,
            1365,
            511
        },
        // three ways, 256 B, chunk 2 is position 2, local chunk 0, logical base 1 GiB
        '{
            make_window(64'h30, 64'h3, 2, 8, 2, 64'h4000),
            30,
            64'h3_0000_0240,
            0,
            DERR_NONE,
            DERR_NONE,
            1,
            1
        }
    };
    foreach (cases[i]) begin
      windows[0] = cases[i].window;
      e = model(cases[i].address, cases[i].length, 6, 1, windows, cases[i].extent_log,
                LARGE_FMAP_ENTRIES);
      if (e.err != cases[i].err_large || e.lx != cases[i].lx ||
          e.ext_line != cases[i].ext_line) begin
        errors++;
        $error("clm_host_decode_tb: reference disagrees with hand case %0d (lx %0d line %0d)", i,
               e.lx, e.ext_line);
      end
      e = model(cases[i].address, cases[i].length, 6, 1, windows, cases[i].extent_log,
                SMALL_FMAP_ENTRIES);
      if (e.err != cases[i].err_small) begin
        errors++;
        $error("clm_host_decode_tb: reference disagrees with hand case %0d, small build", i);
      end
      configure(windows, cases[i].extent_log);
      send(cases[i].address, cases[i].length, 6, 1);
    end
  endtask

  // the divider alone, against / and %
  logic             div_advance;
  logic             div_by3;
  logic [DIV_W-1:0] div_dividend;
  logic [DIV_W-1:0] div_addend;
  logic [      1:0] div_residue;
  logic [DIV_W-1:0] div_quotient;

  clm_div3 #(
      .WIDTH(DIV_W)
  ) u_div3 (
      .i_clk     (clk),
      .i_advance (div_advance),
      .i_by3     (div_by3),
      .i_dividend(div_dividend),
      .i_addend  (div_addend),
      .o_residue (div_residue),
      .o_quotient(div_quotient)
  );

  function automatic longint unsigned divider_operand(int kind);
    longint unsigned top;
    int              bit_index;
    top = (64'd1 << DIV_W) - 1;
    bit_index = $urandom_range(DIV_W - 1);
    case (kind)
      0: return top;
      1: return 64'd1 << bit_index;
      2: return (64'd1 << bit_index) - 1;
      3: return ((64'd1 << bit_index) * 3) & top;
      4: return (((64'd1 << bit_index) * 3) - 1) & top;
      5: return (top / 3) * 3;
      6: return 64'h5555_5555_5555 & top;
      7: return 64'haaaa_aaaa_aaaa & top;
      8: return longint'($urandom_range(16));
      default: return {$urandom, $urandom} & top;
    endcase
  endfunction

  task automatic divider_test(int count);
    longint unsigned dividend;
    longint unsigned addend;
    longint unsigned expected;
    bit              by3;
    for (int i = 0; i < count; i++) begin
      dividend = divider_operand($urandom_range(12));
      by3 = 1'($urandom_range(3) != 0);
      addend = divider_operand($urandom_range(12));
      if (by3) addend = addend % ((((64'd1 << DIV_W) - 1) - dividend) / 3 + 1);
      else addend = addend % (((64'd1 << DIV_W) - 1) - dividend + 1);
      @(negedge clk);
      div_advance = 1'b1;
      div_by3 = by3;
      div_dividend = DIV_W'(dividend);
      div_addend = DIV_W'(addend);
      @(posedge clk);
      checks++;
      if (div_residue != 2'(dividend % 3)) begin
        errors++;
        $error("clm_host_decode_tb: residue of 0x%0h is %0d", dividend, div_residue);
      end

      // the quotient holds while the divider does not advance
      expected = by3 ? dividend / 3 + addend : dividend + addend;
      repeat ($urandom_range(
          2, 1
      )) begin
        @(negedge clk);
        div_advance = 1'b0;
        div_dividend = DIV_W'({$urandom, $urandom});
        div_addend = DIV_W'({$urandom, $urandom});
        div_by3 = 1'($urandom_range(1));
        @(posedge clk);
        checks++;
        if (div_quotient != DIV_W'(expected)) begin
          errors++;
          $error("clm_host_decode_tb: (0x%0h, 0x%0h, by3 %0d) gave 0x%0h, expected 0x%0h",
                 dividend, addend, by3, div_quotient, expected);
        end
      end
    end
  endtask

  initial begin
    void'($urandom(32'h0dec_0de5));
    errors = 0;
    checks = 0;
    translated_checks = 0;
    outcome_count = '{default: 0};
    for (int s = 0; s < STAGES; s++) pipe[s].valid = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    stall = 1'b0;
    valid = 1'b0;
    write = 1'b0;
    tag = '0;
    addr = '0;
    len = '0;
    size = '0;
    burst = '0;
    lines = '0;
    burst_error = 1'b0;
    win = '0;
    ext_log = EXT_LOG_W'(EXT_LOG_MIN);
    div_advance = 1'b0;
    div_by3 = 1'b0;
    div_dividend = '0;
    div_addend = '0;
    stall_percent = 0;
    flush_per_mille = 0;
    bubble_percent = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    divider_test(20000);

    // back to back, no stalls
    burst_rules();
    hand_cases();
    sweep_interleave();
    sweep_large_windows();

    // stalls, bubbles and flushes
    stall_percent   = 30;
    bubble_percent  = 20;
    flush_per_mille = 20;
    random_traffic(40, 400);
    sweep_interleave();

    // reset in the middle of traffic
    fork
      random_traffic(1, 50);
      begin
        repeat (40) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    join

    stall_percent   = 0;
    flush_per_mille = 0;
    bubble_percent  = 0;
    random_traffic(20, 400);
    drain();

    if ($test$plusargs("verbose")) begin
      $display("clm_host_decode_tb: %0d checks, %0d with a translated address", checks,
               translated_checks);
      $display("clm_host_decode_tb: outcomes none %0d decode %0d burst %0d range %0d",
               outcome_count[DERR_NONE], outcome_count[DERR_DECODE], outcome_count[DERR_BURST],
               outcome_count[DERR_RANGE]);
    end
    if (errors != 0) $fatal(1, "clm_host_decode_tb: %0d errors", errors);
    $display("PASS clm_host_decode_tb");
    $finish;
  end

endmodule
