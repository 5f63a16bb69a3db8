// random requests of one host over the extents it holds
class clm_tb_traffic;
  clm_tb_env env;
  int h;
  clm_tb_rng rng;

  int count = 100;
  int max_outstanding = 8;
  int write_pct = 50;
  int narrow_pct = 20;
  int wrap_pct = 10;
  int multi_pct = 50;
  int partial_pct = 20;
  int unaligned_pct = 20;
  int error_pct = 0;
  int ids = 4;
  int hot_bytes = 0;
  int hot_pct = 100;
  int only_lx = -1;
  int avoid_port = -1;
  bit stop;
  bit done;

  function new(clm_tb_env env, int h);
    this.env = env;
    this.h = h;
    rng = new(env.seed * 64'h77 + 64'(h) * 64'h1F1F + 64'h3);
  endfunction

  function bit pick_target(output clm_tb_target_t target);
    clm_tb_target_t mine[$];
    foreach (env.targets[i])
    if (env.targets[i].host == h && (only_lx < 0 || env.targets[i].lx == only_lx))
      mine.push_back(env.targets[i]);
    if (mine.size() == 0) return 0;
    target = mine[rng.below(mine.size())];
    return 1;
  endfunction

  // a legal burst inside one extent, or 0 when the extent has no reachable byte there
  function bit legal(clm_tb_target_t target, bit write, output addr_t addr, output int len,
                     output int size, output int burst);
    addr_t extent = addr_t'(1) << env.model.ext_log;
    addr_t offset, chunk_start, logical, host_addr;
    int w = -1;
    addr_t chunk = 4096;
    int bytes;
    size  = rng.chance(narrow_pct) ? rng.range(0, 5) : 6;
    bytes = 1 << size;
    burst = rng.chance(wrap_pct) ? BURST_WRAP : BURST_INCR;
    if (burst == BURST_WRAP) begin
      int choices[$];
      int lengths[4] = '{1, 3, 7, 15};
      foreach (lengths[i]) if ((lengths[i] + 1) * bytes <= 256) choices.push_back(lengths[i]);
      if (choices.size() == 0) burst = BURST_INCR;
      else len = choices[rng.below(choices.size())];
    end
    if (burst == BURST_INCR) begin
      int max_beats = 256 / bytes;
      len = rng.chance(multi_pct) ? rng.range(0, max_beats - 1) : 0;
    end
    offset = (hot_bytes > 0 && rng.chance(hot_pct)) ?
        addr_t'(rng.below(hot_bytes)) : (rng.next() % extent);
    logical = (addr_t'(target.lx) << env.model.ext_log) + offset;
    for (int i = 0; i < WINDOWS; i++) if (env.model.host_addr(h, i, logical) != '1) w = i;
    if (w < 0) return 0;
    if (env.model.win[h][w].ways > 1 && (addr_t'(1) << env.model.win[h][w].gran_log) < chunk)
      chunk = addr_t'(1) << env.model.win[h][w].gran_log;
    chunk_start = logical & ~(chunk - 1);
    if (burst == BURST_WRAP) begin
      addr_t container = addr_t'(bytes) * addr_t'(len + 1);
      addr_t inside_chunk = (logical - chunk_start) & ~addr_t'(bytes - 1);
      logical = chunk_start + inside_chunk;
      if (((logical & ~(container - 1)) + container) > chunk_start + chunk) return 0;
    end else begin
      addr_t span = addr_t'(bytes) * addr_t'(len + 1);
      addr_t room = chunk - span;
      addr_t start = (room == 0) ? 0 : ((logical - chunk_start) % (room + 1));
      start &= ~addr_t'(bytes - 1);
      if (rng.chance(unaligned_pct) && bytes > 1) start += addr_t'(rng.below(bytes));
      logical = chunk_start + start;
    end
    host_addr = env.model.host_addr(h, w, logical);
    if (host_addr == '1) return 0;
    if (avoid_port >= 0) begin
      addr_t extent_mask = extent - 1;
      addr_t first_dev = (addr_t'(target.dx) << env.model.ext_log) | (logical & extent_mask);
      addr_t span = (burst == BURST_WRAP) ? addr_t'(bytes) * addr_t'(len + 1) : addr_t'(bytes) * addr_t'(len + 2);
      for (addr_t d = first_dev & ~addr_t'(63); d <= first_dev + span; d += 64)
      if (env.model.chan_port(d) == avoid_port) return 0;
      if (burst == BURST_WRAP && env.model.chan_port(
              first_dev & ~(addr_t'(bytes) * addr_t'(len + 1) - 1)
          ) == avoid_port)
        return 0;
    end
    addr = host_addr;
    return 1;
  endfunction

  // an illegal request of a random kind
  function void illegal(output addr_t addr, output int len, output int size, output int burst);
    clm_tb_target_t target;
    int kind = rng.below(6);
    len   = 0;
    size  = 6;
    burst = BURST_INCR;
    addr  = 64'h0_FF00_0000_0000 + (rng.next() & 64'hFF_FFC0);
    if (kind > 0 && pick_target(target)) begin
      void'(legal(target, 0, addr, len, size, burst));
      len   = 0;
      size  = 6;
      burst = BURST_INCR;
    end
    case (kind)
      1: burst = BURST_FIXED;
      2: len = 7;
      3: begin
        addr = (addr | 64'hFC0);
        len  = 1;
      end
      4: begin
        size = 7;
        len  = 0;
      end
      5: begin
        // an extent the host does not hold, inside one of its windows
        for (int attempt = 0; attempt < 16; attempt++) begin
          int lx = rng.below(env.fmap_entries);
          addr_t logical = (addr_t'(lx) << env.model.ext_log) + (rng.next() & 64'hFFC0);
          if (env.model.entry(h, lx).valid) continue;
          for (int w = 0; w < WINDOWS; w++) begin
            addr_t a = env.model.host_addr(h, w, logical);
            if (a != '1) begin
              addr = a;
              return;
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  task automatic run();
    clm_tb_target_t target;
    for (int n = 0; n < count; n++) begin
      addr_t addr;
      int len, size, burst;
      bit write;
      int id;
      if (!env.host[h].link_up || stop) break;
      while (env.sb.outstanding[h] + env.host[h].queued() >= max_outstanding && !stop)
      @(posedge env.apb.clk);
      if (stop) break;
      write = rng.chance(write_pct);
      id = rng.below(ids);
      if (rng.chance(error_pct)) begin
        illegal(addr, len, size, burst);
      end else begin
        bit found = 0;
        for (int attempt = 0; attempt < 8 && !found; attempt++)
        if (pick_target(target)) found = legal(target, write, addr, len, size, burst);
        if (!found) begin
          @(posedge env.apb.clk);
          continue;
        end
        if (!target.rw && write && !rng.chance(20)) write = 0;
      end
      if (write) void'(env.host[h].write(id, addr, len, size, burst, rng.chance(partial_pct)));
      else void'(env.host[h].read(id, addr, len, size, burst));
    end
    done = 1;
  endtask
endclass

class clm_tb_test;
  clm_tb_env env;
  clm_tb_model model;
  clm_tb_fm fm;
  clm_tb_scoreboard sb;
  bit own_finish;

  function new(clm_tb_env env);
    this.env = env;
    model = env.model;
    fm = env.fm;
    sb = env.sb;
  endfunction

  virtual task body();
  endtask

  function void check(bit condition, string message);
    if (!condition) sb.fail(message);
  endfunction

  // one window of 2^size_log units from the given base, with ways and granule
  task automatic window(int h, int w, longint base, longint size, int ways = 1, int gran_log = 12,
                        int pos = 0);
    fm.set_window(h, w, 1, base, size, ways, gran_log, pos);
  endtask

  // windows and extents for every host: host h maps lx 0..n-1 to its own dx range
  task automatic map_hosts(int extents, int first_dx = 0);
    for (int h = 0; h < env.num_hosts; h++) begin
      window(h, 0, 64 + 16 * h, 4);
      for (int i = 0; i < extents; i++) env.map(h, i, first_dx + h * extents + i, 1);
    end
  endtask

  task automatic run_traffic(clm_tb_traffic gens[$]);
    int running = gens.size();
    foreach (gens[i]) begin
      automatic clm_tb_traffic g = gens[i];
      fork
        begin
          g.run();
          running--;
        end
      join_none
    end
    while (running > 0) @(posedge env.apb.clk);
  endtask

  // host address of the n-th line of extent lx whose device address falls on a memory port
  function addr_t addr_on_port(int h, int lx, int port, int nth);
    clm_tb_entry_t e = model.entry(h, lx);
    addr_t extent = addr_t'(1) << model.ext_log;
    int seen = 0;
    for (addr_t off = 0; off < extent; off += 64) begin
      addr_t dev = (addr_t'(e.dx) << model.ext_log) + off;
      if (model.chan_port(dev) != port) continue;
      if (seen++ < nth) continue;
      return env.addr_of(h, lx, off);
    end
    sb.fail($sformatf("no line of host %0d lx %0d on port %0d", h, lx, port));
    return 0;
  endfunction

  // a full-line write then a read of the same line, both answered
  task automatic write_read(int h, addr_t addr, int id = 0);
    void'(env.host[h].write(id, addr));
    env.wait_host(h);
    void'(env.host[h].read(id, addr));
    env.wait_host(h);
  endtask
endclass

// translation of the model against worked examples; needs no design
class clm_tb_test_model_selftest extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
    own_finish = 1;
  endfunction

  task automatic body();
    clm_tb_decode_t d;
    clm_tb_cmd_t c;
    int allowed[$];
    int h5, h7;
    addr_t base = 64'h40_0000_0000;
    model.reset();

    // SET_WINDOW host=5 win=0 base=0x40_0000_0000 size=512GiB ways=6 gran=1KiB pos=4
    model.win[5][0] = '{
        enable: 1,
        base: 'h400,
        size: 2048,
        ways: 6,
        gran_log: 10,
        pos: 4,
        lbase: 0
    };
    model.update_bases(5);
    check(model.share(model.win[5][0]) == 64'd89478485 * 1024, "share of the six-way window");
    d = model.decode(5, base + 64'd4 * 1024 + 64'h40, 0, 6, BURST_INCR);
    check(d.kind == DEC_OK && d.logical == 64'h40, "chunk 4 is position 4, local chunk 0");
    d = model.decode(5, base + 64'd10 * 1024, 0, 6, BURST_INCR);
    check(d.kind == DEC_OK && d.logical == 64'h400, "chunk 10 is local chunk 1");
    d = model.decode(5, base + 64'd5 * 1024, 0, 6, BURST_INCR);
    check(d.kind == DEC_DECERR, "chunk 5 is position 5");
    d = model.decode(5, base + 64'd4 * 1024 + 1000, 1, 6, BURST_INCR);
    check(d.kind == DEC_DECERR, "a burst across the granule");
    d = model.decode(5, base + 64'd4612 * 1024, 0, 6, BURST_INCR);
    check(d.kind == DEC_OK && d.lx == 12 && d.logical == 64'd12 * 65536,
          "lx 12 starts at chunk 4612");
    check(model.host_addr(5, 0, 64'd12 * 65536 + 64'h123) == base + 64'd4612 * 1024 + 64'h123,
          "host address of lx 12");
    d = model.decode(5, base - 64, 0, 6, BURST_INCR);
    check(d.kind == DEC_DECERR, "below the window");
    d = model.decode(5, base + (64'd2048 << 28), 0, 6, BURST_INCR);
    check(d.kind == DEC_DECERR, "above the window");

    // burst rules
    d = model.decode(5, base + 64'd4 * 1024, 0, 6, BURST_FIXED);
    check(d.kind == DEC_BURST, "FIXED");
    d = model.decode(5, base + 64'd4 * 1024, 4, 6, BURST_INCR);
    check(d.kind == DEC_BURST, "320 bytes");
    d = model.decode(5, base + 64'd4 * 1024 + 64'hC0, 2, 6, BURST_WRAP);
    check(d.kind == DEC_BURST, "WRAP of three beats");
    d = model.decode(5, base + 64'd4 * 1024 + 64'hC1, 1, 1, BURST_WRAP);
    check(d.kind == DEC_BURST, "WRAP unaligned");
    d = model.decode(5, base + 64'd4 * 1024 + 64'h3C1, 127, 1, BURST_INCR);
    check(d.kind == DEC_DECERR, "narrow INCR past the granule");
    d = model.decode(5, base + 64'd4 * 1024 + 64'h21, 127, 1, BURST_INCR);
    check(d.kind == DEC_OK && d.nlines == 5,
          "unaligned narrow INCR of 256 bytes touches five lines");
    d = model.decode(5, base + 64'd4 * 1024 + 64'hC8, 3, 6, BURST_WRAP);
    check(d.kind == DEC_BURST, "WRAP of size 6 not aligned to its size");
    d = model.decode(5, base + 64'd4 * 1024 + 64'hC0, 3, 6, BURST_WRAP);
    check(d.kind == DEC_OK && d.nlines == 4 && d.logical == 0, "WRAP container of four lines");

    // device address and channel interleave, large build reset values
    model.chan_p = 3;
    model.chan_g = 8;
    model.chan_fold = 0;
    check(model.dev_line('h1F3, 64'd12 * 65536, 0) == (64'h1F3_0000 >> 6),
          "device line of dx 0x1F3");
    check(model.chan_port(64'h1F3_0000) == 0, "port of dx 0x1F3");
    check(model.chan_local(64'h1F3_0000) == 64'h3E_6000, "port-local address of dx 0x1F3");
    check(model.chan_port(64'h1F3_0500) == 5, "port of 0x1F30500");
    check(model.chan_local(64'h1F3_0540) == 64'h3E_6040, "port-local address of 0x1F30540");

    // small build, two ports, 256-byte granule, fold: the example of the split rule
    model.chan_p = 1;
    model.chan_g = 8;
    model.chan_fold = 1;
    check(model.chan_port(64'h1C0) == 1 && model.chan_port(64'h200) == 1,
          "fold at the carry, one port");
    check(model.chan_local(64'h1C0) == 64'hC0 && model.chan_local(64'h200) == 64'h100,
          "fold at the carry, consecutive local lines");

    // the inverse of the channel map over random addresses and every setting
    for (int p = 0; p <= 3; p++) begin
      for (int g = 8; g <= 12; g++) begin
        for (int f = 0; f <= 1; f++) begin
          model.chan_p = p;
          model.chan_g = g;
          model.chan_fold = f;
          for (int i = 0; i < 200; i++) begin
            addr_t dev = env.rng.next() & ((64'd1 << 42) - 1);
            check(model.chan_device(model.chan_port(dev), model.chan_local(dev)) == dev, $sformatf(
                  "channel inverse p %0d g %0d fold %0d addr 0x%0h", p, g, f, dev));
          end
        end
      end
    end

    // 3-way and 12-way at 16 KiB: partial last stripes
    model.win[1][0] = '{
        enable: 1,
        base: 'h10,
        size: 1,
        ways: 3,
        gran_log: 14,
        pos: 2,
        lbase: 0
    };
    check(model.share(model.win[1][0]) == 64'd5461 * 16384 + 0, "three-way share at position 2");
    model.win[1][0].pos = 0;
    check(model.share(model.win[1][0]) == 64'd5461 * 16384 + 16384,
          "three-way share at position 0");
    model.win[1][0] = '{
        enable: 1,
        base: 'h10,
        size: 1,
        ways: 12,
        gran_log: 14,
        pos: 3,
        lbase: 0
    };
    check(model.share(model.win[1][0]) == 64'd1365 * 16384 + 16384,
          "twelve-way share at position 3");
    model.win[1][0].pos = 4;
    check(model.share(model.win[1][0]) == 64'd1365 * 16384, "twelve-way share at position 4");
    // the last stripe holds positions 0 to 3 only, chunk 16383 is position 3
    d = model.decode(1, (64'h10 << 28) + 64'd16383 * 16384 + 64'h3FC0, 0, 6, BURST_INCR);
    check(d.kind == DEC_DECERR, "last chunk of the twelve-way window is not position 4");
    model.win[1][0].pos = 3;
    d = model.decode(1, (64'h10 << 28) + 64'd16383 * 16384 + 64'h3FC0, 0, 6, BURST_INCR);
    check(d.kind == DEC_OK && d.logical == 64'd1365 * 16384 + 64'h3FC0,
          "last granule of the twelve-way window");

    // logical bases round each share up to an extent
    model.ext_log   = 16;
    model.win[2][0] = '{enable: 1, base: 'h20, size: 1, ways: 3, gran_log: 14, pos: 0, lbase: 0};
    model.win[2][1] = '{enable: 1, base: 'h30, size: 1, ways: 1, gran_log: 12, pos: 0, lbase: 0};
    model.update_bases(2);
    check(model.win[2][1].lbase == ((64'd5462 * 16384 + 65535) & ~64'hFFFF),
          "logical base of window 1");

    // statuses of the commands as typed in the requirements, hosts scaled to the build
    model.reset();
    h5 = (env.num_hosts > 5) ? 5 : 1;
    h7 = (env.num_hosts > 7) ? 7 : 3;
    c.opcode = OP_SET_EXTENT_SIZE;
    c.arg = '{16, 0, 0, 0};
    model.expect_status(c, allowed);
    check(allowed.size() == 1 && allowed[0] == ST_OK, "SET_EXTENT_SIZE 64KiB");
    c.arg = '{31, 0, 0, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_BAD_ARG, "SET_EXTENT_SIZE 2GiB");
    c.opcode = OP_ADD_EXTENT;
    c.arg = '{'h100 | h5, 12, 'h1F3, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_OK, "ADD_EXTENT host=5 lx=12 dx=0x1F3 perm=RW");
    void'(model.apply(c, ST_OK, 1, 10, 20));
    model.expect_status(c, allowed);
    check(allowed[0] == ST_ALREADY, "ADD_EXTENT twice");
    c.opcode = OP_SHARE_EXTENT;
    c.arg = '{h7, 3, 'h1F3, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_OK, "SHARE_EXTENT host=7 lx=3 dx=0x1F3 perm=RO");
    void'(model.apply(c, ST_OK, 2, 30, 40));
    c.arg = '{h5, 4, 'h1F3, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_ALREADY, "SHARE_EXTENT to the owner");
    c.opcode = OP_RELEASE_EXTENT;
    c.arg = '{h5, 12, 0, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_HAS_SHARERS, "RELEASE_EXTENT of an owner with a sharer");
    c.arg = '{h7, 3, 0, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_OK, "RELEASE_EXTENT of the sharer");
    void'(model.apply(c, ST_OK, 3, 50, 60));
    c.arg = '{h5, 12, 0, 0};
    model.expect_status(c, allowed);
    check(allowed.size() == 2 && allowed[0] == ST_BUSY && allowed[1] == ST_OK,
          "owner release while the sharer release may be pending");
    c.opcode = OP_SET_QOS;
    c.arg = '{h5, 3, 75, 48};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_OK, "SET_QOS host=5 weight=3 cap=6GBps quota=48");
    c.arg = '{h5, 3, 75, 4};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_BAD_ARG, "SET_QOS quota 4");
    c.opcode = OP_HOST_DOWN;
    c.arg = '{h5, 0, 0, 0};
    model.expect_status(c, allowed);
    check(allowed[0] == ST_OK, "HOST_DOWN host=5");
    c.opcode = 'h0D;
    model.expect_status(c, allowed);
    check(allowed[0] == ST_BAD_OPCODE, "opcode 0x0D");
    model.reset();
    $display("PASS %s", env.test_name);
    $finish;
  endtask
endclass

// one host's writes and reads through the map, the channel interleave, the tracker and a memory port
class clm_tb_test_smoke extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    addr_t base;
    env.start();
    window(0, 0, 'h100, 4);
    env.map(0, 0, 5, 1);
    env.map(0, 1, 9, 1);
    base = env.addr_of(0, 0, 0);

    // single lines on every port
    for (int i = 0; i < 2 * env.num_ports; i++)
      write_read(0, base + addr_t'(i) * 256 + 64 * (i % 4), i % 3);

    // a four-line burst, a burst across a channel granule and a narrow read
    write_read(0, base + 64'h1000, 1);
    void'(env.host[0].write(2, base + 64'h20C0, 3, 6, BURST_INCR));
    env.wait_host(0);
    void'(env.host[0].read(2, base + 64'h20C0, 3, 6, BURST_INCR));
    void'(env.host[0].read(2, base + 64'h20C4, 0, 2, BURST_INCR));
    env.wait_host(0);

    // the second extent, and a line read before any write of this test
    write_read(0, env.addr_of(0, 1, 64'h40), 0);
    void'(env.host[0].read(0, env.addr_of(0, 1, 64'h8000)));
    env.wait_host(0);
    check(sb.lines_read[0] >= 2 * env.num_ports + 8, "reads reached memory");
  endtask
endclass


// unloaded latency of reads and writes at every memory port
class clm_tb_test_latency extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int max_in = 0, max_back = 0, max_aw = 0, max_b = 0, max_write = 0;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    window(0, 0, 'h100, 4);
    env.map(0, 0, 3, 1);
    for (int p = 0; p < env.num_ports; p++) begin
      clm_tb_req rd, wr;
      addr_t addr = addr_on_port(0, 0, p, 1);
      clm_tb_mem_event ev;
      wr = env.host[0].write(0, addr);
      env.wait_host(0);
      env.cycles(8);
      rd = env.host[0].read(0, addr);
      env.wait_host(0);
      env.cycles(8);
      check(rd.mem_events.size() == 1 && wr.mem_events.size() == 1, "one memory access each");
      ev = rd.mem_events[0];
      $display(
          "port %0d read: AR valid at memory %0d cycles after the host handshake, RVALID at the host %0d cycles after R",
          p, ev.t_valid - rd.t_acc, rd.t_first_rvalid - ev.t_done);
      if (ev.t_valid - rd.t_acc > max_in) max_in = int'(ev.t_valid - rd.t_acc);
      if (rd.t_first_rvalid - ev.t_done > max_back) max_back = int'(rd.t_first_rvalid - ev.t_done);
      ev = wr.mem_events[0];
      $display(
          "port %0d write: AW valid at memory %0d cycles after the host handshake, B at the host %0d cycles after memory took AW and W, %0d cycles in all",
          p, ev.t_valid - wr.t_acc, wr.t_resp - ev.t_data, wr.t_resp - wr.t_acc);
      if (ev.t_valid - wr.t_acc > max_aw) max_aw = int'(ev.t_valid - wr.t_acc);
      if (wr.t_resp - ev.t_data > max_b) max_b = int'(wr.t_resp - ev.t_data);
      if (wr.t_resp - wr.t_acc > max_write) max_write = int'(wr.t_resp - wr.t_acc);
    end
    $display(
        "latency: read %0d cycles in (target 8), %0d back (target 4); write AW %0d cycles in, B %0d cycles after memory, %0d in all",
        max_in, max_back, max_aw, max_b, max_write);
    check(max_in <= 8, $sformatf(
          "read latency to the memory port %0d cycles, the target is 8", max_in));
    check(max_back <= 4, $sformatf("read return latency %0d cycles, the target is 4", max_back));
  endtask
endclass

// random traffic of every host over own, shared and read-only extents
class clm_tb_test_random extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    clm_tb_traffic gens[$];
    int lbase1;
    int n = env.num_hosts;
    env.watchdog = 400000;
    env.start();

    // twelve-way window then a one-way window behind it
    for (int h = 0; h < n; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1, 12, 11, (5 * h) % 12);
      window(h, 1, 'h800 + 'h10 * h, 1, 1, 12, 0);
    end
    for (int h = 0; h < n; h++) begin
      lbase1 = int'(model.win[h][1].lbase >> model.ext_log);
      env.map(h, 0, 8 * h, 1);
      env.map(h, 1, 8 * h + 1, 1);
      env.map(h, lbase1, 8 * h + 2, 1);
      env.map(h, lbase1 + 1, 8 * h + 3, 0);
    end
    for (int h = 0; h < n; h++) begin
      env.share(h, 2, 8 * ((h + 1) % n), 1);
      env.share(h, 3, 8 * ((h + 2) % n) + 2, 0);
    end

    foreach (env.dram[p]) begin
      env.dram[p].configure(4, 80, 75);
      env.dram[p].refresh_period = 700;
      env.dram[p].refresh_len = 30;
      env.dram[p].poison_pct = 2;
      env.dram[p].rerr_pct = 1;
      env.dram[p].berr_pct = 1;
    end
    for (int h = 0; h < n; h++) begin
      clm_tb_traffic g = new(env, h);
      g.count = env.large_build ? 150 : 500;
      g.max_outstanding = 12;
      g.error_pct = 4;
      g.hot_bytes = 4096;
      g.hot_pct = 60;
      g.ids = 4;
      env.host[h].rready_pct = 75;
      env.host[h].bready_pct = 75;
      env.host[h].gap_pct = 10;
      gens.push_back(g);
    end
    env.drainer_on = 1;
    run_traffic(gens);
    env.drainer_on = 0;
  endtask
endclass

// every host interleave setting, with window ends
class clm_tb_test_interleave extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int ways_list[8] = '{1, 2, 3, 4, 6, 8, 12, 16};
    int combos[$];
    int slot = 0;
    int dx = 0;
    int rounds = 0;
    env.watchdog = 600000;
    env.start();
    for (int g = 8; g <= 14; g++) foreach (ways_list[i]) combos.push_back(g * 100 + ways_list[i]);
    while (slot < combos.size()) begin
      int first = slot;
      int per_round = env.num_hosts * WINDOWS;
      if (rounds > 0) env.reset_block();
      rounds++;
      fm.set_extent_size(21);
      for (int i = 0; i < per_round && slot < combos.size(); i++, slot++) begin
        int h = i / WINDOWS;
        int w = i % WINDOWS;
        int ways = combos[slot] % 100;
        int gran = combos[slot] / 100;
        int pos = env.rng.below(ways);
        if (ways == 12 && gran == 14) pos = 3;
        if (ways == 3 && gran == 14) pos = 0;
        window(h, w, 'h1000 + 'h100 * h + 'h10 * w, 1, ways, gran, pos);
      end
      for (int i = 0; i < per_round && first + i < combos.size(); i++) begin
        int h = i / WINDOWS;
        int w = i % WINDOWS;
        clm_tb_window_t win = model.win[h][w];
        addr_t sh = model.share(win);
        addr_t g = addr_t'(1) << win.gran_log;
        int lx_first = int'(win.lbase >> model.ext_log);
        int lx_last = int'((win.lbase + sh - 1) >> model.ext_log);
        addr_t top = (addr_t'(win.base) + addr_t'(win.size)) << 28;
        addr_t a;
        env.map(h, lx_first, dx++, 1);
        if (lx_last != lx_first) env.map(h, lx_last, dx++, 1);

        // the first granule, the second stripe and the last granule at this position
        write_read(h, model.host_addr(h, w, win.lbase), 1);
        write_read(h, model.host_addr(h, w, win.lbase + g - 64), 2);
        if (sh > g) write_read(h, model.host_addr(h, w, win.lbase + g + 64), 3);
        write_read(h, model.host_addr(h, w, win.lbase + sh - 64), 4);
        write_read(h, model.host_addr(h, w, win.lbase + sh - g), 5);

        // a narrow unaligned burst inside a granule
        a = model.host_addr(h, w, win.lbase + ((g > 256) ? 64'h80 : 64'h0) + 3);
        void'(env.host[h].write(6, a, (g > 256) ? 47 : 30, 2, BURST_INCR, 1));
        env.wait_host(h);
        void'(env.host[h].read(6, a, (g > 256) ? 47 : 30, 2, BURST_INCR));
        env.wait_host(h);

        // decode errors: another position, across the granule, past the window
        if (win.ways > 1) begin
          a = model.host_addr(h, w, win.lbase) + g;
          void'(env.host[h].read(7, a));
          a = model.host_addr(h, w, win.lbase + g - 64);
          if (((a + 64) & 64'hFFF) != 0) void'(env.host[h].read(7, a, 1, 6, BURST_INCR));
        end
        void'(env.host[h].read(7, top));
        void'(env.host[h].read(7, (addr_t'(win.base) << 28) - 64));
        env.wait_host(h);
        if (w == WINDOWS - 1) env.drain_log();
      end
      env.wait_idle();
      env.drain_log();
      $display("interleave round %0d: windows %0d to %0d", rounds, first, slot - 1);
    end
  endtask
endclass

// narrow, unaligned and wrapping bursts, reads and writes
class clm_tb_test_bursts extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    addr_t base;
    clm_tb_req req;
    clm_tb_traffic gens[$];
    env.start();
    window(0, 0, 'h200, 2);
    env.map(0, 0, 20, 1);
    env.map(0, 1, 21, 1);
    base = env.addr_of(0, 0, 64'h400);

    // five lines: narrow unaligned INCR of 256 bytes
    req  = env.host[0].write(1, base + 64'h21, 127, 1, BURST_INCR, 1);
    check(req.nlines == 5, "the 256-byte narrow burst touches five lines");
    env.wait_host(0);
    req = env.host[0].read(1, base + 64'h21, 127, 1, BURST_INCR);
    env.wait_host(0);
    for (int i = 0; i < 6; i++) void'(env.host[0].read(2, base + 64'h0 + 64 * i));
    env.wait_host(0);

    // INCR of size 6 from an unaligned address, four lines touched by three beats
    void'(env.host[0].write(3, base + 64'h1010, 2, 6, BURST_INCR, 0));
    void'(env.host[0].read(3, base + 64'h1010, 2, 6, BURST_INCR));
    env.wait_host(0);

    // wrapping bursts
    void'(env.host[0].write(4, base + 64'h2080, 3, 6, BURST_WRAP));
    void'(env.host[0].read(4, base + 64'h20C0, 3, 6, BURST_WRAP));
    void'(env.host[0].write(4, base + 64'h2130, 15, 4, BURST_WRAP, 1));
    void'(env.host[0].read(4, base + 64'h2170, 15, 4, BURST_WRAP));
    void'(env.host[0].write(4, base + 64'h2203, 1, 0, BURST_WRAP));
    void'(env.host[0].read(4, base + 64'h2202, 7, 0, BURST_WRAP));
    env.wait_host(0);

    // single narrow beats of every size
    for (int size = 0; size <= 6; size++) begin
      addr_t a = base + 64'h3000 + 64 * size + ((size < 6) ? (64'h20 >> (6 - size)) << (6 - size) : 0);
      void'(env.host[0].write(5, a, 0, size, BURST_INCR, 1));
      void'(env.host[0].read(5, a, 0, size, BURST_INCR));
    end
    env.wait_host(0);

    // exclusive access is served as a normal one
    req = env.host[0].make(1, 6, base + 64'h3400, 0, 6, BURST_INCR);
    req.lock = 1;
    for (int b = 0; b <= req.len; b++) begin
      req.beat_data.push_back(env.rng.line());
      req.beat_strb.push_back('1);
    end
    req.merge();
    env.host[0].aw_q.push_back(req);
    req = env.host[0].read(6, base + 64'h3400);
    req.lock = 1;
    env.wait_host(0);

    // random narrow and unaligned bursts
    begin
      clm_tb_traffic g = new(env, 0);
      g.count = 300;
      g.narrow_pct = 80;
      g.unaligned_pct = 80;
      g.wrap_pct = 30;
      g.multi_pct = 80;
      g.partial_pct = 50;
      g.hot_bytes = 2048;
      gens.push_back(g);
    end
    run_traffic(gens);
  endtask
endclass

// every channel interleave setting, bursts split across ports and the fold at a carry
class clm_tb_test_channel extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int max_p = clm_tb_log2(env.num_ports);
    int settings = 0;
    int splits = 0;
    int carries = 0;
    env.watchdog = 800000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(2, 30, 90);
    for (int p = 0; p <= max_p; p++) begin
      for (int g = 8; g <= 12; g++) begin
        for (int f = 0; f <= 1; f++) begin
          addr_t extent;
          if (settings > 0) env.reset_block();
          settings++;
          fm.set_channel(p, g, f);
          window(0, 0, 'h300, 1);
          env.map(0, 0, 40 + settings, 1);
          env.map(0, 1, 200 + settings, 1);
          extent = addr_t'(1) << model.ext_log;

          // a line at every port in use, near the start and across the extent
          for (int q = 0; q < (1 << p); q++) write_read(0, addr_on_port(0, 0, q, 0), q % 4);
          for (int i = 0; i < 4; i++)
          write_read(0, env.addr_of(0, i % 2, (env.rng.next() % extent) & ~addr_t'(63)), 2);

          // bursts across channel granules: split where the ports differ, one piece at a fold carry
          begin
            int split_here = 0, carry_here = 0;
            addr_t dx_base = addr_t'(model.entry(0, 0).dx) << model.ext_log;
            for (addr_t d = addr_t'(1) << g; d < extent && p > 0; d += addr_t'(1) << g) begin
              bit same = model.chan_port(dx_base + d - 64) == model.chan_port(dx_base + d);
              addr_t a = env.addr_of(0, 0, d - 160);
              // a host page never spans a 4 KiB channel granule boundary
              if ((d & 64'hFFF) == 0) continue;
              if (same && carry_here >= 2) continue;
              if (!same && split_here >= 3) continue;
              if (same) carry_here++;
              else split_here++;
              void'(env.host[0].write(5, a, 7, 5, BURST_INCR, 1));
              env.wait_host(0);
              void'(env.host[0].read(5, a, 7, 5, BURST_INCR));
              void'(env.host[0].read(6, env.addr_of(0, 0, d - 128), 3, 6, BURST_INCR));
              env.wait_host(0);
              if (split_here >= 3 && (carry_here >= 2 || !f)) break;
            end
            splits += split_here;
            carries += carry_here;
          end
          env.wait_idle();
          env.drain_log();
        end
      end
    end
    $display("channel: %0d settings, %0d split bursts, %0d bursts across a granule on one port",
             settings, splits, carries);
    check(splits > 0, "no burst was split");
    check(carries > 0, "no fold carry met");
  endtask
endclass

// one id over several ports: responses in request order
class clm_tb_test_same_id extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(1, 120, 80);
    window(0, 0, 'h100, 1);
    env.map(0, 0, 7, 1);
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 12; i++) begin
        addr_t a = addr_on_port(0, 0, (i + round) % env.num_ports, i);
        void'(env.host[0].read(
            9, a, ((a & 64'hFFF) < 64'hF00) ? env.rng.below(4) : 0, 6, BURST_INCR
        ));
        if (i % 3 == 0) void'(env.host[0].write(9, a, 0, 6, BURST_INCR, 1));
      end
      env.wait_host(0, 50000);
    end
  endtask
endclass

// decode and isolation errors with their log entries, and memory error responses
class clm_tb_test_errors extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    addr_t base0, base1, a;
    int lx1;
    clm_tb_req req;
    env.start();
    fm.set_extent_size(20);
    window(0, 0, 'h100, 1);
    window(0, 1, 'h200, 1, 3, 10, 1);
    window(0, 2, 'h300, 8);
    lx1 = int'(model.win[0][1].lbase >> model.ext_log);
    env.map(0, 0, 10, 1);
    env.map(0, 1, 11, 0);
    env.map(0, lx1, 12, 1);
    base0 = env.addr_of(0, 0, 0);
    base1 = env.addr_of(0, lx1, 0);

    // decode errors, reads and writes
    void'(env.host[0].read(1, 64'h0_F000_0000_0040));
    void'(env.host[0].write(1, 64'h0_F000_0000_0080, 2, 6, BURST_INCR));
    void'(env.host[0].read(2, base0 + 64'h100, 0, 6, BURST_FIXED));
    void'(env.host[0].write(2, base0 + 64'h100, 3, 4, BURST_FIXED));
    void'(env.host[0].read(2, base0 + 64'h100, 0, 7, BURST_INCR));
    void'(env.host[0].read(2, base0 + 64'h100, 4, 6, BURST_INCR));
    void'(env.host[0].write(2, base0 + 64'h100, 8, 5, BURST_INCR));
    void'(env.host[0].read(2, base0 + 64'h100, 2, 6, BURST_WRAP));
    void'(env.host[0].read(2, base0 + 64'h102, 3, 2, BURST_WRAP));
    void'(env.host[0].read(2, base0 + 64'hFC0, 1, 6, BURST_INCR));
    void'(env.host[0].read(2, base0 + 64'h100, 0, 6, 3));
    void'(env.host[0].read(3, base1 + 64'h400));
    void'(env.host[0].write(3, base1 + 64'h800, 0, 6, BURST_INCR));
    void'(env.host[0].read(3, base1 + 64'h3C0, 1, 6, BURST_INCR));
    env.wait_host(0);

    // isolation: invalid entry, write to a read-only entry, lx beyond the map
    void'(env.host[0].read(4, env.addr_of(0, 5, 64'h40), 3, 6, BURST_INCR));
    void'(env.host[0].write(4, env.addr_of(0, 5, 64'h80), 3, 6, BURST_INCR));
    void'(env.host[0].write(4, env.addr_of(0, 1, 64'hC0)));
    void'(env.host[0].read(4, env.addr_of(0, 1, 64'hC0)));
    void'(env.host[0].read(
        4, model.host_addr(0, 2, addr_t'(env.fmap_entries + 3) << model.ext_log)
    ));
    void'(env.host[0].write(
        4, model.host_addr(0, 2, addr_t'(env.fmap_entries + 3) << model.ext_log)
    ));
    env.wait_host(0);

    // one id mixing answered and failed requests keeps its order
    for (int i = 0; i < 8; i++) begin
      void'(env.host[0].read(5, env.addr_of(0, (i % 2) ? 0 : 6, 64'h40 * i)));
      void'(env.host[0].write(5, env.addr_of(0, (i % 3) ? 0 : 7, 64'h40 * i), 1, 6, BURST_INCR));
    end
    env.wait_host(0);

    // memory errors: a read answered with an error, a write answered with an error
    a = addr_on_port(0, 0, 1 % env.num_ports, 3);
    write_read(0, a, 6);
    begin
      clm_tb_entry_t e = model.entry(0, 0);
      addr_t dev = (addr_t'(e.dx) << model.ext_log) + ((a - base0) & ((64'd1 << model.ext_log) - 1));
      int p = model.chan_port(dev);
      addr_t line = model.chan_local(dev) >> 6;
      env.dram[p].rerr_line[line] = 1;
      req = env.host[0].read(6, a);
      env.wait_host(0);
      check(req.rresp[0] == RESP_SLVERR, "a read answered with a memory error gives SLVERR");
      env.dram[p].rerr_line.delete(line);
      env.dram[p].berr_count[line] = 1;
      req = env.host[0].write(6, a);
      env.wait_host(0);
      check(req.t_resp >= 0, "the write is answered");
    end
    env.cycles(20);
  endtask
