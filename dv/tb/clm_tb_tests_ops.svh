// one host keeping reads or writes outstanding
class clm_tb_ops_load;
  clm_tb_env env;
  int h;
  clm_tb_rng rng;
  addr_t pool[$];

  // knobs
  int lines = 1;
  int max_lines = 64;

  // offered lines per 1000 cycles, 0 for as many as max_lines allows
  int rate = 0;
  int write_pct = 0;
  int ids = 16;
  bit stop;
  bit done;

  function new(clm_tb_env env, int h);
    this.env = env;
    this.h = h;
    rng = new(env.seed * 64'h5D + 64'(h) * 64'h3A7 + 64'h11);
  endfunction

  virtual function bit room();
    int held = env.sb.outstanding[h] + env.host[h].queued();
    return (held + 1) * lines <= max_lines;
  endfunction

  virtual function void issue();
    addr_t addr = pool[rng.below(pool.size())];
    int id = rng.below(ids);
    if (rng.chance(write_pct)) void'(env.host[h].write(id, addr, lines - 1, 6, BURST_INCR));
    else void'(env.host[h].read(id, addr, lines - 1, 6, BURST_INCR));
  endfunction

  task automatic run();
    longint credit = 0;
    longint credit_limit = 1000 * longint'(max_lines);
    if (pool.size() == 0) env.sb.fail($sformatf("load of host %0d has no address", h));
    while (!stop) begin
      if (rate > 0) begin
        credit += longint'(rate);
        if (credit > credit_limit) credit = credit_limit;
      end
      while (!stop && env.host[h].link_up && room() && (rate == 0 || credit >= 1000 * lines)) begin
        issue();
        if (rate > 0) credit -= 1000 * lines;
      end
      @(posedge env.apb.clk);
    end
    done = 1;
  endtask
endclass

