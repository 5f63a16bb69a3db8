// random traffic of one host that waits out link drops and keeps to windows 0 and 1
class clm_tb_churn_traffic extends clm_tb_traffic;
  int issued;
  int pause_pct = 0;

  function new(clm_tb_env env, int h);
    super.new(env, h);
    rng = new(env.seed * 64'h4B + 64'(h) * 64'h2C9 + 64'h17);
  endfunction

  // an illegal request; an unheld extent is taken only through windows 0 and 1
  function void illegal_request(output addr_t addr, output int len, output int size,
                                output int burst);
    clm_tb_target_t target;
    int kind = rng.below(6);
    len   = 0;
    size  = 6;
    burst = BURST_INCR;
    addr  = 64'h0_FF00_0000_0000 + (rng.next() & 64'hFF_FFC0);
    if (kind inside {[1 : 4]} && pick_target(target))
      void'(legal(target, 0, addr, len, size, burst));
    len   = 0;
    size  = 6;
    burst = BURST_INCR;
    case (kind)
      1: burst = BURST_FIXED;
      2: len = 7;
      3: begin
        addr = (addr | 64'hFC0);
        len  = 1;
      end
      4: size = 7;
      5: begin
        for (int attempt = 0; attempt < 16; attempt++) begin
          int lx = rng.below(env.fmap_entries);
          addr_t logical = (addr_t'(lx) << env.model.ext_log) + (rng.next() & 64'hFFC0);
          if (env.model.entry(h, lx).valid) continue;
          for (int w = 0; w < 2; w++) begin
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

  task automatic run_churn();
    clm_tb_target_t target;
    while (!stop) begin
      addr_t addr;
      int len, size, burst;
      bit write;
      int id;
      if (!env.host[h].link_up || env.sb.outstanding[h] + env.host[h].queued() >= max_outstanding) begin
        @(posedge env.apb.clk);
        continue;
      end
      write = rng.chance(write_pct);
      id = rng.below(ids);
      if (rng.chance(error_pct)) begin
        illegal_request(addr, len, size, burst);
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
      issued++;
      if (rng.chance(pause_pct)) env.cycles(rng.range(1, 20));
    end
    done = 1;
  endtask
endclass

// fabric-manager commands of every kind while every host runs traffic and memory varies
class clm_tb_test_churn extends clm_tb_test;
  clm_tb_rng rng;
  clm_tb_churn_traffic gens[$];
  int lx_pool[MAX_HOSTS][$];
  int dx_count;
  int commands;
  int status_count[int][int];
  int zero_errors_set;
  bit varying;

  function new(clm_tb_env env);
    super.new(env);
    rng = new(env.seed * 64'hC3 + 64'h5);
  endfunction

  // command with the status the model allows
  task automatic issue(int opcode, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                       bit [31:0] arg3, output int status);
    clm_tb_cmd_t c;
    c.opcode = opcode;
    c.arg = '{arg0, arg1, arg2, arg3};
    fm.command(c, status, -1);
    if (sb.verbose)
      $display(
          "%0d churn command 0x%02h args %p: %s", env.now, opcode, c.arg, clm_tb_status_name(status)
      );
    status_count[opcode][status] = status_count[opcode].exists(status) ?
        status_count[opcode][status] + 1 : 1;
    commands++;
  endtask

  function int count(int opcode, int status);
    if (!status_count.exists(opcode) || !status_count[opcode].exists(status)) return 0;
    return status_count[opcode][status];
  endfunction

  function bit op_on_dx(int dx);
    foreach (model.ops[i]) if (model.ops[i].kind == OPK_RELEASE && model.ops[i].dx == dx) return 1;
    return 0;
  endfunction

  function bit op_on_host(int h);
    foreach (model.ops[i]) if (model.ops[i].host == h) return 1;
    return 0;
  endfunction

  function int hosts_up();
    int n = 0;
    for (int h = 0; h < env.num_hosts; h++) if (model.host_state[h] == HOST_UP) n++;
    return n;
  endfunction

  function int pick_host();
    return rng.chance(3) ? 15 : rng.below(env.num_hosts);
  endfunction

  function int pick_lx(int h);
    if (h >= env.num_hosts) h = 0;
    // the lx field has 11 bits, so only the small build's map can be overrun
    if (env.fmap_entries < 2048 && rng.chance(3))
      return env.fmap_entries + rng.below(2048 - env.fmap_entries);
    return lx_pool[h][rng.below(lx_pool[h].size())];
  endfunction

  function int pick_dx();
    if (rng.chance(3)) return model.dx_limit() + rng.below(16);
    return rng.below(dx_count);
  endfunction

  // an extent owned by another host, or any dx
  function int owned_dx(int h);
    int owned[$];
    int owner;
    bit [MAX_HOSTS-1:0] sharers;
    for (int dx = 0; dx < dx_count; dx++)
    if (model.own_view(dx, 0, owner, sharers) == OWN_OWNED && owner != h) owned.push_back(dx);
    if (owned.size() == 0 || rng.chance(15)) return pick_dx();
    return owned[rng.below(owned.size())];
  endfunction

  function int free_dx();
    int free[$];
    int owner;
    bit [MAX_HOSTS-1:0] sharers;
    for (int dx = 0; dx < dx_count; dx++)
    if (model.own_view(dx, 0, owner, sharers) == OWN_FREE && !op_on_dx(dx)) free.push_back(dx);
    if (free.size() == 0 || rng.chance(20)) return pick_dx();
    return free[rng.below(free.size())];
  endfunction

  // a held lx of host h, or any lx
  function int held_lx(int h);
    int held[$];
    if (h < env.num_hosts)
      foreach (env.targets[i]) if (env.targets[i].host == h) held.push_back(env.targets[i].lx);
    if (held.size() == 0 || rng.chance(10)) return pick_lx(h);
    return held[rng.below(held.size())];
  endfunction

  // a new holding becomes a target once any release of its dx has been accounted for
  task automatic hold(int h, int lx, int dx, bit rw);
    clm_tb_target_t t = '{host: h, lx: lx, dx: dx, rw: rw};
    longint t_end = env.now + 50000;
    while (op_on_dx(
        dx
    )) begin
      if (env.now > t_end) sb.fail($sformatf("release of dx 0x%0h never completed", dx));
      @(posedge env.apb.clk);
    end
    env.targets.push_back(t);
  endtask

  task automatic add_extent();
    int status;
    int h = pick_host();
    int lx = pick_lx(h);
    int dx = free_dx();
    bit rw = !rng.chance(15);
    issue(OP_ADD_EXTENT, (rw << 8) | h, lx, dx, 0, status);
    if (status == ST_OK) hold(h, lx, dx, rw);
  endtask

  task automatic share_extent();
    int status;
    int h = pick_host();
    int lx = pick_lx(h);
    int dx = owned_dx(h);
    bit rw = rng.chance(50);
    issue(OP_SHARE_EXTENT, (rw << 8) | h, lx, dx, 0, status);
    if (status == ST_OK) hold(h, lx, dx, rw);
  endtask

  task automatic release_extent();
    int status;
    int h = pick_host();
    int lx = held_lx(h);
    clm_tb_entry_t e;
    if (h < env.num_hosts && lx < env.fmap_entries) e = model.entry(h, lx);
    else e = '{default: 0};

    // one or two failed zero-fill writes on the first line of an owned extent
    if (e.valid && e.owner && rng.chance(15)) begin
      addr_t dev = addr_t'(e.dx) << model.ext_log;
      int p = model.chan_port(dev);
      addr_t line = model.chan_local(dev) >> 6;
      env.dram[p].berr_count[line] = rng.chance(30) ? 2 : 1;
      zero_errors_set++;
    end
    issue(OP_RELEASE_EXTENT, h, lx, 0, 0, status);
    if (status == ST_OK) env.forget(h, lx);
  endtask

  task automatic set_qos();
    int status;
    int h = pick_host();
    int weight = rng.chance(5) ? 0 : rng.range(1, 255);
    int cap = rng.chance(60) ? 0 : rng.range(128, 4096);
    int quota = rng.chance(5) ? (rng.chance(50) ? 4 : 65) : rng.range(5, 64);
    issue(OP_SET_QOS, h, weight, cap, quota, status);
  endtask

  // windows 4 to 7 carry no traffic; their bases lie clear of windows 0 and 1
  task automatic set_window(int host = -1);
    int status;
    int h = (host < 0) ? pick_host() : host;
    int w = rng.range(4, 7);
    bit enable = !rng.chance(30);
    int ways_set[8] = '{1, 2, 3, 4, 6, 8, 12, 16};
    int ways = ways_set[rng.below(8)];
    int gran = rng.range(8, 14);
    int pos = rng.below(ways);
    longint base = 'h4000 + 'h40 * (h % 16) + 'h8 * (w - 4);
    longint size = rng.range(1, 8);
    case (rng.below(
        12
    ))
      0: size = 0;
      1: base = 'hFFFFFF;
      2: ways = 5;
      3: gran = 15;
      4: pos = ways;
      default: ;
    endcase
    issue(OP_SET_WINDOW, (enable << 16) | (w << 8) | h, 32'(base), 32'(size),
          (pos << 16) | (gran << 8) | ways, status);
  endtask

  // every holding of one host released, then its unused windows changed while it maps nothing
  task automatic vacate();
    int status;
    int h = rng.below(env.num_hosts);
    clm_tb_target_t held[$];
    foreach (env.targets[i]) if (env.targets[i].host == h) held.push_back(env.targets[i]);
    wait_host_ops(h);
    foreach (held[i]) begin
      issue(OP_RELEASE_EXTENT, h, held[i].lx, 0, 0, status);
      if (status == ST_OK) env.forget(h, held[i].lx);
      wait_host_ops(h);
    end
    set_window(h);
    set_window(h);
    sb.tally("churn.vacate");
  endtask

  // a host takes one operation at a time
  task automatic wait_host_ops(int h);
    longint t_end = env.now + 60000;
    while (op_on_host(
        h
    )) begin
      if (env.now > t_end) sb.fail($sformatf("operations of host %0d never completed", h));
      @(posedge env.apb.clk);
    end
  endtask

  // the host's link drops and the host is taken down; the last host up is only named when down
  task automatic link_drop();
    int status;
    int h = pick_host();
    if (h < env.num_hosts && model.host_state[h] == HOST_UP && hosts_up() <= 1) begin
      for (int i = 0; i < env.num_hosts; i++) if (model.host_state[i] != HOST_UP) h = i;
      if (model.host_state[h] == HOST_UP) return;
    end
    if (h < env.num_hosts && model.host_state[h] == HOST_UP) env.host[h].drop_link();
    issue(OP_HOST_DOWN, h, 0, 0, 0, status);
    if (status == ST_OK) sb.tally("churn.link_drop");
  endtask

  // a down host comes back once its HOST_DOWN has been accounted for
  task automatic host_up(int h);
    int status;
    longint t_end = env.now + 50000;
    issue(OP_HOST_UP, h, 0, 0, 0, status);
    if (status != ST_OK || h >= env.num_hosts) return;
    while (op_on_host(
        h
    ) || sb.outstanding[h] > 0) begin
      if (env.now > t_end)
        sb.fail($sformatf("host %0d up with requests of before its HOST_DOWN", h));
      @(posedge env.apb.clk);
    end
    env.host[h].restart();
  endtask

  task automatic any_host_up();
    int down[$];
    for (int h = 0; h < env.num_hosts; h++) if (model.host_state[h] != HOST_UP) down.push_back(h);
    if (down.size() == 0) host_up(pick_host());
    else host_up(down[rng.below(down.size())]);
  endtask

  task automatic read_log();
    bit got = 1;
    for (int i = 0; i < 16 && got; i++) fm.read_log(got);
  endtask

  // memory behaviour changes every few thousand cycles
  task automatic vary_memory();
    while (varying) begin
      foreach (env.dram[p]) begin
        clm_tb_dram d = env.dram[p];
        int low = rng.range(2, 30);
        d.configure(low, low + rng.range(0, 150), rng.range(40, 100));
        d.refresh_period = rng.chance(60) ? rng.range(400, 1200) : 0;
        d.refresh_len = rng.range(10, 40);
        d.poison_pct = rng.below(3);
        d.rerr_pct = rng.below(2);
        d.berr_pct = rng.below(2);
        d.in_order = rng.chance(20);
        if (rng.chance(15)) begin
          d.stall_from  = env.now + rng.range(0, 1000);
          d.stall_until = d.stall_from + rng.range(50, 400);
        end
      end
      env.cycles(rng.range(1500, 4000));
    end
  endtask

  task automatic body();
    int lbase1;
    int n = env.num_hosts;
    int rounds = env.large_build ? 160 : 240;
    void'($value$plusargs("rounds=%d", rounds));
    env.watchdog = env.large_build ? 600000 : 500000;
    env.start();
    dx_count = 8 * n;

    // twelve-way window then a one-way window behind it, as in random
    for (int h = 0; h < n; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1, 12, 11, (5 * h) % 12);
      window(h, 1, 'h800 + 'h10 * h, 1, 1, 12, 0);
      lbase1 = int'(model.win[h][1].lbase >> model.ext_log);
      for (int i = 0; i < 5; i++) begin
        lx_pool[h].push_back(i);
        lx_pool[h].push_back(lbase1 + i);
      end
    end
    for (int h = 0; h < n; h++) begin
      env.map(h, 0, 4 * h, 1);
      env.map(h, lbase1, 4 * h + 1, 1);
      env.map(h, lbase1 + 1, 4 * h + 2, 0);
    end
    for (int h = 0; h < n; h++) env.share(h, 1, 4 * ((h + 1) % n), rng.chance(50));

    foreach (env.dram[p]) env.dram[p].berr_skip_zero = 1;
    for (int h = 0; h < n; h++) begin
      clm_tb_churn_traffic g = new(env, h);
      g.max_outstanding = 10;
      g.error_pct = 4;
      g.hot_bytes = 4096;
      g.hot_pct = 60;
      g.ids = 4;
      g.pause_pct = 5;
      env.host[h].rready_pct = 80;
      env.host[h].bready_pct = 80;
      env.host[h].gap_pct = 10;
      gens.push_back(g);
    end
    foreach (gens[i]) begin
      automatic clm_tb_churn_traffic g = gens[i];
      fork
        g.run_churn();
      join_none
    end
    varying = 1;
    fork
      vary_memory();
    join_none

    // the command stream
    for (int round = 0; round < rounds; round++) begin
      int choice = rng.below(100);
      env.cycles(rng.range(10, 250));
      if (choice < 26) add_extent();
      else if (choice < 40) share_extent();
      else if (choice < 62) release_extent();
      else if (choice < 72) set_qos();
      else if (choice < 77) set_window();
      else if (choice < 80) vacate();
      else if (choice < 86) link_drop();
      else if (choice < 92) any_host_up();
      else read_log();
    end

    // every host back up, then traffic stops
    for (int h = 0; h < n; h++) begin
      longint t_end = env.now + 100000;
      while (model.host_state[h] != HOST_UP) begin
        if (env.now > t_end) sb.fail($sformatf("host %0d never came back up", h));
        host_up(h);
        env.cycles(50);
      end
    end
    env.cycles(2000);
    varying = 0;
    foreach (gens[i]) gens[i].stop = 1;
    foreach (gens[i]) while (!gens[i].done) @(posedge env.apb.clk);
    foreach (env.dram[p]) begin
      env.dram[p].stall_from  = -1;
      env.dram[p].stall_until = -1;
    end

    $display("churn: %0d commands, %0d releases with failed zero-fill writes set up", commands,
             zero_errors_set);
    foreach (status_count[op])
      foreach (status_count[op][st])
        $display("churn: opcode 0x%02h %s %0d", op, clm_tb_status_name(st), status_count[op][st]);
    foreach (gens[i]) $display("churn: host %0d issued %0d requests", i, gens[i].issued);
    check(count(OP_ADD_EXTENT, ST_OK) > 0 && count(OP_RELEASE_EXTENT, ST_OK) > 0 && count(
          OP_SHARE_EXTENT, ST_OK) > 0 && count(OP_SET_QOS, ST_OK) > 0 && count(OP_HOST_DOWN, ST_OK
          ) > 0 && count(OP_HOST_UP, ST_OK) > 0,
          "the command stream left a command kind without one success");
    foreach (gens[i]) check(gens[i].issued > 0, $sformatf("host %0d issued no request", i));
  endtask
endclass