endclass

// log order with errors of several hosts in one cycle and poison
class clm_tb_test_log_order extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int n = (env.num_hosts < 8) ? env.num_hosts : 8;
    env.start();
    for (int h = 0; h < n; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      env.map(h, 0, 16 + h, 1);
    end
    for (int round = 0; round < 6; round++) begin
      // every host fails in the same cycle
      for (int h = 0; h < n; h++) void'(env.host[h].read(h, 64'h0_F100_0000_0000 + 64'h40 * round));
      env.wait_idle();
      // two hosts read poisoned lines of two ports, with decode errors in the same cycles
      for (int h = 0; h < 2; h++) begin
        addr_t a = addr_on_port(h, 0, h % env.num_ports, round);
        clm_tb_entry_t e = model.entry(h, 0);
        addr_t dev = (addr_t'(e.dx) << model.ext_log) + ((a - env.addr_of(h, 0, 0)));
        env.dram[model.chan_port(dev)].poison_line[model.chan_local(dev)>>6] = 1;
        void'(env.host[h].read(1, a));
      end
      for (int h = 2; h < n; h++)
      void'(env.host[h].write(h, 64'h0_F200_0000_0000 + 64'h40 * round));
      env.wait_idle();
      foreach (env.dram[p]) env.dram[p].poison_line.delete();
      env.drain_log();
    end
    $display("log_order: %0d entries, %0d logged in the cycle of the entry before", sb.log_read,
             sb.log_same_cycle);
    check(sb.log_same_cycle > 0, "no two events were logged from one cycle");
  endtask
endclass

// the log filled, LOST counted and its interrupt bit
class clm_tb_test_log_overflow extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    bit [31:0] value;
    bit got = 1;
    int entries = 0;
    env.start();
    for (int i = 0; i < 100; i++) void'(env.host[0].read(i % 4, 64'h0_F300_0000_0000 + 64'h40 * i));
    env.wait_idle();
    env.cycles(10);
    begin
      bit [31:0] status, lost, ints;
      fm.read_ok(REG_STATUS, status);
      fm.read_ok(REG_LOST, lost);
      fm.read_ok(REG_INT_STATUS, ints);
      fm.write_ok(REG_INT_STATUS, (1 << INT_LOST) | (1 << INT_LOG));
      fm.read_ok(REG_INT_STATUS, value);
      while (got) begin
        fm.read_log(got);
        if (got) entries++;
      end
      $display("log_overflow: log level %0d, LOST %0d, %0d entries read after 100 events",
               status[22:16], lost, entries);
      check(status[22:16] == 64, $sformatf("log level %0d, expected a full log of 64", status[22:16]
            ));
      check(lost == 35, $sformatf("LOST %0d, expected 35 of 100 events (64 logged, one held)", lost
            ));
      check(entries == 65, $sformatf("%0d entries read, expected 65", entries));
      check(ints[INT_LOST] && ints[INT_LOG], $sformatf(
            "INT_STATUS 0x%0h, LOST and LOG expected", ints));
      check(!value[INT_LOST] && value[INT_LOG], $sformatf(
            "INT_STATUS 0x%0h after clearing LOST", value));
    end
    fm.read_ok(REG_INT_STATUS, value);
    check(!value[INT_LOG], "INT_STATUS.LOG set with an empty log");
    fm.read_ok(REG_LOST, value);
    check(value == 35, "LOST changed by reading the log");

    // several hosts at once: events lost before the log is full
    for (int i = 0; i < 30; i++)
      for (int h = 0; h < env.num_hosts && h < 4; h++)
        void'(env.host[h].read(i % 4, 64'h0_F400_0000_0000 + 64'h40 * i));
    env.wait_idle();
    env.cycles(10);
  endtask
endclass

// forward map updates while other hosts run
class clm_tb_test_map_update extends clm_tb_test;
  bit streaming;
  clm_tb_req stream[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic run_stream();
    int i = 0;
    while (streaming) begin
      if (env.host[0].ar_q.size() < 4) begin
        stream.push_back(env.host[0].read(
                         i % 8, addr_on_port(0, i % 4, i % env.num_ports, (i / 8) % 64)));
        i++;
      end
      @(posedge env.apb.clk);
    end
  endtask

  function int max_latency();
    int worst = 0;
    foreach (stream[i]) begin
      if (stream[i].mem_events.size() == 0) sb.fail("a stream read has no memory access");
      if (stream[i].mem_events[0].t_valid - stream[i].t_acc > worst)
        worst = int'(stream[i].mem_events[0].t_valid - stream[i].t_acc);
    end
    return worst;
  endfunction

  task automatic body();
    longint stalls0, stalls1, stalls2;
    int latency0, latency1;
    clm_tb_traffic gens[$];
    int n2 = (env.num_hosts > 2) ? 2 : 1;
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(20, 20, 100);
    window(0, 0, 'h100, 1);
    window(1, 0, 'h200, 1);
    if (n2 == 2) window(2, 0, 'h300, 1);
    for (int i = 0; i < 4; i++) env.map(0, i, i, 1);
    env.map(2, 0, 60, 1);
    env.map(2, 1, 61, 1);

    // baseline
    streaming = 1;
    fork
      run_stream();
    join_none
    env.cycles(400);
    streaming = 0;
    env.wait_host(0);
    stalls0  = env.host[0].ar_stall_cycles;
    latency0 = max_latency();
    stream.delete();

    // updates of host 1 while host 0 streams
    streaming = 1;
    fork
      run_stream();
    join_none
    for (int round = 0; round < 6; round++) begin
      fm.add_extent(1, 10 + round, 100 + round, 1);
      fm.share_extent(1, 40 + round, round % 4, 0);
      fm.set_qos(1, 2 + round, 0, 32);
      fm.release_extent(1, 40 + round);
      fm.wait_ops(20000);
      fm.add_extent(1, 20 + round, 120 + round, 0);
    end
    streaming = 0;
    env.wait_host(0);
    stalls1  = env.host[0].ar_stall_cycles - stalls0;
    latency1 = max_latency();
    stream.delete();
    $display(
        "map_update: host 0 read stalls %0d without and %0d with updates of host 1; worst latency to memory %0d and %0d cycles",
        stalls0, stalls1, latency0, latency1);
    check(stalls0 > 0 || stalls1 == 0,
          "host 0 lost cycles at its AR port while host 1's map was updated");
    check(latency1 <= latency0, "host 0's requests took longer while host 1's map was updated");

    // host 2 runs over its own extents while they are released and added again, host 0 streams
    streaming = 1;
    fork
      run_stream();
    join_none
    begin
      clm_tb_traffic g = new(env, n2);
      g.count = 100000;
      g.max_outstanding = 10;
      g.hot_bytes = 2048;
      gens.push_back(g);
      fork
        g.run();
      join_none
      for (int round = 0; round < 8; round++) begin
        env.cycles(60);
        fm.release_extent(n2, round % 2);
        env.cycles(env.rng.range(0, 40));
        fm.wait_ops(40000);
        env.forget(n2, round % 2);
        env.map(n2, round % 2, 200 + round, round % 3 != 0);
      end
      g.stop = 1;
      while (!g.done) @(posedge env.apb.clk);
    end
    streaming = 0;
    env.wait_idle();
    stalls2 = env.host[0].ar_stall_cycles - stalls0 - stalls1;
    // zero-fill takes its share of every port here, so host 0 may be held back by its own tags
    $display("map_update: host 0 read stalls %0d while host %0d's extents were released and added",
             stalls2, n2);
  endtask
endclass

// one memory port stalled for 500 cycles while the others carry data
class clm_tb_test_port_stall extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    clm_tb_traffic gens[$];
    longint t0;
    int running = 0;
    int worst = 0;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(4, 30, 100);
    map_hosts(2, 0);
    t0 = env.now + 20;
    env.dram[0].stall_from = t0;
    env.dram[0].stall_until = t0 + 500;
    env.cycles(20);
    for (int h = 0; h < env.num_hosts; h++) begin
      for (int i = 0; i < 3; i++) void'(env.host[h].read(15, addr_on_port(h, 0, 0, i)));
      void'(env.host[h].write(15, addr_on_port(h, 1, 0, 0)));
    end
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_traffic g = new(env, h);
      g.count = 100000;
      g.avoid_port = 0;
      g.max_outstanding = 12;
      g.ids = 4;
      gens.push_back(g);
      running++;
      fork
        g.run();
      join_none
    end
    while (env.now < t0 + 500) begin
      if (env.now > t0 + 60) begin
        for (int p = 1; p < env.num_ports; p++) begin
          if (env.now - env.dram[p].last_data > worst)
            worst = int'(env.now - env.dram[p].last_data);
          if (env.now - env.dram[p].last_data > 40)
            sb.fail($sformatf(
                    "port %0d carried no data for %0d cycles while port 0 was stalled",
                    p,
                    env.now - env.dram[p].last_data
                    ));
        end
      end
      @(posedge env.apb.clk);
    end
    foreach (gens[i]) gens[i].stop = 1;
    foreach (gens[i]) while (!gens[i].done) @(posedge env.apb.clk);
    $display("port_stall: longest gap on the running ports %0d cycles during the stall", worst);
  endtask
endclass

// memory that takes W before AW
class clm_tb_test_w_before_aw extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    clm_tb_traffic gens[$];
    env.start();
    foreach (env.dram[p]) begin
      env.dram[p].configure(3, 40, 80);
      env.dram[p].w_first = 1;
    end
    map_hosts(2, 0);
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_traffic g = new(env, h);
      g.count = env.large_build ? 60 : 200;
      g.write_pct = 70;
      g.hot_bytes = 2048;
      gens.push_back(g);
    end
    run_traffic(gens);
  endtask
endclass

// a burst split across two ports with poison in its second half
class clm_tb_test_poison_split extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    addr_t dx_base, d;
    clm_tb_req req;
    env.start();
    window(0, 0, 'h100, 1);
    env.map(0, 0, 6, 1);
    dx_base = addr_t'(6) << model.ext_log;
    for (d = 64'h100; d < 64'h1000; d += 64'h100)
      if (model.chan_port(dx_base + d - 64) != model.chan_port(dx_base + d)) break;
    check(d < 64'h1000, "no port boundary found");
    for (int round = 0; round < 2; round++) begin
      int p = model.chan_port(dx_base + d);
      env.dram[p].poison_line[model.chan_local(dx_base+d)>>6] = 1;
      env.dram[p].poison_line[model.chan_local(dx_base+d+64)>>6] = 1;

      // four full beats, two on each side
      void'(env.host[0].write(1, env.addr_of(0, 0, d - 128), 3, 6, BURST_INCR));
      env.wait_host(0);
      req = env.host[0].read(1, env.addr_of(0, 0, d - 128), 3, 6, BURST_INCR);
      env.wait_host(0);
      check(
          req.rresp[0] == RESP_OKAY && req.rresp[1] == RESP_OKAY && req.rresp[2] == RESP_SLVERR &&
                req.rresp[3] == RESP_SLVERR,
          $sformatf("responses %p, expected OKAY OKAY SLVERR SLVERR", req.rresp));

      // 256 bytes of narrow beats over five lines, three before the boundary
      req = env.host[0].read(2, env.addr_of(0, 0, d - 160), 7, 5, BURST_INCR);
      env.wait_host(0);
      for (int b = 0; b < 8; b++)
      check(req.rresp[b] == ((b >= 5) ? RESP_SLVERR : RESP_OKAY), $sformatf(
            "five-line read: beat %0d response %0d", b, req.rresp[b]));
      env.dram[p].poison_line.delete();
      req = env.host[0].read(2, env.addr_of(0, 0, d - 160), 7, 5, BURST_INCR);
      env.wait_host(0);
      foreach (req.rresp[b])
      check(req.rresp[b] == RESP_OKAY, "clean read after the poison was removed");
      d += 64'h400;
      while (model.chan_port(dx_base + d - 64) == model.chan_port(dx_base + d)) d += 64'h100;
    end
  endtask
endclass

// a read-only sharer reads a line while the owner writes it
class clm_tb_test_sharer_read extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    clm_tb_req writes[$], reads[$];
    line_t seen[line_t];
    addr_t owner_addr, sharer_addr, dev;
    line_t initial_line;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(2, 40, 80);
    window(0, 0, 'h100, 1);
    window(1, 0, 'h200, 1);
    env.map(0, 0, 30, 1);
    env.share(1, 4, 30, 0);
    owner_addr = env.addr_of(0, 0, 64'h140);
    sharer_addr = env.addr_of(1, 4, 64'h140);
    dev = (addr_t'(30) << model.ext_log) + 64'h140;
    initial_line = env.dram[model.chan_port(dev)].contents(model.chan_local(dev) >> 6);
    seen[initial_line] = initial_line;
    for (int i = 0; i < 150; i++) begin
      writes.push_back(env.host[0].write(i % 2, owner_addr));
      reads.push_back(env.host[1].read(i % 4, sharer_addr));
      if (i % 10 == 0) void'(env.host[1].write(5, sharer_addr));
      if (i % 5 == 0) env.cycles(env.rng.range(0, 12));
    end
    env.wait_idle(50000);
    foreach (writes[i]) seen[writes[i].line_data[0]] = writes[i].line_data[0];
    foreach (reads[i]) begin
      check(reads[i].rresp[0] == RESP_OKAY, "sharer read answered OKAY");
      check(seen.exists(reads[i].rdata[0]), $sformatf(
            "sharer read %0d returned a line no write produced", i));
    end
  endtask
endclass

// an owner and a sharer write one line in chains when the owner goes down
class clm_tb_test_owner_down extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    addr_t a0, a1;
    clm_tb_req last;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 40, 70);
    window(0, 0, 'h100, 1);
    window(1, 0, 'h200, 1);
    env.map(0, 0, 33, 1);
    env.share(1, 2, 33, 1);
    a0 = env.addr_of(0, 0, 64'h3C0);
    a1 = env.addr_of(1, 2, 64'h3C0);
    for (int i = 0; i < 60; i++) begin
      void'(env.host[0].write(3, a0));
      void'(env.host[1].write(3, a1));
      if (i % 6 == 0) void'(env.host[1].read(4, a1));
      if (i % 8 == 0) void'(env.host[0].read(4, a0, 1, 6, BURST_INCR));
    end
    env.cycles(150);

    // the owner's link drops and the fabric manager takes the host down
    env.host[0].drop_link();
    fm.host_down(0);
    fm.host_down(0, ST_ALREADY);
    fm.wait_ops(20000);
    env.wait_host(1, 50000);

    // back up: the owner reads the latest line
    fm.host_up(0);
    env.host[0].restart();
    last = env.host[0].read(1, a0);
    void'(env.host[1].read(1, a1));
    env.wait_idle();
    check(last.rresp[0] == RESP_OKAY, "the owner reads its line after HOST_UP");
  endtask
endclass

// reset of the block alone in mid-traffic, and the first accesses after it
class clm_tb_test_reset extends clm_tb_test;
  // with memory_idle the reset comes when no memory transfer is outstanding, requests wait inside
  bit memory_idle;

  function new(clm_tb_env env, bit memory_idle = 0);
    super.new(env);
    this.memory_idle = memory_idle;
  endfunction

  task automatic body();
    clm_tb_traffic gens[$];
    clm_tb_req held;
    clm_tb_cmd_t c;
    clm_tb_resp_t resp;
    int tag;
    bit slverr;
    bit [31:0] value;
    longint t_cmd;
    env.watchdog = 300000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(5, 40, 80);
    map_hosts(2, 0);
    for (int h = 1; h < env.num_hosts; h++) begin
      clm_tb_traffic g = new(env, h);
      g.count = 100000;
      g.max_outstanding = 10;
      g.hot_bytes = 4096;
      gens.push_back(g);
      env.host[h].rready_pct = 80;
      env.host[h].bready_pct = 80;
      fork
        g.run();
      join_none
    end
    env.cycles(600);
    if (memory_idle) begin
      bit busy = 1;
      foreach (env.dram[p]) begin
        env.dram[p].configure(5, 40, 0);
        env.dram[p].w_ready_pct = 100;
      end
      while (busy) begin
        busy = 0;
        foreach (env.dram[p]) if (env.dram[p].outstanding() > 0) busy = 1;
        @(posedge env.apb.clk);
      end
      check(sb.outstanding_total() > 0, "no request waiting inside the block at the reset");
    end

    // reset with host 0 holding an AR through reset and initialization
    // the first edge of the reset still sees the ports as they were, so the AR comes after it
    env.assert_reset();
    env.cycles(1);
    held = env.host[0].read(0, 64'h0_F500_0000_0000);
    env.cycles(6);
    env.release_reset();

    // the mailbox from the first cycle, a command waiting for initialization
    fm.read_ok(REG_ID, value);
    check(value == ID_VALUE, "ID in the first cycle after reset");
    c.opcode = OP_SET_ZERO_SHARE;
    c.arg = '{64, 0, 0, 0};
    t_cmd = env.now;
    fm.push(c, tag, slverr);
    check(!slverr, "a command pushed during initialization");
    env.init();
    fm.wait_resp(tag, resp);
    check(resp.t >= env.t_init, "the command answered after initialization");
    fm.settle(c, tag, t_cmd, resp, ST_OK);
    env.wait_host(0);
    check(held.t_acc == env.host[0].t_first_arready, $sformatf(
          "the held AR accepted at %0d, ARREADY first high at %0d",
          held.t_acc,
          env.host[0].t_first_arready
          ));
    check(held.rresp[0] == RESP_DECERR, "the first access after reset sees no window");
    sb.tally("reset.first_cycle_access");

    // program again; the first access at every port
    foreach (env.dram[p]) env.dram[p].configure(5, 40, 100);
    env.targets.delete();
    map_hosts(2, 0);
    for (int p = 0; p < env.num_ports; p++) write_read(0, addr_on_port(0, 0, p, 2), 1);
    env.cycles(1000);
    foreach (gens[i]) gens[i].stop = 1;
    foreach (gens[i]) while (!gens[i].done) @(posedge env.apb.clk);
  endtask
endclass

// every command as typed in the requirements, and every error status
class clm_tb_test_commands extends clm_tb_test;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h5 = (env.num_hosts > 5) ? 5 : 1;
    int h7 = (env.num_hosts > 7) ? 7 : 3;
    int other = (env.num_hosts > 8) ? 8 : 2;
    addr_t a5, a7;
    clm_tb_req req;
    bit [31:0] value;
    bit slverr;
    env.watchdog = 600000;
    env.start();

    // dx beyond the device with 1 GiB extents, while the pool is empty
    fm.set_extent_size(30);
    fm.set_window(other, 0, 1, 'hC00, 16, 1, 12, 0);
    fm.add_extent(other, 0, model.dx_limit(), 1, ST_BAD_ARG);
    fm.share_extent(other, 0, model.dx_limit() + 1, 1, ST_BAD_ARG);
    fm.set_extent_size(16, ST_NOT_EMPTY);
    fm.set_window(other, 0, 0, 0, 0, 0, 0, 0);

    // as typed
    fm.set_extent_size(16);
    fm.set_window(h5, 0, 1, 'h400, 2048, 6, 10, 4);
    fm.set_window(h7, 0, 1, 'h800, 16, 1, 12, 0);
    fm.set_window(other, 0, 1, 'hC00, 16, 1, 12, 0);
    env.map(h5, 12, 'h1F3, 1);
    a5 = env.addr_of(h5, 12, 0);
    check(a5 == 64'h40_0000_0000 + 64'd4612 * 1024, $sformatf(
          "lx 12 of the six-way window at 0x%0h", a5));
    write_read(h5, a5 + 64'h40, 1);
    env.share(h7, 3, 'h1F3, 0);
    a7  = env.addr_of(h7, 3, 64'h40);
    req = env.host[h7].read(1, a7);
    env.wait_host(h7);
    check(req.rresp[0] == RESP_OKAY, "the sharer reads the owner's line");
    req = env.host[h7].write(1, a7);
    env.wait_host(h7);
    check(req.bresp == RESP_SLVERR, "the read-only sharer's write answered SLVERR");
    fm.release_extent(h5, 12, ST_HAS_SHARERS);
    fm.set_qos(h5, 3, 75, 48);
    fm.release_extent(h7, 3);
    fm.wait_ops(20000);
    req = env.host[h7].read(1, a7);
    env.wait_host(h7);
    check(req.rresp[0] == RESP_SLVERR, "the sharer is cut off after its release");
    env.forget(h7, 3);
    fm.release_extent(h5, 12);
    fm.wait_ops(40000);
    env.forget(h5, 12);
    req = env.host[h5].read(1, a5);
    env.wait_host(h5);
    check(req.rresp[0] == RESP_SLVERR, "the owner is cut off after its release");
    env.map(h5, 12, 'h1F3, 1);
    req = env.host[h5].read(1, a5 + 64'h40);
    env.wait_host(h5);
    check(req.rresp[0] == RESP_OKAY && req.rdata[0] == '0,
          "the extent reads zero after the release");
    fm.host_down(h5);
    fm.wait_ops(20000);
    fm.host_down(h5, ST_ALREADY);
    fm.host_up(h5);
    fm.host_up(h5, ST_ALREADY);
    env.host[h5].restart();
    write_read(h5, a5 + 64'h80, 2);

    // the cap of 75/256 line a cycle and the quota of 48 trackers
    foreach (env.dram[p]) env.dram[p].configure(300, 300, 100);
    for (int i = 0; i < 160; i++) void'(env.host[h5].read(i % 8, addr_on_port(h5, 12, 0, i % 100)));
    begin
      longint t_from = -1, accepted_from = 0;
      int worst = 0;
      while (!env.host[h5].idle()) begin
        if (env.dram[0].rd.size() > worst) worst = env.dram[0].rd.size();
        if (env.host[h5].accepted >= 60 && t_from < 0) begin
          t_from = env.now;
          accepted_from = env.host[h5].accepted;
        end
        @(posedge env.apb.clk);
        if (t_from >= 0 && env.host[h5].queued() > 0) begin
          longint allowed = 33 + ((env.now - t_from) * 75) / 256;
          if (env.host[h5].accepted - accepted_from > allowed)
            sb.fail($sformatf(
                    "host %0d accepted %0d lines in %0d cycles under a cap of 75/256",
                    h5,
                    env.host[h5].accepted - accepted_from,
                    env.now - t_from
                    ));
        end
      end
      $display("commands: at most %0d reads of host %0d outstanding at one port with quota 48",
               worst, h5);
      if (worst == 48) sb.tally("qos.quota_reached");
      if (t_from >= 0) sb.tally("qos.cap_measured");
      check(worst <= 48, $sformatf("%0d reads outstanding at port 0 with a quota of 48", worst));
    end
    fm.set_qos(h5, 1, 0, 64);
    foreach (env.dram[p]) env.dram[p].configure(5, 20, 100);

    // load levels in the user fields
    fm.set_load_levels(0, 0, 0);
    sb.expect_level = 3;
    write_read(h5, a5 + 64'hC0, 3);
    fm.set_load_levels(0, 1023, 1023);
    sb.expect_level = 1;
    write_read(h5, a5 + 64'hC0, 3);
    fm.set_load_levels(1023, 1023, 1023);
    sb.expect_level = 0;
    write_read(h5, a5 + 64'hC0, 3);
    sb.expect_level = -1;
    fm.set_load_levels(32, 64, 96);
    fm.set_zero_share(1);
    fm.set_zero_share(256);
    fm.set_zero_share(32);

    // BAD_OPCODE and BAD_ARG
    fm.cmd('h00, 0, 0, 0, 0, ST_BAD_OPCODE);
    fm.cmd('h0D, 0, 0, 0, 0, ST_BAD_OPCODE);
    fm.cmd('hFF, 0, 0, 0, 0, ST_BAD_OPCODE);
    fm.set_extent_size(15, ST_BAD_ARG);
    fm.set_extent_size(31, ST_BAD_ARG);
    fm.set_channel(0, 7, 0, ST_BAD_ARG);
    fm.set_channel(0, 13, 0, ST_BAD_ARG);
    if (env.num_ports < 8) fm.set_channel(3, 8, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'h10, 0, 1, 12, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'hFFFFF0, 'h20, 1, 12, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'h10, 1, 5, 12, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'h10, 1, 3, 7, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'h10, 1, 3, 15, 0, ST_BAD_ARG);
    fm.set_window(other, 1, 1, 'h10, 1, 3, 12, 3, ST_BAD_ARG);
    fm.set_qos(h5, 0, 0, 64, ST_BAD_ARG);
    fm.set_qos(h5, 1, 0, 4, ST_BAD_ARG);
    fm.set_qos(h5, 1, 0, 65, ST_BAD_ARG);
    fm.set_zero_share(0, ST_BAD_ARG);
    fm.set_zero_share(257, ST_BAD_ARG);
    fm.set_load_levels(5, 4, 6, ST_BAD_ARG);
    fm.set_load_levels(5, 6, 4, ST_BAD_ARG);
    if (env.num_hosts < 16) begin
      fm.set_window(env.num_hosts, 0, 1, 'h10, 1, 1, 12, 0, ST_BAD_ARG);
      fm.add_extent(env.num_hosts, 0, 0, 1, ST_BAD_ARG);
      fm.host_down(env.num_hosts, ST_BAD_ARG);
      fm.host_up(env.num_hosts, ST_BAD_ARG);
      fm.set_qos(env.num_hosts, 1, 0, 64, ST_BAD_ARG);
    end
    if (env.fmap_entries < 2048) begin
      fm.add_extent(other, env.fmap_entries, 0, 1, ST_BAD_ARG);
      fm.release_extent(other, env.fmap_entries, ST_BAD_ARG);
    end

    // NOT_EMPTY, NOT_FREE, NOT_MAPPED, ALREADY, NOT_OWNED
    fm.set_extent_size(20, ST_NOT_EMPTY);
    fm.set_channel(0, 8, 0, ST_NOT_EMPTY);
    fm.set_window(h5, 1, 1, 'h10, 1, 1, 12, 0, ST_NOT_EMPTY);
    fm.add_extent(h7, 5, 'h1F3, 1, ST_NOT_FREE);
    fm.release_extent(h7, 9, ST_NOT_MAPPED);
    fm.add_extent(h5, 12, 'h1F4, 1, ST_ALREADY);
    fm.share_extent(h5, 13, 'h1F3, 0, ST_ALREADY);
    env.share(h7, 3, 'h1F3, 0);
    fm.share_extent(h7, 3, 'h1F3, 0, ST_ALREADY);
    fm.share_extent(h7, 4, 'h1F3, 0, ST_ALREADY);
    fm.share_extent(h7, 6, 'h300, 0, ST_NOT_OWNED);
    fm.release_extent(h7, 3);
    fm.wait_ops(20000);
    env.forget(h7, 3);

    // BUSY: memory stalled so that operations stay pending
    env.map(other, 0, 'h310, 1);
    foreach (env.dram[p]) begin
      env.dram[p].stall_from  = env.now;
      env.dram[p].stall_until = env.now + 100000000;
    end
    req = env.host[h5].read(2, a5);
    env.cycles(30);
    fm.host_down(h5);
    fm.host_up(h5, ST_BUSY);
    fm.add_extent(h5, 30, 'h320, 1, ST_BUSY);
    fm.release_extent(h5, 12, ST_BUSY);
    fm.release_extent(other, 0);
    fm.add_extent(h7, 7, 'h310, 1, ST_BUSY);
    fm.share_extent(h7, 7, 'h310, 0, ST_BUSY);
    fm.release_extent(other, 0, ST_BUSY);
    if (env.num_hosts >= 16) begin
      for (int h = 10; h < 14; h++) begin
        fm.set_window(h, 0, 1, 'h1000 + 'h10 * h, 1, 1, 12, 0);
        env.map(h, 0, 'h400 + h, 1);
      end
      for (int h = 10; h < 13; h++) fm.release_extent(h, 0);
      fm.release_extent(13, 0, ST_BUSY);
    end
    env.cycles(200);
    foreach (env.dram[p]) env.dram[p].stall_until = env.now;
    fm.wait_ops(100000);
    env.forget(other, 0);
    for (int h = 10; h < 13 && env.num_hosts >= 16; h++) env.forget(h, 0);
    fm.host_up(h5);
    env.host[h5].restart();

    // ZERO_FAIL after two failed passes, OK after one
    begin
      addr_t dev = addr_t'('h250) << model.ext_log;
      env.map(h7, 20, 'h250, 1);
      env.map(h7, 21, 'h251, 1);
      env.dram[model.chan_port(dev+64'h1000)].berr_count[model.chan_local(dev+64'h1000)>>6] = 2;
      fm.release_extent(h7, 20);
      fm.wait_ops(100000);
      env.forget(h7, 20);
      dev = addr_t'('h251) << model.ext_log;
      env.dram[model.chan_port(dev+64'h2000)].berr_count[model.chan_local(dev+64'h2000)>>6] = 1;
      fm.release_extent(h7, 21);
      fm.wait_ops(100000);
      env.forget(h7, 21);
      fm.add_extent(h7, 22, 'h250, 1, ST_NOT_FREE);
      fm.share_extent(h7, 22, 'h250, 1, ST_NOT_OWNED);
      env.map(h7, 22, 'h251, 1);
    end

    // register map
    fm.read(12'h0FC, value, slverr);
    check(slverr && value == 0, "read of an undefined address");
    fm.read(12'h018, value, slverr);
    check(slverr && value == 0, "read of an undefined address in the block");
    fm.write(REG_ID, 32'h1234_5678, slverr);
    check(slverr, "write to ID answered PSLVERR");
    fm.read_ok(REG_ID, value);
    check(value == ID_VALUE, "ID after a write");
    fm.read_ok(REG_CMD, value);
    check(value == 0, "CMD reads zero");
    fm.read_ok(REG_RESP, value);
    check(value[0] == 0, "no response waiting");
    fm.write_ok(REG_RESP_POP, 1);
    fm.write_ok(REG_COMP_POP, 1);
    fm.read_ok(REG_INT_ENABLE, value);
    check(value == fm.int_enable, "INT_ENABLE reads back");
    fm.read_ok(REG_STATUS, value);
    check(value[0] && value[7:4] == 0 && value[11:8] == 0 && value[15:12] == 0 && !value[24],
          $sformatf("STATUS 0x%0h when idle", value));
    env.drain_log();
    fm.cmd(OP_READ_LOG, 0, 0, 0, 0, ST_LOG_EMPTY);

    // a full queue behind a full response fifo: PSLVERR and CMD_OVF
    env.wait_idle();
    begin
      int tags[$];
      clm_tb_cmd_t cmds[$];
      longint times[$];
      int tag;
      clm_tb_resp_t resp;
      fm.service_on = 0;
      for (int i = 0; i < 17; i++) begin
        clm_tb_cmd_t c;
        c.opcode = (i % 2) ? OP_SET_ZERO_SHARE : OP_SET_LOAD_LEVELS;
        c.arg = (i % 2) ? '{32'(i + 1), 0, 0, 0} : '{32'(i), 32'(i + 1), 32'(i + 2), 0};
        times.push_back(env.now);
        fm.push(c, tag, slverr);
        if (i < 16) begin
          check(!slverr, $sformatf("command %0d refused", i));
          tags.push_back(tag);
          cmds.push_back(c);
        end else begin
          check(slverr,
                "the seventeenth command accepted with eight responses and eight commands waiting");
          fm.tag_next = tag;
        end
      end
      fm.read_ok(REG_STATUS, value);
      check(value[7:4] == 8 && value[11:8] == 8, $sformatf(
            "STATUS 0x%0h with full queue and response fifo", value));
      fm.read_ok(REG_INT_STATUS, value);
      check(value[INT_CMD_OVF], "CMD_OVF set");
      fm.write_ok(REG_INT_STATUS, 1 << INT_CMD_OVF);
      fm.read_ok(REG_INT_STATUS, value);
      check(!value[INT_CMD_OVF], "CMD_OVF cleared");
      fm.service_on = 1;
      foreach (tags[i]) begin
        fm.wait_resp(tags[i], resp);
        fm.settle(cmds[i], tags[i], times[i], resp, ST_OK);
      end
    end
    fm.set_load_levels(32, 64, 96);
    fm.set_zero_share(32);

    // nothing releases a RELEASING extent before reset, so the pool is never empty again
    foreach (env.targets[i]) begin
      fm.release_extent(env.targets[i].host, env.targets[i].lx);
      fm.wait_ops(100000);
    end
    env.targets.delete();
    for (int h = 0; h < env.num_hosts; h++)
      for (int w = 0; w < WINDOWS; w++)
        if (model.win[h][w].enable) fm.set_window(h, w, 0, 0, 0, 0, 0, 0);
    fm.set_extent_size(20, ST_NOT_EMPTY);
    fm.set_channel(0, 8, 0, ST_NOT_EMPTY);
  endtask
endclass

// the load generator and the helpers of the release and target tests are declared further down
typedef class clm_tb_ops_load;
typedef class clm_tb_ops_base;

// memory-port admission under random reads and writes, half each
class clm_tb_test_mem_util_mixed extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    longint issued_start[MAX_PORTS], r_start[MAX_PORTS], w_start[MAX_PORTS];
    longint data_start[MAX_PORTS];
    int span = env.large_build ? 6000 : 20000;
    real worst = 100.0;
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(40, 40, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_ops_load load;
      window(h, 0, 'h100 + 'h10 * h, 1);
      for (int i = 0; i < 4; i++) env.map(h, i, 4 * h + i, 1);
      load = add_load(h);
      load.write_pct = 50;
      for (int i = 0; i < 4; i++) offsets_on(h, i, -1, 1, load.pool);
    end
    start_loads();
    env.cycles(1500);
    foreach (env.dram[p]) begin
      issued_start[p] = sb.issued[p];
      r_start[p] = env.dram[p].r_beats;
      w_start[p] = env.dram[p].w_beats;
      data_start[p] = env.dram[p].data_cycles;
    end
    env.cycles(span);

    // one AR or one AW per admitted line, one R or one W beat per line
    foreach (env.dram[p]) begin
      real admitted = 100.0 * real'(sb.issued[p] - issued_start[p]) / real'(span);
      real r_share = 100.0 * real'(env.dram[p].r_beats - r_start[p]) / real'(span);
      real w_share = 100.0 * real'(env.dram[p].w_beats - w_start[p]) / real'(span);
      real either = 100.0 * real'(env.dram[p].data_cycles - data_start[p]) / real'(span);
      $display(
          "mem_util_mixed: port %0d admitted a line on %0.2f%% of %0d cycles, data on R %0.2f%%, on W %0.2f%%, on either %0.2f%%",
          p, admitted, span, r_share, w_share, either);
      if (admitted < worst) worst = admitted;
    end
    $display("mem_util_mixed: lowest port admission %0.2f%%, target 90%%", worst);
    stop_loads();
    check(worst >= 90.0, $sformatf("memory port admission %0.2f%%, the target is 90%%", worst));
  endtask
endclass

// release of 64 KiB under full load on one memory port, with the zero-fill share of the budget
class clm_tb_test_release_share extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int releasing = host_five();
    int kept_pct = 80;
    int share;
    int tag;
    bit slverr;
    int base_span = 3000;
    longint base_start[MAX_HOSTS], base_stop[MAX_HOSTS];
    longint release_start[MAX_HOSTS], release_stop[MAX_HOSTS];
    longint t_start, t_stop, t_written;
    longint cycles, fence, fill, drain;
    real worst = 10.0, fill_rate, fill_expected;
    clm_tb_cmd_t command;
    clm_tb_resp_t resp;
    clm_tb_op op;
    env.watchdog = 400000;
    env.start();
    fm.set_channel(0, 8, 0);

    // The engine takes its share of the port's cycles and the releasing host's turns among the
    // rest, so every other host keeps 1 - share / 256 of its bandwidth. The share is set three
    // steps under that bound (48 for 80%), because the fence and the start of the pass take a
    // little more from the hosts than the steady rate.
    share = 256 * (100 - kept_pct) / 100 - 3;
    fill_expected = real'(share) / 256.0 + (1.0 - real'(share) / 256.0) / real'(env.num_hosts);
    fm.set_zero_share(share);
    foreach (env.dram[p]) env.dram[p].configure(40, 40, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_ops_load load;
      window(h, 0, 'h100 + 'h10 * h, 1);
      for (int i = 0; i < 4; i++) env.map(h, i, 4 * h + i, 1);
      load = add_load(h);
      for (int i = 0; i < 4; i++) offsets_on(h, i, -1, 1, load.pool);
    end
    start_loads();
    env.cycles(2000);
    snapshot(base_start);
    env.cycles(base_span);
    snapshot(base_stop);

    // release, timed from the write of CMD
    snapshot(release_start);
    t_start = env.now;
    command.opcode = OP_RELEASE_EXTENT;
    command.arg = '{releasing, 0, 0, 0};
    model.propose(command, t_start, fm.tag_next);
    op = model.proposal_op;
    fm.push(command, tag, slverr);
    t_written = env.now;
    check(!slverr, "RELEASE_EXTENT refused with PSLVERR");
    fm.wait_resp(tag, resp);
    fm.settle(command, tag, t_start, resp, ST_OK);
    wait_op(op, 30000, "release under load");
    snapshot(release_stop);
    t_stop = env.now;
    for (int h = 0; h < env.num_hosts; h++) begin
      real base_rate = real'(base_stop[h] - base_start[h]) / real'(base_span);
      real rate = real'(release_stop[h] - release_start[h]) / real'(t_stop - t_start);
      if (h == releasing) continue;
      $display("%s: host %0d %0.3f lines a cycle before the release, %0.3f during it (%0.1f%%)",
               env.test_name, h, base_rate, rate, 100.0 * rate / base_rate);
      if (rate / base_rate < worst) worst = rate / base_rate;
    end

    // the fence ends where the first zero-fill write reaches memory
    cycles = op.t_done - op.t_cmd;
    fence = op.t_zero_first - t_written;
    fill = op.t_zero_last - op.t_zero_first;
    drain = op.t_done - op.t_zero_last;
    fill_rate = real'(op.lines) / real'(op.t_zero_written - op.t_zero_first + 1);
    $display(
        "%s: zero-fill share %0d/256, release of 64 KiB completed in %0d cycles from the command (target 3000), lowest bandwidth kept %0.1f%% (target 80%%)",
        env.test_name, share, cycles, 100.0 * worst);
    $display(
        "%s: %0d cycles of APB writes to CMD, fence %0d cycles from CMD to the first zero-fill write, zero-fill %0d cycles to the last B, completion read %0d cycles later",
        env.test_name, t_written - op.t_cmd, fence, fill, drain);
    $display(
        "%s: zero-fill writes took %0.3f of the port's cycles from the first to the last, the share gives %0.3f",
        env.test_name, fill_rate, fill_expected);
    stop_loads();
    env.wait_idle(50000);
    check_none_after(op, releasing);
    check(cycles <= 3000, $sformatf("release took %0d cycles, the target is 3000", cycles));
    check(worst >= 0.8, $sformatf(
          "a host kept %0.1f%% of its bandwidth, the target is 80%%", 100.0 * worst));
  endtask
endclass

function automatic clm_tb_test clm_tb_create_test(string name, clm_tb_env env);
  string level_tests[$] = '{
      "random",
      "mem_util",
      "mem_util_mixed",
      "fairness_64",
      "fairness_256",
      "release_load",
      "release_load_one_port"
  };

  // load levels bounded by the testbench's line counts where maps stay put under traffic
  env.sb.level_check = clm_tb_member_name(name, level_tests);
  case (name)
    "mem_util_mixed": begin
      clm_tb_test_mem_util_mixed t = new(env);
      return t;
    end
    "release_load_one_port": begin
      clm_tb_test_release_share t = new(env);
      return t;
    end
    "model_selftest": begin
      clm_tb_test_model_selftest t = new(env);
      return t;
    end
    "smoke": begin
      clm_tb_test_smoke t = new(env);
      return t;
    end
    "latency": begin
      clm_tb_test_latency t = new(env);
      return t;
    end
    "random": begin
      clm_tb_test_random t = new(env);
      return t;
    end
    "interleave": begin
      clm_tb_test_interleave t = new(env);
      return t;
    end
    "bursts": begin
      clm_tb_test_bursts t = new(env);
      return t;
    end
    "channel": begin
      clm_tb_test_channel t = new(env);
      return t;
    end
    "same_id": begin
      clm_tb_test_same_id t = new(env);
      return t;
    end
    "errors": begin
      clm_tb_test_errors t = new(env);
      return t;
    end
    "log_order": begin
      clm_tb_test_log_order t = new(env);
      return t;
    end
    "log_overflow": begin
      clm_tb_test_log_overflow t = new(env);
      return t;
    end
    "map_update": begin
      clm_tb_test_map_update t = new(env);
      return t;
    end
    "port_stall": begin
      clm_tb_test_port_stall t = new(env);
      return t;
    end
    "w_before_aw": begin
      clm_tb_test_w_before_aw t = new(env);
      return t;
    end
    "poison_split": begin
      clm_tb_test_poison_split t = new(env);
      return t;
    end
    "sharer_read": begin
      clm_tb_test_sharer_read t = new(env);
      return t;
    end
    "owner_down": begin
      clm_tb_test_owner_down t = new(env);
      return t;
    end
    "reset": begin
      clm_tb_test_reset t = new(env);
      return t;
    end
    "reset_queued": begin
      clm_tb_test_reset t = new(env, 1);
      return t;
    end
    "commands": begin
      clm_tb_test_commands t = new(env);
      return t;
    end
    default: return clm_tb_create_ops_test(name, env);
  endcase
endfunction