// helpers of the release and target tests
class clm_tb_ops_base extends clm_tb_test;
  clm_tb_ops_load loads[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // writes a command and returns its executor entry without waiting for the response
  task automatic push_only(int opcode, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                           bit [31:0] arg3, output clm_tb_cmd_t c, output int tag,
                           output longint t_lo, output clm_tb_exec_cmd entry);
    bit slverr;
    c.opcode = opcode;
    c.arg = '{arg0, arg1, arg2, arg3};
    t_lo = env.now;
    if (opcode == OP_HOST_DOWN) begin
      sb.host_going_down[int'(arg0[3:0])] = 1;
      model.propose(c, t_lo, fm.tag_next);
    end
    fm.push(c, tag, slverr);
    check(!slverr, $sformatf("command 0x%02h refused with PSLVERR", opcode));
    entry = sb.last_cmd;
  endtask

  task automatic settle_ok(clm_tb_cmd_t c, int tag, longint t_lo);
    clm_tb_resp_t resp;
    fm.wait_resp(tag, resp);
    fm.settle(c, tag, t_lo, resp, ST_OK);
  endtask

  // host 5, or host 1 in the small build
  function int host_five();
    return (env.num_hosts > 5) ? 5 : 1;
  endfunction

  function addr_t device(int h, int lx, addr_t offset);
    return (addr_t'(model.entry(h, lx).dx) << model.ext_log) + offset;
  endfunction

  // extent offsets on one port, any port for -1
  function void offsets_on(int h, int lx, int port, int lines, ref addr_t pool[$]);
    addr_t extent = addr_t'(1) << model.ext_log;
    addr_t step = addr_t'(lines) * LINE_BYTES;
    for (addr_t offset = 0; offset + step <= extent; offset += step) begin
      bit same = 1;
      for (int i = 0; i < lines && port >= 0; i++) begin
        if (model.chan_port(device(h, lx, offset + addr_t'(i) * LINE_BYTES)) != port) same = 0;
      end
      if (same) pool.push_back(env.addr_of(h, lx, offset));
    end
  endfunction

  function clm_tb_ops_load add_load(int h);
    clm_tb_ops_load load = new(env, h);
    loads.push_back(load);
    return load;
  endfunction

  task automatic start_loads();
    foreach (loads[i]) begin
      automatic clm_tb_ops_load load = loads[i];
      fork
        load.run();
      join_none
    end
  endtask

  task automatic stop_loads();
    foreach (loads[i]) loads[i].stop = 1;
    foreach (loads[i]) while (!loads[i].done) @(posedge env.apb.clk);
    loads.delete();
  endtask

  function void snapshot(ref longint lines[MAX_HOSTS]);
    for (int h = 0; h < MAX_HOSTS; h++) lines[h] = sb.lines_read[h] + sb.lines_written[h];
  endfunction

  // command with its operation followed
  task automatic command_op(int opcode, bit [31:0] arg0, bit [31:0] arg1, int expected,
                            output clm_tb_op op);
    clm_tb_cmd_t command;
    clm_tb_resp_t resp;
    int tag;
    bit slverr;
    longint t_lo = env.now;
    int h = int'(arg0[3:0]);
    command.opcode = opcode;
    command.arg = '{arg0, arg1, 0, 0};
    if (opcode == OP_HOST_DOWN && h < MAX_HOSTS) sb.host_going_down[h] = 1;
    model.propose(command, t_lo, fm.tag_next);
    op = model.proposal_op;
    fm.push(command, tag, slverr);
    check(!slverr, $sformatf("command 0x%02h refused with PSLVERR", opcode));
    fm.wait_resp(tag, resp);
    fm.settle(command, tag, t_lo, resp, expected);
    if (resp.status != ST_OK) op = null;
  endtask

  task automatic start_release(int h, int lx, int expected, output clm_tb_op op);
    command_op(OP_RELEASE_EXTENT, h, lx, expected, op);
  endtask

  task automatic wait_op(clm_tb_op op, longint limit, string what);
    longint t_end = env.now + limit;
    while (op.t_done < 0) begin
      if (env.now > t_end) sb.fail($sformatf("%s not completed after %0d cycles", what, limit));
      @(posedge env.apb.clk);
    end
  endtask

  // agent queues empty, W beats sent
  task automatic wait_sent(int h, longint limit = 5000);
    longint t_end = env.now + limit;
    while (env.host[h].queued() > 0 || env.host[h].w_q.size() > 0) begin
      if (env.now > t_end) sb.fail($sformatf("host %0d could not send its requests", h));
      @(posedge env.apb.clk);
    end
  endtask

  // full-line write presented by the test
  function clm_tb_req make_write(int h, int id, addr_t addr, int len);
    clm_tb_req req = env.host[h].make(1, id, addr, len, 6, BURST_INCR);
    for (int b = 0; b <= len; b++) begin
      req.beat_data.push_back(env.host[h].rng.line());
      req.beat_strb.push_back(req.beat_lanes(b));
    end
    req.merge();
    return req;
  endfunction

  task automatic present_write(int h, clm_tb_req req);
    while (env.host[h].aw_cur != null) @(posedge env.apb.clk);
    req.t_issue = env.now;
    env.host[h].aw_cur = req;
  endtask

  task automatic present_read(int h, clm_tb_req req);
    while (env.host[h].ar_cur != null) @(posedge env.apb.clk);
    req.t_issue = env.now;
    env.host[h].ar_cur = req;
  endtask

  // address accepted, W beats held back
  task automatic hold_write(int h, clm_tb_req req);
    longint t_end;
    wait_sent(h);
    env.host[h].gap_pct = 100;
    present_write(h, req);
    t_end = env.now + 2000;
    while (req.t_acc < 0) begin
      if (env.now > t_end) sb.fail($sformatf("host %0d: AW of a held write not accepted", h));
      @(posedge env.apb.clk);
    end
  endtask

  task automatic send_beats(int h, int count);
    repeat (count) begin
      longint t_end = env.now + 2000;
      env.host[h].w_shown = 1;
      do begin
        if (env.now > t_end) sb.fail($sformatf("host %0d: W beat not accepted", h));
        @(posedge env.apb.clk);
      end while (env.host[h].w_shown);
    end
  endtask

  task automatic stall_memory(bit on);
    foreach (env.dram[p]) begin
      env.dram[p].stall_from  = on ? env.now : -1;
      env.dram[p].stall_until = on ? 64'h7FFF_FFFF_FFFF : -1;
    end
  endtask

  // accesses ahead of the zero-fill of each line
  function void check_ahead_of_zero(clm_tb_op op, clm_tb_req reqs[$]);
    foreach (reqs[r]) begin
      foreach (reqs[r].mem_events[e]) begin
        clm_tb_mem_event ev = reqs[r].mem_events[e];
        int old_at = -1;
        int zero_at = -1;
        if (ev.stale) continue;
        if (env.dram[ev.port].history.exists(ev.local_line)) begin
          foreach (env.dram[ev.port].history[ev.local_line][i]) begin
            clm_tb_mem_event seen = env.dram[ev.port].history[ev.local_line][i];
            if (seen == ev) old_at = i;
            if (seen.op == op && zero_at < 0) zero_at = i;
          end
        end
        if (zero_at < 0)
          sb.fail($sformatf(
                  "port %0d line 0x%0h: no zero-fill write among its last accesses",
                  ev.port,
                  ev.local_line
                  ));
        if (old_at > zero_at)
          sb.fail($sformatf(
                  "%s reached port %0d line 0x%0h after the zero-fill of dx 0x%0h",
                  reqs[r].describe(),
                  ev.port,
                  ev.local_line,
                  op.dx
                  ));
      end
    end
  endfunction

  // nothing of host h after the release
  function void check_none_after(clm_tb_op op, int h);
    addr_t first = addr_t'(op.dx) << (model.ext_log - 6);
    addr_t count = addr_t'(1) << (model.ext_log - 6);
    for (addr_t d = first; d < first + count; d++) begin
      int p = model.chan_port(d << 6);
      addr_t line = model.chan_local(d << 6) >> 6;
      if (!env.dram[p].history.exists(line)) continue;
      foreach (env.dram[p].history[line][i]) begin
        clm_tb_mem_event ev = env.dram[p].history[line][i];
        if (ev.req == null || ev.req.host != h || ev.stale) continue;
        if ((op.t_zero_first >= 0 && ev.t_addr > op.t_zero_first) || ev.t_addr > op.t_done)
          sb.fail($sformatf(
                  "%s reached device line 0x%0h at %0d, release of dx 0x%0h completed at %0d",
                  ev.req.describe(),
                  d,
                  ev.t_addr,
                  op.dx,
                  op.t_done
                  ));
      end
    end
  endfunction

  function void check_zero_reads(clm_tb_req reqs[$]);
    foreach (reqs[r]) begin
      string name = reqs[r].describe();
      check(reqs[r].done && reqs[r].rdata.size() == reqs[r].len + 1, {name, " not answered"});
      foreach (reqs[r].rdata[b]) begin
        check(reqs[r].rresp[b] == RESP_OKAY, $sformatf("%s: beat %0d not OKAY", name, b));
        check(reqs[r].rdata[b] == '0, $sformatf("%s: beat %0d not zero", name, b));
      end
    end
  endfunction

  function void check_slverr(clm_tb_req reqs[$]);
    foreach (reqs[r]) begin
      string name = reqs[r].describe();
      if (reqs[r].write) begin
        check(reqs[r].bresp == RESP_SLVERR, $sformatf("%s: BRESP %0d", name, reqs[r].bresp));
      end else begin
        foreach (reqs[r].rresp[b]) begin
          check(reqs[r].rresp[b] == RESP_SLVERR, $sformatf(
                "%s: beat %0d response %0d", name, b, reqs[r].rresp[b]));
        end
      end
    end
  endfunction

  function void check_slverr_one(clm_tb_req req);
    clm_tb_req reqs[$];
    reqs.push_back(req);
    check_slverr(reqs);
  endfunction

  function void check_okay(clm_tb_req reqs[$]);
    foreach (reqs[r]) begin
      string name = reqs[r].describe();
      check(reqs[r].outcome == OUT_MEMORY, $sformatf("%s: not answered through memory", name));
      if (reqs[r].write)
        check(reqs[r].bresp == RESP_OKAY, $sformatf("%s: BRESP %0d", name, reqs[r].bresp));
    end
  endfunction
endclass

// release while the owner's writes wait at memory, then the extent added to another host
class clm_tb_test_release_add extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int owner = 0;
    int next_owner = 1;
    int dx = 8;
    addr_t offsets[$];
    clm_tb_req held[$], early_reads[$], late[$], fresh[$];
    clm_tb_op op;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(owner, 0, 'h100, 1);
    window(next_owner, 0, 'h200, 1);
    env.map(owner, 0, dx, 1);
    env.map(owner, 1, dx + 1, 1);

    // old contents
    for (int i = 0; i < 8; i++) begin
      offsets.push_back(64'h400 * i + 64 * i);
      void'(env.host[owner].write(i % 4, env.addr_of(owner, 0, offsets[i])));
    end
    env.wait_host(owner);

    // writes held by AW and W backpressure
    foreach (env.dram[p]) begin
      env.dram[p].aw_ready_pct = 0;
      env.dram[p].w_ready_pct  = 0;
    end
    for (int i = 0; i < 16; i++)
      held.push_back(env.host[owner].write(
                     i % 4, env.addr_of(owner, 0, offsets[i%8]), 0, 6, BURST_INCR, i % 3 == 0));
    for (int i = 0; i < 4; i++) begin
      offsets.push_back(64'h2000 + 64'h500 * i);
      held.push_back(env.host[owner].write(
                     4 + i, env.addr_of(owner, 0, offsets[$]), 3, 6, BURST_INCR));
    end
    for (int i = 0; i < 4; i++)
      early_reads.push_back(env.host[owner].read(8 + i, env.addr_of(owner, 0, 64'h3000 + 64 * i)));
    wait_sent(owner);
    env.cycles(20);
    foreach (held[i])
      check(held[i].t_resp < 0, $sformatf(
            "%s answered while memory held AW and W", held[i].describe()));

    // release, then at once ADD elsewhere
    start_release(owner, 0, ST_OK, op);
    fm.add_extent(next_owner, 3, dx, 1, ST_BUSY);

    // old owner after the cut-off
    for (int i = 0; i < 4; i++)
      late.push_back(env.host[owner].read(12, env.addr_of(owner, 0, offsets[i])));
    late.push_back(env.host[owner].write(13, env.addr_of(owner, 0, offsets[1])));
    late.push_back(env.host[owner].write(13, env.addr_of(owner, 0, offsets[8]), 3, 6, BURST_INCR));
    env.cycles(300);
    check(op.t_done < 0, "release completed while the owner's writes were held at memory");
    fm.add_extent(next_owner, 3, dx, 1, ST_BUSY);

    // memory takes writes, then zero-fill
    foreach (env.dram[p]) begin
      env.dram[p].aw_ready_pct = 100;
      env.dram[p].w_ready_pct  = 100;
    end
    wait_op(op, 20000, "release of the owner");
    env.map(next_owner, 3, dx, 1);
    $display("release_add: release completed %0d cycles after the command", op.t_done - op.t_cmd);

    // new owner reads zeros
    foreach (offsets[i])
      fresh.push_back(env.host[next_owner].read(
                      i % 4, env.addr_of(next_owner, 3, offsets[i]), (i >= 8) ? 3 : 0, 6, BURST_INCR
                      ));
    for (int i = 0; i < 16; i++)
      fresh.push_back(env.host[next_owner].read(
                      4, env.addr_of(next_owner, 3, addr_t'(env.rng.below(1024)) * LINE_BYTES)));
    env.wait_host(next_owner);
    env.wait_host(owner);
    check_zero_reads(fresh);

    // old writes ahead of the zero-fill
    check_okay(held);
    check_okay(early_reads);
    check_ahead_of_zero(op, held);
    check_slverr(late);
    check_none_after(op, owner);
    write_read(next_owner, env.addr_of(next_owner, 3, offsets[2]), 2);
  endtask
endclass

// the host's link drops in the middle of a write burst during its own release, then HOST_DOWN
class clm_tb_test_release_link_drop extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h = host_five();
    clm_tb_req held, after;
    clm_tb_op release_op, down_op;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(20, 60, 80);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 20, 1);
    env.map(h, 1, 21, 1);

    // traffic in flight at the release
    for (int i = 0; i < 12; i++) begin
      void'(env.host[h].write(
          i % 4, env.addr_of(h, 0, 64'h100 * i), (i % 3 == 0) ? 3 : 0, 6, BURST_INCR
      ));
      void'(env.host[h].read(
          4 + i % 4, env.addr_of(h, 0, 64'h1000 + 64'h100 * i), i % 4, 6, BURST_INCR
      ));
    end
    wait_sent(h);

    // four-beat write, two beats sent
    held = make_write(h, 9, env.addr_of(h, 0, 64'h3000), 3);
    hold_write(h, held);
    send_beats(h, 2);
    env.cycles(10);
    start_release(h, 0, ST_OK, release_op);
    env.cycles(200);
    check(release_op.t_done < 0,
          "release completed while a write burst of the host was half received");

    // link lost mid-burst, then HOST_DOWN
    env.host[h].drop_link();
    command_op(OP_HOST_DOWN, h, 0, ST_OK, down_op);
    wait_op(release_op, 30000, "release of the host");
    wait_op(down_op, 30000, "HOST_DOWN of the host");
    $display(
        "release_link_drop: release completed %0d cycles after its command, HOST_DOWN %0d cycles after its own",
        release_op.t_done - release_op.t_cmd, down_op.t_done - down_op.t_cmd);
    check(down_op.t_done >= release_op.t_done,
          "HOST_DOWN completed before the release of the host");
    foreach (held.line_hit[i])
      check(!held.line_hit[i], $sformatf("line %0d of the half-received write reached memory", i));
    check_none_after(release_op, h);

    // back up, extent still cut off
    fm.host_up(h);
    env.host[h].restart();
    env.host[h].gap_pct = 0;
    write_read(h, env.addr_of(h, 1, 64'h80), 1);
    after = env.host[h].read(1, env.addr_of(h, 0, 64'h80));
    env.wait_host(h);
    check_slverr_one(after);
  endtask
endclass

// release while the host's write to the extent waits for its data
class clm_tb_test_release_stalled extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h = host_five();
    clm_tb_req held, second, read_behind, after;
    clm_tb_req early[$];
    clm_tb_op op;
    longint t_data;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 30, 1);
    env.map(h, 1, 31, 1);
    for (int i = 0; i < 4; i++) write_read(h, env.addr_of(h, 0, 64'h540 + 64 * i), i);

    // held write, a write and a read behind it
    held = make_write(h, 2, env.addr_of(h, 0, 64'h540), 0);
    hold_write(h, held);
    second = make_write(h, 3, env.addr_of(h, 0, 64'h580), 1);
    present_write(h, second);
    read_behind = env.host[h].make(0, 4, env.addr_of(h, 0, 64'h540), 0, 6, BURST_INCR);
    present_read(h, read_behind);
    env.cycles(40);
    start_release(h, 0, ST_OK, op);
    env.cycles(1000);
    check(op.t_done < 0,
          "release completed while a write of the host to the extent waited for its data");

    // data sent, zero-fill follows
    t_data = env.now;
    env.host[h].gap_pct = 0;
    wait_op(op, 20000, "release of the host");
    env.wait_host(h);
    $display(
        "release_stalled: write data sent %0d cycles after the command, release completed %0d cycles after it; outcome of the write behind %0d, of the read behind %0d",
        t_data - op.t_cmd, op.t_done - op.t_cmd, second.outcome, read_behind.outcome);

    // accesses ahead of the zero-fill
    early.push_back(held);
    check_okay(early);
    if (second.outcome == OUT_MEMORY) early.push_back(second);
    if (read_behind.outcome == OUT_MEMORY) early.push_back(read_behind);
    check_ahead_of_zero(op, early);
    check_none_after(op, h);
    after = env.host[h].write(5, env.addr_of(h, 0, 64'h540));
    env.wait_host(h);
    check_slverr_one(after);
  endtask
endclass

// release of a capped, low-weight host while every other host loads the ports
class clm_tb_test_release_capped extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int capped = host_five();
    int outstanding;
    clm_tb_op op;
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(20, 40, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      env.map(h, 0, 2 * h, 1);
      env.map(h, 1, 2 * h + 1, 1);
      if (h == capped) fm.set_qos(h, 1, 75, 48);
      else fm.set_qos(h, 8, 0, 64);
    end
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_ops_load load = add_load(h);
      offsets_on(h, 0, -1, 1, load.pool);
      offsets_on(h, 1, -1, 1, load.pool);
      if (h == capped) begin
        load.write_pct = 50;
        load.max_lines = 128;
      end
    end
    start_loads();
    env.cycles(3000);
    outstanding = sb.outstanding[capped];
    start_release(capped, 0, ST_OK, op);
    wait_op(op, 30000, "release of the capped host");
    $display(
        "release_capped: host %0d (weight 1, cap 75/256 line a cycle, quota 48) had %0d requests outstanding; its release completed %0d cycles after the command",
        capped, outstanding, op.t_done - op.t_cmd);
    stop_loads();
    env.wait_idle(50000);
    check_none_after(op, capped);
  endtask
endclass

// SHARE_EXTENT twice with one host
class clm_tb_test_share_twice extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int owner = 0;
    int sharer = 1;
    clm_tb_req read, missing;
    clm_tb_op op;
    env.start();
    window(owner, 0, 'h100, 1);
    window(sharer, 0, 'h200, 1);
    env.map(owner, 0, 40, 1);
    write_read(owner, env.addr_of(owner, 0, 64'h140), 1);
    env.share(sharer, 2, 40, 0);

    // second share, same and other lx, owner
    fm.share_extent(sharer, 2, 40, 0, ST_ALREADY);
    fm.share_extent(sharer, 5, 40, 0, ST_ALREADY);
    fm.share_extent(sharer, 5, 40, 1, ST_ALREADY);
    fm.share_extent(owner, 6, 40, 0, ST_ALREADY);
    read = env.host[sharer].read(1, env.addr_of(sharer, 2, 64'h140));
    missing = env.host[sharer].read(1, env.addr_of(sharer, 5, 64'h140));
    env.wait_host(sharer);
    check(read.rresp[0] == RESP_OKAY, "the sharer reads through its share");
    check_slverr_one(missing);

    // shared again after its release
    fm.release_extent(owner, 0, ST_HAS_SHARERS);
    start_release(sharer, 2, ST_OK, op);
    wait_op(op, 20000, "release of the sharer");
    env.forget(sharer, 2);
    env.share(sharer, 5, 40, 0);
    fm.share_extent(sharer, 2, 40, 0, ST_ALREADY);
    read = env.host[sharer].read(1, env.addr_of(sharer, 5, 64'h140));
    env.wait_host(sharer);
    check(read.rresp[0] == RESP_OKAY, "the sharer reads through its second share");
  endtask
endclass

// ADD_EXTENT and SHARE_EXTENT against the device size at several extent sizes
class clm_tb_test_dx_limit extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int sizes[$];
    int refused = 0;
    int dx_field_max = (1 << 14) - 1;
    env.watchdog = 400000;
    env.start();
    if (env.large_build) sizes = '{16, 28, 29, 30};
    else sizes = '{16, 27, 28, 29, 30};
    foreach (sizes[s]) begin
      int log_size = sizes[s];
      longint by_device = longint'(1) << (env.dev_aw - log_size);
      int limit = (by_device < longint'(env.own_entries)) ? int'(by_device) : env.own_entries;
      longint window_units = (log_size > 28) ? (longint'(1) << (log_size - 28)) : 1;
      addr_t last = (addr_t'(1) << log_size) - addr_t'(LINE_BYTES);
      clm_tb_req read;
      if (s > 0) env.reset_block();
      fm.set_extent_size(log_size);

      // dx at and beyond the limit
      // The 14-bit dx field reaches the limit only at extents of 512 MiB and up in the large build.
      if (limit <= dx_field_max) begin
        fm.add_extent(0, 0, limit, 1, ST_BAD_ARG);
        fm.add_extent(0, 0, dx_field_max, 1, ST_BAD_ARG);
        fm.share_extent(1, 0, limit, 0, ST_BAD_ARG);
        fm.share_extent(1, 0, dx_field_max, 0, ST_BAD_ARG);
        refused++;
      end

      // last dx below the limit
      fm.share_extent(1, 0, limit - 1, 0, ST_NOT_OWNED);
      window(0, 0, 'h100, window_units);
      window(1, 0, 'h200, window_units);
      env.map(0, 0, limit - 1, 1);
      env.share(1, 0, limit - 1, 0);
      write_read(0, env.addr_of(0, 0, 0), 1);
      write_read(0, env.addr_of(0, 0, last), 2);
      read = env.host[1].read(3, env.addr_of(1, 0, last));
      env.wait_host(1);
      check(read.rresp[0] == RESP_OKAY, "the sharer reads the last line of the device extent");
      $display("dx_limit: extent 2^%0d bytes, DX_LIMIT %0d, top line of dx %0d at device 0x%0h",
               log_size, limit, limit - 1, device(0, 0, last));
    end
    check(refused >= 2, "fewer than two extent sizes put the limit within the dx field");
  endtask
endclass

// SET_QOS quota bounds, and a five-line piece at quota 5 on an idle port
class clm_tb_test_quota_min extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // five-line narrow reads, peak lines at memory
  task automatic pieces(int h, int port, output int peak);
    clm_tb_req reads[$];
    longint t_end = env.now + 20000;
    peak = 0;
    for (int k = 0; k < 8; k++) begin
      clm_tb_req req = env.host[h].read(
          k % 4, env.addr_of(h, 0, 64'h20 + 64'h140 * k), 7, 5, BURST_INCR
      );
      check(req.nlines == 5, "a 256-byte narrow read from offset 0x20 touches five lines");
      reads.push_back(req);
    end
    while (!env.host[h].idle()) begin
      if (env.dram[port].rd.size() > peak) peak = env.dram[port].rd.size();
      if (env.now > t_end) sb.fail("five-line pieces not served");
      @(posedge env.apb.clk);
    end
    foreach (reads[r]) begin
      foreach (reads[r].rresp[b]) begin
        check(reads[r].rresp[b] == RESP_OKAY, $sformatf("%s: SLVERR", reads[r].describe()));
      end
    end
  endtask

  task automatic body();
    int h = 0;
    int port;
    int peak_low, peak_high;
    clm_tb_req write;
    env.start();
    fm.set_qos(h, 1, 0, 0, ST_BAD_ARG);
    fm.set_qos(h, 1, 0, 3, ST_BAD_ARG);
    fm.set_qos(h, 1, 0, 4, ST_BAD_ARG);
    fm.set_qos(h, 1, 0, 5);

    // 4 KiB granules keep a piece on one port
    fm.set_channel(clm_tb_log2(longint'(env.num_ports)), 12, 0);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 50, 1);
    port = model.chan_port(device(h, 0, 0));
    for (int i = 0; i < 60; i++) begin
      check(model.chan_port(device(h, 0, 64 * i)) == port, "the pieces leave one channel granule");
    end
    foreach (env.dram[p]) env.dram[p].configure(200, 200, 100);

    write = env.host[h].write(1, env.addr_of(h, 0, 64'h20), 7, 5, BURST_INCR, 1);
    check(write.nlines == 5, "the five-line write");
    env.wait_host(h, 20000);
    check(write.bresp == RESP_OKAY, "the five-line write at quota 5");
    pieces(h, port, peak_low);

    // same reads at quota 64
    fm.set_qos(h, 1, 0, 64);
    pieces(h, port, peak_high);
    $display("quota_min: at most %0d lines of host %0d at memory with quota 5, %0d with quota 64",
             peak_low, h, peak_high);
    check(peak_low <= 5, $sformatf("%0d lines at memory with a quota of 5", peak_low));
    check(peak_low == 5, $sformatf(
          "a five-line piece never had its lines at memory together (peak %0d)", peak_low));
    check(peak_high > 5, $sformatf("pieces did not overlap with quota 64 (peak %0d)", peak_high));
  endtask
endclass

// zero-fill writes of one line answered with an error, once and twice
class clm_tb_test_zero_fail extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // memory-error entries of a line
  function int logged(int port, addr_t line);
    int count = 0;
    foreach (sb.log_exp[i]) begin
      clm_tb_log_exp entry = sb.log_exp[i];
      if (entry.matched && entry.kind == EVT_MEM_ERROR && entry.port == port && entry.addr == line << 6)
        count++;
    end
    return count;
  endfunction

  task automatic body();
    int h = 0;
    int other = 1;
    int port[2];
    addr_t line[2];
    addr_t offset[2] = '{64'h1040, 64'h2080};
    clm_tb_op op[2];
    clm_tb_req read;
    clm_tb_req reads[$];
    bit [31:0] lost;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(h, 0, 'h100, 1);
    window(other, 0, 'h200, 1);
    env.map(h, 0, 60, 1);
    env.map(h, 1, 61, 1);
    for (int i = 0; i < 2; i++) begin
      addr_t dev = device(h, i, offset[i]);
      port[i] = model.chan_port(dev);
      line[i] = model.chan_local(dev) >> 6;
      write_read(h, env.addr_of(h, i, offset[i]), i);
    end

    // one error, second pass succeeds
    env.dram[port[0]].berr_count[line[0]] = 1;
    start_release(h, 0, ST_OK, op[0]);
    wait_op(op[0], 30000, "release with one zero-fill error");
    check(op[0].zero_errors_first == 1 && op[0].zero_errors_second == 0, $sformatf(
          "zero-fill errors %0d and %0d", op[0].zero_errors_first, op[0].zero_errors_second));
    check(op[0].zero_writes == 2 * op[0].lines, "two passes of zero-fill");
    env.forget(h, 0);
    env.map(other, 0, 60, 1);
    read = env.host[other].read(1, env.addr_of(other, 0, offset[0]));
    env.wait_host(other);
    reads.push_back(read);
    check_zero_reads(reads);

    // errors on both passes
    env.dram[port[1]].berr_count[line[1]] = 2;
    start_release(h, 1, ST_OK, op[1]);
    wait_op(op[1], 30000, "release with two zero-fill errors");
    check(op[1].zero_errors_second == 1, "the second pass met its error");
    env.forget(h, 1);
    check(model.own_state[61] == OWN_RELEASING, "dx 61 releasing in the model");
    fm.add_extent(other, 1, 61, 1, ST_NOT_FREE);
    fm.add_extent(h, 1, 61, 1, ST_NOT_FREE);
    fm.share_extent(other, 1, 61, 0, ST_NOT_OWNED);
    read = env.host[h].read(1, env.addr_of(h, 1, offset[1]));
    env.wait_host(h);
    check_slverr_one(read);

    // memory errors in the log
    env.drain_log();
    fm.read_ok(REG_LOST, lost);
    check(lost == 0, $sformatf("%0d log events lost", lost));
    $display(
        "zero_fail: memory-error entries %0d for port %0d line 0x%0h and %0d for port %0d line 0x%0h",
        logged(port[0], line[0]), port[0], line[0], logged(port[1], line[1]), port[1], line[1]);
    check(logged(port[0], line[0]) == 1, "one memory-error entry for the first release");
    check(logged(port[1], line[1]) == 2, "two memory-error entries for the second release");
  endtask
endclass

// HOST_DOWN of a host whose release waits, with the engine queue full
class clm_tb_test_hostdown_queue_full extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h = host_five();
    int others[$];
    clm_tb_req held;
    clm_tb_op release_op, down_op, op;
    clm_tb_op queued[$];
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    for (int o = 0; o < env.num_hosts && others.size() < 5; o++) if (o != h) others.push_back(o);
    for (int i = 0; i <= others.size(); i++) begin
      int host = (i == 0) ? h : others[i-1];
      window(host, 0, 'h100 + 'h10 * host, 1);
      env.map(host, 0, 10 + host, 1);
    end

    // unlinked write, other reads held
    held = make_write(h, 1, env.addr_of(h, 0, 64'h200), 0);
    hold_write(h, held);
    stall_memory(1);
    foreach (others[i]) begin
      for (int k = 0; k < 4; k++)
      void'(env.host[others[i]].read(k, env.addr_of(others[i], 0, 64'h440 * k)));
    end
    env.cycles(50);

    // queue full, next release refused
    start_release(h, 0, ST_OK, release_op);
    for (int i = 0; i < 3; i++) begin
      start_release(others[i], 0, ST_OK, op);
      queued.push_back(op);
    end
    if (others.size() > 3) begin
      start_release(others[3], 0, ST_BUSY, op);
      start_release(others[4], 0, ST_BUSY, op);
    end else begin
      start_release(others[0], 0, ST_BUSY, op);
    end

    // HOST_DOWN needs no queue entry
    command_op(OP_HOST_DOWN, h, 0, ST_OK, down_op);
    env.host[h].abandon();
    env.cycles(100);
    check(release_op.t_done < 0 && down_op.t_done < 0, "operations completed with memory stalled");
    stall_memory(0);
    wait_op(release_op, 30000, "release of the host taken down");
    wait_op(down_op, 30000, "HOST_DOWN");
    foreach (queued[i]) wait_op(queued[i], 30000, "queued release");
    $display(
        "hostdown_queue_full: release of host %0d completed at %0d, HOST_DOWN at %0d, others at %0d %0d %0d",
        h, release_op.t_done, down_op.t_done, queued[0].t_done, queued[1].t_done, queued[2].t_done);
    check(down_op.t_done >= release_op.t_done, "HOST_DOWN completed before the host's release");
    foreach (held.line_hit[i]) check(!held.line_hit[i], "the unlinked write reached memory");
    check_none_after(release_op, h);

    // queue free again, host back up
    if (others.size() > 3) begin
      start_release(others[3], 0, ST_OK, op);
    end else begin
      env.map(others[0], 1, 30, 1);
      start_release(others[0], 1, ST_OK, op);
    end
    wait_op(op, 30000, "release after the queue drained");
    fm.host_up(h);
    env.host[h].restart();
    env.host[h].gap_pct = 0;
    env.map(h, 1, 40, 1);
    write_read(h, env.addr_of(h, 1, 64'h40), 2);
  endtask
endclass

// four-line reads against single-line reads filling a slow port
class clm_tb_test_multi_line_starve extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int starved = 0;
    int port = 0;
    addr_t wide[$];
    clm_tb_req reads[$];
    clm_tb_op op;
    longint worst = 0;
    longint busy_sum = 0, busy_cycles = 0;
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    env.dram[port].configure(80, 80, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      env.map(h, 0, 2 * h, 1);
      env.map(h, 1, 2 * h + 1, 1);
    end
    for (int h = 0; h < env.num_hosts; h++) begin
      clm_tb_ops_load load;
      if (h == starved) continue;
      load = add_load(h);
      load.max_lines = 32;
      offsets_on(h, 0, port, 1, load.pool);
      offsets_on(h, 1, port, 1, load.pool);
    end
    offsets_on(starved, 0, port, 4, wide);
    start_loads();
    env.cycles(1000);

    // four-line reads one at a time
    for (int k = 0; k < 8; k++) begin
      clm_tb_req req = env.host[starved].read(k % 4, wide[3*k], 3, 6, BURST_INCR);
      longint t_end = env.now + 5000;
      while (!req.done) begin
        busy_sum += longint'(env.dram[port].rd.size());
        busy_cycles++;
        if (env.now > t_end)
          sb.fail($sformatf("four-line read of host %0d not served in 5000 cycles", starved));
        @(posedge env.apb.clk);
      end
      if (req.t_resp - req.t_acc > worst) worst = req.t_resp - req.t_acc;
      reads.push_back(req);
    end
    $display(
        "multi_line_starve: worst four-line read %0d cycles, port %0d held %0d reads at memory on average",
        worst, port, busy_sum / busy_cycles);
    check(busy_sum >= 48 * busy_cycles,
          "the single-line reads did not keep the port's trackers busy");
    check_okay(reads);

    // release with four-line reads queued
    for (int k = 0; k < 4; k++)
      void'(env.host[starved].read(k, wide[(24+k)%wide.size()], 3, 6, BURST_INCR));
    start_release(starved, 0, ST_OK, op);
    wait_op(op, 20000, "release of the host with four-line reads");
    $display("multi_line_starve: release completed %0d cycles after the command",
             op.t_done - op.t_cmd);
    stop_loads();
    env.wait_idle(50000);
    check_none_after(op, starved);
  endtask
endclass

// reads waiting on full reorder lines while their extent is released and given away
class clm_tb_test_fence_stalled_read extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h = 0;
    int other = 1;
    int accepted = 0;
    addr_t offsets[$];
    line_t old[$];
    clm_tb_req reads[$], writes[$];
    clm_tb_op op;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(h, 0, 'h100, 1);
    window(other, 0, 'h200, 1);
    env.map(h, 0, 70, 1);

    // RREADY low, reads until none accepted
    env.host[h].rready_pct = 0;
    for (int i = 0; i < 72; i++) begin
      addr_t dev;
      addr_t line = addr_t'(4 * i + i % 4);
      offsets.push_back(line * LINE_BYTES);
      dev = device(h, 0, offsets[i]);
      old.push_back(env.dram[model.chan_port(dev)].contents(model.chan_local(dev) >> 6));
      reads.push_back(env.host[h].read(i % 16, env.addr_of(h, 0, offsets[i])));
    end
    env.cycles(1500);
    foreach (reads[i]) accepted += (reads[i].t_acc >= 0);
    check(accepted < reads.size(), "every read accepted with RREADY low");

    // A read leaves the fence count once its line is in the reorder buffer, so the release
    // needs no R handshake.
    start_release(h, 0, ST_OK, op);
    wait_op(op, 20000, "release with the host's reorder lines full");
    $display(
        "fence_stalled_read: %0d of %0d reads accepted with RREADY low, release completed %0d cycles after the command",
        accepted, reads.size(), op.t_done - op.t_cmd);

    // extent given away, then reads drain
    env.map(other, 2, 70, 1);
    foreach (offsets[i])
      writes.push_back(env.host[other].write(i % 4, env.addr_of(other, 2, offsets[i])));
    env.wait_host(other);
    env.host[h].rready_pct = 100;
    env.wait_host(h);
    // reads past the 64 tags wait in the input register, so their lookup follows the cut-off
    foreach (reads[i]) begin
      check(reads[i].rdata[0] != writes[i].line_data[0], $sformatf(
            "%s returned the new owner's data", reads[i].describe()));
      if (reads[i].t_acc >= 0 && reads[i].t_acc + 8 < op.t_cmd && i < 64) begin
        check(reads[i].rresp[0] == RESP_OKAY && reads[i].rdata[0] == old[i], $sformatf(
              "%s, accepted before the release, did not return the old line", reads[i].describe()));
      end else begin
        check_slverr_one(reads[i]);
      end
    end
    check_none_after(op, h);
  endtask
endclass

// reads taken with RREADY low, 64 tags and 64 reorder lines
class clm_tb_test_read_capacity extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic stalled_reads(int h, int count, int lines, output int accepted);
    clm_tb_req reads[$];
    env.host[h].rready_pct = 0;
    for (int i = 0; i < count; i++)
      reads.push_back(env.host[h].read(
                      i % 16, env.addr_of(h, 0, 64'h100 * i), lines - 1, 6, BURST_INCR));
    env.cycles(1500);
    accepted = 0;
    foreach (reads[i]) accepted += (reads[i].t_acc >= 0);
    env.host[h].rready_pct = 100;
    env.wait_host(h);
  endtask

  task automatic body();
    int h = 0;
    int single, wide;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 72, 1);
    stalled_reads(h, 72, 1, single);
    stalled_reads(h, 20, 4, wide);
    $display(
        "read_capacity: with RREADY low the host took %0d single-line reads and %0d four-line reads",
        single, wide);
    check(single == 66, $sformatf(
          "%0d single-line reads accepted, 64 with a tag and 2 waiting expected", single));
    check(wide == 18, $sformatf(
          "%0d four-line reads accepted, 64 reorder lines hold 16 and the input register 2", wide));
  endtask
endclass

// memory-port data cycles under random reads
class clm_tb_test_mem_util extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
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
      for (int i = 0; i < 4; i++) offsets_on(h, i, -1, 1, load.pool);
    end
    start_loads();
    env.cycles(1500);
    foreach (env.dram[p]) data_start[p] = env.dram[p].data_cycles;
    env.cycles(span);
    foreach (env.dram[p]) begin
      real percent = 100.0 * real'(env.dram[p].data_cycles - data_start[p]) / real'(span);
      $display("mem_util: port %0d carried data on %0.2f%% of %0d cycles", p, percent, span);
      if (percent < worst) worst = percent;
    end
    $display("mem_util: lowest port %0.2f%%, target 90%%", worst);
    stop_loads();
    check(worst >= 90.0, $sformatf("memory port data cycles %0.2f%%, the target is 90%%", worst));
  endtask
endclass

// shares at one memory port, one host offering four times its share
class clm_tb_test_fairness extends clm_tb_ops_base;
  int heavy_lines;

  function new(clm_tb_env env, int heavy_lines);
    super.new(env);
    this.heavy_lines = heavy_lines;
  endfunction

  task automatic body();
    int port = 0;
    int n = env.num_hosts;
    int span = 100000;
    longint start[MAX_HOSTS], stop[MAX_HOSTS];
    longint total = 0;
    real share, worst = 0.0;
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(30, 30, 100);

    // All traffic goes to one memory port. A host port returns one line a cycle, so spread over
    // every port no host could offer four times its share. The others offer twice their share
    // and stay backlogged, so every weighted share is an equal part of the port's throughput.
    for (int h = 0; h < n; h++) begin
      clm_tb_ops_load load;
      window(h, 0, 'h100 + 'h10 * h, 1);
      env.map(h, 0, 2 * h, 1);
      env.map(h, 1, 2 * h + 1, 1);
      load = add_load(h);
      load.lines = (h == 0) ? heavy_lines : 1;
      load.rate = (h == 0) ? 4000 / n : 2000 / n;
      load.max_lines = (h == 0) ? 64 : 32;
      offsets_on(h, 0, port, load.lines, load.pool);
      offsets_on(h, 1, port, load.lines, load.pool);
    end
    start_loads();
    env.cycles(3000);
    snapshot(start);
    env.cycles(span);
    snapshot(stop);
    for (int h = 0; h < n; h++) total += stop[h] - start[h];
    share = real'(total) / real'(n);
    for (int h = 0; h < n; h++) begin
      real deviation = (real'(stop[h] - start[h]) - share) / share;
      $display(
          "%s: host %0d offered %0d lines per 1000 cycles in %0d-line reads, delivered %0d lines, %0.2f%% off its share",
          env.test_name, h, loads[h].rate, loads[h].lines, stop[h] - start[h], 100.0 * deviation);
      if (deviation < 0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
    end
    $display(
        "%s: port %0d delivered %0d lines in %0d cycles, share %0.1f lines, worst deviation %0.2f%%, target 5%%",
        env.test_name, port, total, span, share, 100.0 * worst);
    stop_loads();
    check(worst <= 0.05, $sformatf(
          "a host is %0.2f%% from its share, the target is 5%%", 100.0 * worst));
  endtask
endclass

// release of 64 KiB under full load
class clm_tb_test_release_load extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int releasing = host_five();
    int base_span = 3000;
    longint base_start[MAX_HOSTS], base_stop[MAX_HOSTS];
    longint release_start[MAX_HOSTS], release_stop[MAX_HOSTS];
    longint cycles, t_start, t_stop;
    real worst = 10.0;
    clm_tb_op op;
    env.watchdog = 400000;
    env.start();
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

    snapshot(release_start);
    t_start = env.now;
    start_release(releasing, 0, ST_OK, op);
    wait_op(op, 30000, "release under load");
    snapshot(release_stop);
    t_stop = env.now;
    cycles = op.t_done - op.t_cmd;
    for (int h = 0; h < env.num_hosts; h++) begin
      real base_rate = real'(base_stop[h] - base_start[h]) / real'(base_span);
      real rate = real'(release_stop[h] - release_start[h]) / real'(t_stop - t_start);
      if (h == releasing) continue;
      $display("%s: host %0d %0.3f lines a cycle before the release, %0.3f during it (%0.1f%%)",
               env.test_name, h, base_rate, rate, 100.0 * rate / base_rate);
      if (rate / base_rate < worst) worst = rate / base_rate;
    end
    $display(
        "%s: %0d ports in use, release of 64 KiB completed in %0d cycles from the command (target 3000), lowest bandwidth kept %0.1f%% (target 80%%)",
        env.test_name, 1 << model.chan_p, cycles, 100.0 * worst);
    stop_loads();
    env.wait_idle(50000);
    check_none_after(op, releasing);
    check(cycles <= 3000, $sformatf("release took %0d cycles, the target is 3000", cycles));
    check(worst >= 0.8, $sformatf(
          "a host kept %0.1f%% of its bandwidth, the target is 80%%", 100.0 * worst));
  endtask
endclass

// helpers of the reset tests
class clm_tb_reset_base extends clm_tb_ops_base;
  clm_tb_traffic gens[$];
  int want_port[$];
  int want_id[$];
  bit [31:0] lost_before;

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic start_traffic(int first_host);
    for (int h = first_host; h < env.num_hosts; h++) begin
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
  endtask

  task automatic stop_traffic();
    foreach (gens[i]) gens[i].stop = 1;
    foreach (gens[i]) while (!gens[i].done) @(posedge env.apb.clk);
    gens.delete();
  endtask

  // waits until every memory port holds a transfer
  task automatic wait_memory_busy();
    longint t_end = env.now + 20000;
    bit busy = 0;
    while (!busy) begin
      busy = 1;
      foreach (env.dram[p]) if (env.dram[p].outstanding() == 0) busy = 0;
      if (env.now > t_end) sb.fail("the memory ports never all held a transfer");
      @(posedge env.apb.clk);
    end
  endtask

  // nothing held at any memory port from the first edge of the reset on
  task automatic check_memory_dropped(int count);
    repeat (count) begin
      @(negedge env.apb.clk);
      foreach (env.dram[p])
      if (env.dram[p].outstanding() != 0)
        sb.fail($sformatf(
                "port %0d: DRAM model holds %0d transfers in reset", p, env.dram[p].outstanding()));
    end
  endtask

  task automatic wait_strays(longint count);
    longint t_end = env.now + 2000;
    longint sent = 0;
    while (sent < count) begin
      sent = 0;
      foreach (env.dram[p]) sent += env.dram[p].strays_sent;
      if (env.now > t_end)
        sb.fail($sformatf("the block took %0d of %0d stray responses", sent, count));
      @(posedge env.apb.clk);
    end
  endtask

  function int free_id(ref int used[$]);
    int id;
    do id = env.rng.below(TRACKERS); while (clm_tb_member(id, used));
    used.push_back(id);
    return id;
  endfunction

  // entries with the all-ones address must be memory errors of host 0 with a stray's port and id;
  // the scoreboard matches the others and accounts for the lost ones
  task automatic read_entries(int expected, bit host_events = 0);
    clm_tb_cmd_t c;
    clm_tb_resp_t resp;
    int tag;
    bit slverr;
    bit [31:0] lost;
    int found = 0;
    c.opcode = OP_READ_LOG;
    c.arg = '{0, 0, 0, 0};
    env.cycles(LOG_SLACK);
    forever begin
      longint t_lo = env.now;
      model.propose(c, t_lo, fm.tag_next);
      fm.push(c, tag, slverr);
      fm.wait_resp(tag, resp);
      fm.settle(c, tag, t_lo, resp, -1);
      if (resp.status == ST_LOG_EMPTY) break;
      if (resp.data[1] != '1 || resp.data[2][19:0] != '1) continue;
      found++;
      check(resp.data[0][1:0] == EVT_MEM_ERROR && resp.data[0][7:4] == 0, $sformatf(
            "stray response logged as 0x%08h", resp.data[0]));
      begin
        bit matched = 0;
        foreach (want_id[i]) begin
          if (matched || want_id[i] != int'(resp.data[0][23:16]) ||
              want_port[i] != int'(resp.data[0][10:8]))
            continue;
          want_id.delete(i);
          want_port.delete(i);
          matched = 1;
        end
        check(matched, $sformatf(
              "log entry of port %0d id %0d names no stray response",
              resp.data[0][10:8],
              resp.data[0][23:16]
              ));
      end
    end
    fm.read_ok(REG_LOST, lost);
    sb.log_account(longint'(lost));
    check(found == expected && (host_events || lost == lost_before), $sformatf(
          "%0d log entries and %0d lost for %0d stray responses", found, lost, expected));
    lost_before = lost;
  endtask

  // the last stray R and B of every port, first shown in cycles t_shown_lo to t_shown_hi and
  // taken in cycle t_taken
  function void check_taken(longint t_shown_lo, longint t_shown_hi, longint t_taken);
    foreach (env.dram[p]) begin
      clm_tb_stray_t last[2];
      check(env.dram[p].taken_r.size() > 0 && env.dram[p].taken_b.size() > 0, $sformatf(
            "port %0d: %0d R and %0d B strays taken",
            p,
            env.dram[p].taken_r.size(),
            env.dram[p].taken_b.size()
            ));
      last = '{env.dram[p].taken_r[$], env.dram[p].taken_b[$]};
      foreach (last[i])
      check(
          last[i].t_shown >= t_shown_lo && last[i].t_shown <= t_shown_hi &&
                last[i].t_taken == t_taken,
          $sformatf(
          "port %0d: %s id %0d shown at cycle %0d and taken at %0d, expected shown in %0d to %0d and taken at %0d",
          p,
          (i == 0) ? "R" : "B",
          last[i].id,
          last[i].t_shown,
          last[i].t_taken,
          t_shown_lo,
          t_shown_hi,
          t_taken
          ));
    end
  endfunction

  // every port written and read back, then random traffic again
  task automatic after_reset(int cycles, bit remap);
    foreach (env.dram[p]) env.dram[p].configure(5, 40, 90);
    if (remap) begin
      env.targets.delete();
      map_hosts(2, 0);
    end
    for (int p = 0; p < env.num_ports; p++) begin
      write_read(0, addr_on_port(0, 0, p, 3), 1);
      write_read(0, addr_on_port(0, 1, p, 5), 2);
    end
    start_traffic(0);
    env.cycles(cycles);
    stop_traffic();
    env.wait_idle();
  endtask
endclass

// reset in mid-traffic with the DRAM controllers reset too, and host and APB accesses in the
// first cycle after it
class clm_tb_test_reset_first_cycle extends clm_tb_reset_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    clm_tb_req first_read, first_write;
    addr_t addr0, addr1;
    bit [31:0] value;
    bit slverr;
    env.watchdog = 300000;
    env.start();
    map_hosts(2, 0);
    addr0 = env.addr_of(0, 0, 64'h1C0);
    addr1 = env.addr_of(1, 1, 64'h300);
    foreach (env.dram[p]) begin
      env.dram[p].configure(5, 60, 80);
      env.dram[p].w_ready_pct = 30;
    end
    start_traffic(2);
    for (int i = 0; i < 8; i++) begin
      void'(env.host[0].read(i % 4, env.addr_of(0, i % 2, 64'h40 * i)));
      void'(env.host[1].write(i % 4, env.addr_of(1, i % 2, 64'h80 * i), 1));
    end
    env.cycles(300);
    wait_sent(0);
    wait_sent(1);
    wait_memory_busy();

    // hosts 0 and 1 present a new request in the first cycle after the reset, gaps off
    env.host[0].gap_pct = 0;
    env.host[1].gap_pct = 0;
    env.assert_reset();
    check_memory_dropped(5);
    env.cycles(1);
    first_read  = env.host[0].read(5, addr0);
    first_write = env.host[1].write(6, addr1, 1);
    env.release_reset();

    // the APB setup phase in the same cycle, the access phase in the first with PREADY high
    fm.lock();
    fm.transfer(0, REG_ID, 0, value, slverr);
    fm.unlock();
    check(value == ID_VALUE && !slverr, $sformatf(
          "ID read in the first cycle after reset gave 0x%08h, PSLVERR %0d", value, slverr));
    check(fm.t_setup == env.t_release && fm.t_done == env.t_release + 1, $sformatf(
          "ID read set up at cycle %0d and completed at %0d, reset released at %0d",
          fm.t_setup,
          fm.t_done,
          env.t_release
          ));
    check(first_read.t_issue == env.t_release - 1 && first_write.t_issue == env.t_release - 1,
          $sformatf(
          "host requests shown at cycles %0d and %0d, reset released at %0d",
          first_read.t_issue + 1,
          first_write.t_issue + 1,
          env.t_release
          ));

    env.init();
    env.wait_host(0);
    env.wait_host(1);
    check(first_read.rresp.size() == 1 && first_read.rresp[0] == RESP_DECERR,
          "the read of the first cycle after reset sees no window");
    check(first_write.bresp == RESP_DECERR,
          "the write of the first cycle after reset sees no window");
    check(first_read.t_acc == env.host[0].t_first_arready, $sformatf(
          "the first-cycle AR accepted at %0d, ARREADY first high at %0d",
          first_read.t_acc,
          env.host[0].t_first_arready
          ));
    sb.tally("reset.first_cycle_access");
    stop_traffic();
    foreach (env.host[h]) env.host[h].gap_pct = 0;
    env.wait_idle();
    after_reset(1500, 1);
  endtask
endclass

// R and B with ids that have no outstanding line of their kind: in reset, with the block idle
// and beside a held read and a held write
class clm_tb_test_stray_response extends clm_tb_reset_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int used[$];
    clm_tb_req wr_req, rd_req;
    longint t_end;
    longint total = 0;
    env.watchdog = 300000;
    env.start();
    map_hosts(2, 0);
    foreach (env.dram[p]) env.dram[p].configure(5, 60, 80);
    start_traffic(0);
    env.cycles(400);
    wait_memory_busy();

    // strays shown in reset are held until the readies rise in the second cycle after it, and are
    // then taken and logged
    env.assert_reset();
    check_memory_dropped(2);
    foreach (env.dram[p]) begin
      used.delete();
      env.dram[p].send_stray_r(free_id(used), env.rng.line(), RESP_SLVERR, 1);
      env.dram[p].send_stray_b(free_id(used), RESP_SLVERR);
      want_port.push_back(p);
      want_id.push_back(used[0]);
      want_port.push_back(p);
      want_id.push_back(used[1]);
    end
    env.cycles(6);
    foreach (env.dram[p])
      check(env.dram[p].strays_sent == 0, $sformatf(
            "port %0d: %0d stray responses taken in reset", p, env.dram[p].strays_sent));
    total += 2 * env.num_ports;
    env.release_reset();
    wait_strays(total);
    check_taken(env.t_assert + 1, env.t_release - 1, env.t_release + 1);
    env.init();
    stop_traffic();
    env.wait_idle();
    env.targets.delete();
    map_hosts(2, 0);
    // Traffic runs on across the reset into hosts with no window, and a host whose read and
    // write fail in one cycle loses one of the two decode errors at its holding register.
    read_entries(2 * env.num_ports, 1);

    // with the block idle no id has a line outstanding; one port at a time, so that none is lost
    foreach (env.dram[p]) begin
      clm_tb_dram d = env.dram[p];
      int id;
      used.delete();
      for (int kind = 0; kind < 7; kind++) begin
        id = free_id(used);
        case (kind)
          0: d.send_stray_r(id, env.rng.line(), RESP_OKAY, 0);
          1: d.send_stray_r(id, env.rng.line(), RESP_OKAY, 1);
          2: d.send_stray_r(id, env.rng.line(), RESP_SLVERR, 0);
          3: d.send_stray_b(id, RESP_OKAY);
          4: d.send_stray_b(id, RESP_SLVERR);
          5: d.send_stray_r(id, '0, RESP_OKAY, 0);
          default: d.send_stray_b(used[5], RESP_OKAY);
        endcase
        want_port.push_back(p);
        want_id.push_back((kind == 6) ? used[5] : id);
        total++;
        wait_strays(total);
        env.cycles(3);
      end
    end
    env.cycles(200);
    foreach (env.host[h])
      check(sb.outstanding[h] == 0 && env.host[h].idle(), $sformatf("host %0d not idle", h));
    read_entries(7 * env.num_ports);

    // an R on the id of a write waiting for its B, and a B on the id of a read waiting for its R
    env.dram[0].hold_r = 1;
    env.dram[0].hold_b = 1;
    wr_req = env.host[0].write(3, addr_on_port(0, 0, 0, 7));
    rd_req = env.host[0].read(3, addr_on_port(0, 1, 0, 9));
    t_end = env.now + 2000;
    while (env.dram[0].wr.size() == 0 || env.dram[0].rd.size() == 0) begin
      if (env.now > t_end) sb.fail("the held write and read did not reach port 0");
      @(posedge env.apb.clk);
    end
    want_port = {0, 0};
    want_id   = {env.dram[0].wr_id[0], env.dram[0].rd_id[0]};
    env.dram[0].send_stray_r(env.dram[0].wr_id[0], env.rng.line(), RESP_OKAY, 0);
    env.dram[0].send_stray_b(env.dram[0].rd_id[0], RESP_OKAY);
    total += 2;
    wait_strays(total);
    env.cycles(20);
    check(!rd_req.done, "the held read was answered before memory returned its R");
    env.dram[0].hold_r = 0;
    env.dram[0].hold_b = 0;
    env.wait_host(0);
    check(wr_req.bresp == RESP_OKAY && rd_req.outcome == OUT_MEMORY && rd_req.rresp[0] == RESP_OKAY,
          "the held requests answered after the stray responses");
    read_entries(2);

    // the block keeps working with correct data
    after_reset(2000, 0);
  endtask
endclass

// HOST_DOWN waits in the command queue behind a full response fifo while the host keeps its link
// and its traffic, then takes the port down under that traffic
class clm_tb_test_host_down_live extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int h = host_five();
    clm_tb_ops_load load;
    clm_tb_cmd_t fillers[$];
    clm_tb_cmd_t down;
    clm_tb_op down_op;
    clm_tb_resp_t resp;
    int tags[$];
    longint times[$];
    int tag;
    bit slverr;
    bit [31:0] value;
    longint answered;
    clm_tb_dram last;
    env.start();
    last = env.dram[env.num_ports-1];
    foreach (env.dram[p]) env.dram[p].configure(10, 40, 100);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 12, 1);
    env.map(h, 1, 13, 1);
    load = add_load(h);
    load.lines = 2;
    load.write_pct = 30;
    offsets_on(h, 0, -1, 2, load.pool);
    offsets_on(h, 1, -1, 2, load.pool);
    env.host[h].rready_pct = 70;
    env.host[h].bready_pct = 70;
    start_loads();
    env.cycles(300);

    // eight responses left unread fill the response fifo
    fm.service_on = 0;
    for (int i = 0; i < 8; i++) begin
      clm_tb_cmd_t c;
      c.opcode = OP_SET_ZERO_SHARE;
      c.arg = '{32'(32 + i), 0, 0, 0};
      times.push_back(env.now);
      fm.push(c, tag, slverr);
      check(!slverr, $sformatf("filler command %0d refused", i));
      tags.push_back(tag);
      fillers.push_back(c);
    end
    value = 0;
    for (int i = 0; i < 100 && value[11:8] != 8; i++) fm.read_ok(REG_STATUS, value);
    check(value[11:8] == 8, $sformatf("STATUS 0x%0h: response fifo not full", value));

    // the host keeps being served while its HOST_DOWN waits
    down.opcode = OP_HOST_DOWN;
    down.arg = '{32'(h), 0, 0, 0};
    sb.host_going_down[h] = 1;
    times.push_back(env.now);
    model.propose(down, env.now, fm.tag_next);
    down_op = model.proposal_op;
    fm.push(down, tag, slverr);
    check(!slverr, "HOST_DOWN refused with PSLVERR");
    answered = sb.reads_done[h] + sb.writes_done[h];
    env.cycles(400);
    answered = sb.reads_done[h] + sb.writes_done[h] - answered;
    $display("host_down_live: host %0d answered %0d requests while its HOST_DOWN waited", h,
             answered);
    check(answered > 0, "no response while HOST_DOWN waited behind the full response fifo");
    check(sb.t_stop_seen[h] < 0 && !sb.host_stopped[h], $sformatf(
          "the port stopped at cycle %0d while HOST_DOWN waited behind the full response fifo",
          sb.t_stop_seen[h]
          ));

    // The fifo drains and HOST_DOWN takes the port down under traffic. The last memory port
    // stalls meanwhile, so that the completion cannot be read before the response. The stall
    // starts 100 cycles ahead of the drain, so that the host has lines held there when it stops.
    last.stall_from  = env.now;
    last.stall_until = 64'h7FFF_FFFF_FFFF;
    env.cycles(100);
    fm.service_on = 1;
    foreach (fillers[i]) begin
      fm.wait_resp(tags[i], resp);
      fm.settle(fillers[i], tags[i], times[i], resp, ST_OK);
    end
    fm.wait_resp(tag, resp);
    fm.settle(down, tag, times[$], resp, ST_OK);
    last.stall_until = env.now;
    stop_loads();
    wait_op(down_op, 30000, "HOST_DOWN under traffic");
    if (sb.t_stop_seen[h] >= 0) sb.tally("host_down.stop_seen_live");

    // back up, after the host has let go of the AW and W it still showed, so that HOST_UP finds
    // no request in flight
    env.host[h].drop_link();
    env.cycles(2);
    fm.host_up(h);
    env.host[h].restart();
    env.host[h].rready_pct = 100;
    env.host[h].bready_pct = 100;
    fm.set_zero_share(32);
    env.wait_idle();
  endtask
endclass

// completion records of HOST_DOWN read before the response is settled, and before it is read
class clm_tb_test_host_down_comp_first extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // pushes HOST_DOWN and returns its tag and operation without settling the response
  task automatic push_down(int h, output int tag, output clm_tb_op op, output clm_tb_cmd_t down,
                           output longint t_lo);
    bit slverr;
    down.opcode = OP_HOST_DOWN;
    down.arg = '{32'(h), 0, 0, 0};
    t_lo = env.now;
    sb.host_going_down[h] = 1;
    model.propose(down, t_lo, fm.tag_next);
    op = model.proposal_op;
    fm.push(down, tag, slverr);
    check(!slverr, "HOST_DOWN refused with PSLVERR");
    check(op != null, $sformatf("the model does not take HOST_DOWN of host %0d as starting", h));
  endtask

  task automatic body();
    int idle = host_five();
    int busy = (env.num_hosts > 8) ? 8 : 2;
    int tag;
    longint t_lo;
    clm_tb_cmd_t down;
    clm_tb_resp_t resp;
    clm_tb_op op;
    clm_tb_req reads[$];
    bit [31:0] value;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(idle, 0, 'h100, 1);
    window(busy, 0, 'h200, 1);
    env.map(idle, 0, 14, 1);
    env.map(busy, 0, 15, 1);
    write_read(idle, env.addr_of(idle, 0, 64'h80), 1);

    // idle host: the service reads the response and then the record, and the response is
    // settled after the record
    env.host[idle].drop_link();
    push_down(idle, tag, op, down, t_lo);
    wait_op(op, 5000, "HOST_DOWN of an idle host");
    fm.wait_resp(tag, resp);
    fm.settle(down, tag, t_lo, resp, ST_OK);
    fm.host_down(idle, ST_ALREADY);

    // Host with reads held at memory and responses disabled, so the record is read first. The
    // response is read once the interrupt is enabled again.
    foreach (env.dram[p]) env.dram[p].configure(200, 200, 100);
    for (int i = 0; i < 6; i++)
      reads.push_back(env.host[busy].read(i, env.addr_of(busy, 0, 64'h40 * i)));
    wait_sent(busy);
    env.cycles(20);
    env.host[busy].drop_link();
    fm.enable_interrupts(1 << INT_COMP);
    push_down(busy, tag, op, down, t_lo);
    wait_op(op, 5000, "HOST_DOWN of a host with reads at memory");
    fm.read_ok(REG_STATUS, value);
    check(value[11:8] == 1, $sformatf(
          "STATUS 0x%0h: the response of HOST_DOWN is not waiting", value));
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    fm.wait_resp(tag, resp);
    fm.settle(down, tag, t_lo, resp, ST_OK);
    fm.host_down(busy, ST_ALREADY);
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);

    // both back up
    fm.host_up(idle);
    fm.host_up(busy);
    env.host[idle].restart();
    env.host[busy].restart();
    write_read(idle, env.addr_of(idle, 0, 64'h80), 2);
    write_read(busy, env.addr_of(busy, 0, 64'h80), 2);
  endtask
endclass

// HOST_DOWN taken by an idle executor and behind commands of known cycles
class clm_tb_test_host_down_cycles extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // STATUS read with its access phase in cycle t, from a falling edge
  task automatic status_at(longint t, output bit [31:0] value);
    while (env.now + 3 < t) @(negedge env.apb.clk);
    fm.read_ok(REG_STATUS, value);
    check(env.now == t, $sformatf("STATUS read in cycle %0d, meant for cycle %0d", env.now, t));
  endtask

  task automatic finish_down(int h, int tag);
    clm_tb_op op = model.find_op(tag);
    check(op != null, $sformatf("no operation for HOST_DOWN of host %0d", h));
    if (op != null) wait_op(op, 5000, "HOST_DOWN of an idle host");
    fm.host_up(h);
  endtask

  // The executor is idle, so HOST_DOWN is taken in the cycle after its CMD write, and STATUS is
  // read in cycle T + offset.
  task automatic down_alone(int h, int offset);
    clm_tb_cmd_t down;
    clm_tb_exec_cmd entry;
    longint t_lo;
    int tag;
    bit [31:0] value;
    fm.service_on = 0;
    push_only(OP_HOST_DOWN, h, 0, 0, 0, down, tag, t_lo, entry);
    check(entry.exact() && entry.t_lo == entry.t_write + 1, $sformatf(
          "HOST_DOWN written in cycle %0d alone is taken in cycles %0d to %0d",
          entry.t_write,
          entry.t_lo,
          entry.t_hi
          ));
    status_at(entry.t_lo + offset, value);
    check(value[11:8] == ((offset >= 4) ? 1 : 0), $sformatf(
          "STATUS 0x%0h in cycle T + %0d of HOST_DOWN", value, offset));
    fm.service_on = 1;
    settle_ok(down, tag, t_lo);
    finish_down(h, tag);
  endtask

  // SET_WINDOW, SET_QOS and ADD_EXTENT queued ahead of HOST_DOWN, 73, 3 and 13 cycles
  task automatic down_queued(int h, int g, int dx);
    clm_tb_cmd_t cmds[4];
    clm_tb_exec_cmd entries[4];
    longint times[4];
    int tags[4];
    longint expected;
    push_only(OP_SET_WINDOW, (1 << 16) | (3 << 8) | g, 'h230, 'h10, (12 << 8) | 1, cmds[0], tags[0],
              times[0], entries[0]);
    push_only(OP_SET_QOS, g, 1, 0, 64, cmds[1], tags[1], times[1], entries[1]);
    push_only(OP_ADD_EXTENT, (1 << 8) | g, 0, dx, 0, cmds[2], tags[2], times[2], entries[2]);
    push_only(OP_HOST_DOWN, h, 0, 0, 0, cmds[3], tags[3], times[3], entries[3]);
    foreach (cmds[i]) settle_ok(cmds[i], tags[i], times[i]);
    expected = entries[0].t_write + 1 + 73 + 3 + 13;
    check(entries[0].exact() && entries[0].t_lo == entries[0].t_write + 1,
          "SET_WINDOW with the executor idle is not taken in the cycle after its CMD write");
    check(entries[3].exact() && entries[3].t_lo == expected, $sformatf(
          "HOST_DOWN behind three commands is taken in cycles %0d to %0d, the table gives %0d",
          entries[3].t_lo,
          entries[3].t_hi,
          expected
          ));
    check(entries[3].t_write + 1 < expected, "HOST_DOWN was not queued behind the commands");
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    finish_down(h, tags[3]);
  endtask

  task automatic body();
    int h = host_five();
    int g = (h == 1) ? 2 : 6;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 20, 1);
    for (int w = 0; w < 3; w++) window(g, w, 'h200 + 'h10 * w, 'h10, 3, 12, 0);
    write_read(h, env.addr_of(h, 0, 64'h40), 1);

    // response level in the cycle before the response and in its cycle
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    down_alone(h, 3);
    down_alone(h, 4);

    // completion records are read only after HOST_DOWN is settled, because it is settled last
    fm.enable_interrupts(1 << INT_RESP);
    down_queued(h, g, 21);
    write_read(h, env.addr_of(h, 0, 64'h80), 2);
  endtask
endclass

// A read of one host is dropped by HOST_DOWN while its five-line piece may still be admitted,
// and reads of two other hosts to the last line of the piece are taken in one of the three cycles
// after the stop. Memory port 0 stalls across the stop, so that every line of the piece reaches
// memory after both handshakes and the two reads queue behind it on that line.
//
// The completion record is read once both reads are answered. Each of them takes by its data the
// earliest memory read of the line, so the first takes the dropped read's own, and the dropped
// line must take the memory read of the second. With prompt set the record is read as soon as it
// is shown, before that memory read completes, and the scoreboard finds no memory read it may give
// the dropped line.
class clm_tb_test_host_down_tail extends clm_tb_ops_base;
  // earliest admission after the host handshake, in cycles
  localparam int ADMIT_EARLIEST = 7;
  localparam int STALL_AFTER_STOP = 40;

  bit prompt;

  // cycles from a falling edge to the access phase of the CMD write of a command pushed there
  int push_cycles;

  // rounds with a dropped piece admitted into the stop and a read of its line, by cycle after it
  int hits[3];

  function new(clm_tb_env env, bit prompt = 0);
    super.new(env);
    this.prompt = prompt;
  endfunction

  task automatic measure_push();
    longint start;
    @(negedge env.apb.clk);
    start = env.now;
    fm.set_zero_share(32);
    push_cycles = int'(sb.last_cmd.t_write - start);
  endtask

  // reads presented so that their handshakes fall in cycle t
  task automatic reads_at(clm_tb_req reqs[$], longint t);
    @(negedge env.apb.clk);
    while (env.now + 2 < t) @(negedge env.apb.clk);
    check(env.now + 2 == t, $sformatf(
          "reads meant for cycle %0d presented for cycle %0d", t, env.now + 2));
    @(posedge env.apb.clk);
    foreach (reqs[i]) present_read(reqs[i].host, reqs[i]);
  endtask

  // the handshake of the host's read is lead cycles from the stop S, the others read in S + after
  task automatic round(int h, int others[2], addr_t offset, int lead, int after);
    clm_tb_dram memory = env.dram[0];
    clm_tb_req dropped;
    clm_tb_req first[$];
    clm_tb_req tail[$];
    clm_tb_cmd_t down;
    clm_tb_exec_cmd entry;
    clm_tb_op op;
    longint t_push;
    longint stop;
    longint t_end;
    int tag;
    bit shared = 0;
    if (!prompt) fm.enable_interrupts(1 << INT_RESP);
    memory.stall_from = env.now;
    memory.stall_until = 64'h7FFF_FFFF_FFFF;

    // HOST_DOWN taken by the idle executor, with the read of the host timed against its stop
    dropped = env.host[h].make(0, 1, env.addr_of(h, 0, offset + 'h20), 7, 5, BURST_INCR);
    first.push_back(dropped);
    @(negedge env.apb.clk);
    t_push = env.now;
    stop   = t_push + push_cycles + 1 + DOWN_STOP_CYCLES;
    fork
      reads_at(first, stop + lead);
    join_none
    push_only(OP_HOST_DOWN, 32'(h), 0, 0, 0, down, tag, t_push, entry);
    op = model.proposal_op;
    check(op != null, $sformatf("the model does not take HOST_DOWN of host %0d as starting", h));
    check(entry.exact() && entry.t_lo == entry.t_write + 1, $sformatf(
          "HOST_DOWN written in cycle %0d alone is taken in cycles %0d to %0d",
          entry.t_write,
          entry.t_lo,
          entry.t_hi
          ));
    check(entry.t_lo + DOWN_STOP_CYCLES == stop, $sformatf(
          "HOST_DOWN stops the port in cycle %0d, the read was timed for a stop in cycle %0d",
          entry.t_lo + DOWN_STOP_CYCLES,
          stop
          ));
    memory.stall_until = stop + STALL_AFTER_STOP;

    // two reads of the last line of the piece
    foreach (others[i])
      tail.push_back(env.host[others[i]].make(
                     0, 2, env.addr_of(others[i], 0, offset + 'h100), 0, 6, BURST_INCR));
    reads_at(tail, stop + after);
    settle_ok(down, tag, t_push);
    t_end = env.now + 5000;
    while (!tail[0].done || !tail[1].done) begin
      if (env.now > t_end) sb.fail("reads after the stop not answered");
      @(posedge env.apb.clk);
    end
    check(dropped.t_acc == stop + lead, $sformatf(
          "read of host %0d taken in cycle %0d, meant for cycle %0d", h, dropped.t_acc, stop + lead
          ));
    foreach (tail[i])
      check(tail[i].t_acc == stop + after, $sformatf(
            "read of host %0d taken in cycle %0d, meant for cycle %0d",
            tail[i].host,
            tail[i].t_acc,
            stop + after
            ));
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    if (op != null) wait_op(op, 5000, "HOST_DOWN");
    check(dropped.outcome == OUT_DROPPED, $sformatf("%s not dropped", dropped.describe()));

    // the dropped read took memory reads, and its last line can only have been admitted from S
    foreach (dropped.mem_events[e])
      foreach (tail[i])
        foreach (tail[i].mem_events[f])
          if (dropped.mem_events[e].dev_line == tail[i].mem_events[f].dev_line) shared = 1;
    if (shared && dropped.t_acc + ADMIT_EARLIEST + dropped.nlines - 1 >= stop) begin
      sb.tally("host_down.read_tail_contended");
      hits[after-1]++;
    end
    $display(
        "host_down_tail: read of host %0d taken in S%0d, %0d of its lines at memory, reads of hosts %0d and %0d in S+%0d",
        h, lead, dropped.mem_events.size(), others[0], others[1], after);

    // back up with nothing in flight
    env.host[h].drop_link();
    env.cycles(2);
    fm.host_up(h);
    env.host[h].restart();
  endtask

  task automatic body();
    int h = host_five();
    int others[2] = '{(h + 1) % env.num_hosts, (h + 2) % env.num_hosts};
    int count = 0;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    fm.set_channel(0, 8, 0);
    window(h, 0, 'h100, 1);
    env.map(h, 0, 24, 1);
    foreach (others[i]) begin
      window(others[i], 0, 'h200 + 'h100 * i, 1);
      env.share(others[i], 0, 24, 0);
    end
    measure_push();
    for (int after = 1; after <= 3; after++) begin
      for (int lead = -7; lead >= -12; lead--) begin
        round(h, others, addr_t'(count) * 'h400, lead, after);
        count++;
      end
    end
    foreach (hits[i])
      check(
          hits[i] > 0, $sformatf(
          "no dropped piece admitted into the stop shared its line with reads taken in S+%0d", i + 1
          ));
  endtask
endclass

function automatic clm_tb_test clm_tb_create_ops_test(string name, clm_tb_env env);
  case (name)
    "host_down_live": begin
      clm_tb_test_host_down_live t = new(env);
      return t;
    end
    "release_add": begin
      clm_tb_test_release_add t = new(env);
      return t;
    end
    "release_link_drop": begin
      clm_tb_test_release_link_drop t = new(env);
      return t;
    end
    "release_stalled": begin
      clm_tb_test_release_stalled t = new(env);
      return t;
    end
    "release_capped": begin
      clm_tb_test_release_capped t = new(env);
      return t;
    end
    "share_twice": begin
      clm_tb_test_share_twice t = new(env);
      return t;
    end
    "dx_limit": begin
      clm_tb_test_dx_limit t = new(env);
      return t;
    end
    "quota_min": begin
      clm_tb_test_quota_min t = new(env);
      return t;
    end
    "zero_fail": begin
      clm_tb_test_zero_fail t = new(env);
      return t;
    end
    "hostdown_queue_full": begin
      clm_tb_test_hostdown_queue_full t = new(env);
      return t;
    end
    "multi_line_starve": begin
      clm_tb_test_multi_line_starve t = new(env);
      return t;
    end
    "fence_stalled_read": begin
      clm_tb_test_fence_stalled_read t = new(env);
      return t;
    end
    "read_capacity": begin
      clm_tb_test_read_capacity t = new(env);
      return t;
    end
    "mem_util": begin
      clm_tb_test_mem_util t = new(env);
      return t;
    end
    "fairness_64": begin
      clm_tb_test_fairness t = new(env, 1);
      return t;
    end
    "fairness_256": begin
      clm_tb_test_fairness t = new(env, 4);
      return t;
    end
    "release_load": begin
      clm_tb_test_release_load t = new(env);
      return t;
    end
    "reset_first_cycle": begin
      clm_tb_test_reset_first_cycle t = new(env);
      return t;
    end
    "stray_response": begin
      clm_tb_test_stray_response t = new(env);
      return t;
    end
    "churn": begin
      clm_tb_test_churn t = new(env);
      return t;
    end
    "host_down_comp_first": begin
      clm_tb_test_host_down_comp_first t = new(env);
      return t;
    end
    "host_down_cycles": begin
      clm_tb_test_host_down_cycles t = new(env);
      return t;
    end
    "host_down_tail": begin
      clm_tb_test_host_down_tail t = new(env);
      return t;
    end
    "host_down_tail_prompt": begin
      clm_tb_test_host_down_tail t = new(env, 1);
      return t;
    end
    default: return clm_tb_create_qos_test(name, env);
  endcase
endfunction
