// Cycles from the R of a line at memory to AR valid of the line that its freed quota admits. The
// line reaches the host port by cycle 4, the arbiter sees the entry a cycle later and grants in
// that cycle, and AR valid follows one cycle after the grant.
localparam int QUOTA_RETURN = 6;

// tolerance of a weighted share, from the fairness target
localparam real SHARE_TOLERANCE = 0.05;

// token bucket depth in 1/256 line
localparam int BUCKET_DEPTH = 32 * 256;

class clm_tb_qos_base extends clm_tb_ops_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  function void in_band(string what, real value, real low, real high);
    $display("%s: %s %0.4f, expected %0.4f to %0.4f", env.test_name, what, value, low, high);
    check(value >= low && value <= high, $sformatf(
          "%s %0.4f, expected %0.4f to %0.4f", what, value, low, high));
  endfunction

  // hosts spread over the build
  function int pick_host(int in_large, int in_small);
    return env.large_build ? in_large : in_small;
  endfunction

  function int host_of(clm_tb_mem_event ev);
    int dx = int'(ev.dev_line >> (model.ext_log - 6));
    foreach (env.targets[i]) if (env.targets[i].dx == dx) return env.targets[i].host;
    return -1;
  endfunction

  // lines of host h at the port at cycle t, from the address handshake through the R
  function int held_at(int port, int h, longint t);
    int count = 0;
    foreach (env.dram[port].reads_log[i]) begin
      clm_tb_mem_event ev = env.dram[port].reads_log[i];
      if (host_of(ev) == h && ev.t_addr <= t && (ev.t_done < 0 || ev.t_done >= t)) count++;
    end
    return count;
  endfunction

  function int peak_at(int port, int h, longint first, longint last);
    int peak = 0;
    for (longint t = first; t <= last; t++) begin
      int held = held_at(port, h, t);
      if (held > peak) peak = held;
    end
    return peak;
  endfunction

  // reads of host h whose AR came after cycle t, with the first and last AR valid
  function int reads_after(int port, int h, longint t, output longint first, output longint last);
    int count = 0;
    first = -1;
    last  = -1;
    foreach (env.dram[port].reads_log[i]) begin
      clm_tb_mem_event ev = env.dram[port].reads_log[i];
      if (host_of(ev) != h || ev.t_addr <= t) continue;
      count++;
      if (first < 0 || ev.t_valid < first) first = ev.t_valid;
      if (ev.t_valid > last) last = ev.t_valid;
    end
    return count;
  endfunction

  function int reads_done(int port);
    int count = 0;
    foreach (env.dram[port].reads_log[i]) count += (env.dram[port].reads_log[i].t_done >= 0);
    return count;
  endfunction

  function clm_tb_mem_event last_done(int port);
    clm_tb_mem_event found = null;
    foreach (env.dram[port].reads_log[i]) begin
      clm_tb_mem_event ev = env.dram[port].reads_log[i];
      if (ev.t_done >= 0 && (found == null || ev.t_done > found.t_done)) found = ev;
    end
    return found;
  endfunction

  // reads of one host to distinct lines of one port, all queued at once
  function void queue_reads(int h, int port, int count, int lines, ref clm_tb_req reads[$]);
    addr_t pool[$];
    offsets_on(h, 0, port, lines, pool);
    offsets_on(h, 1, port, lines, pool);
    if (pool.size() < count)
      sb.fail($sformatf("host %0d has %0d places on port %0d", h, pool.size(), port));
    for (int i = 0; i < count; i++)
    reads.push_back(env.host[h].read(i % 16, pool[i], lines - 1, 6, BURST_INCR));
  endfunction

  // AR or AW handshakes at each memory port by owning host, from the DRAM models' extent counts
  function void port_counts(bit write, ref longint counts[MAX_PORTS][MAX_HOSTS]);
    for (int p = 0; p < MAX_PORTS; p++) for (int h = 0; h < MAX_HOSTS; h++) counts[p][h] = 0;
    foreach (env.dram[p]) begin
      foreach (env.targets[i]) begin
        int dx = env.targets[i].dx;
        if (write && env.dram[p].writes_by_dx.exists(dx))
          counts[p][env.targets[i].host] += env.dram[p].writes_by_dx[dx];
        if (!write && env.dram[p].reads_by_dx.exists(dx))
          counts[p][env.targets[i].host] += env.dram[p].reads_by_dx[dx];
      end
    end
  endfunction

  function void count_extents();
    foreach (env.dram[p]) env.dram[p].dx_shift = model.ext_log - 6;
  endfunction

  // every read answered, with memory's R let through
  task automatic drain(int port);
    env.dram[port].hold_r = 0;
    env.wait_idle(20000);
    env.dram[port].hold_r = 1;
    env.dram[port].reads_log.delete();
  endtask
endclass

// tracker quotas at their boundary with the port's reads held at memory
class clm_tb_test_qos_quota extends clm_tb_qos_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // the hosts hold exactly what their quotas cover in whole pieces
  task automatic fill_check(int port, int hosts[$], int quota[$], int pieces[$], int lines);
    env.cycles(200);
    foreach (hosts[i]) begin
      int fit = quota[i] / lines;
      int expected = ((pieces[i] < fit) ? pieces[i] : fit) * lines;
      int held = held_at(port, hosts[i], env.now);
      int peak = peak_at(port, hosts[i], 0, env.now);
      $display("%s: host %0d with quota %0d and %0d pieces of %0d lines holds %0d lines, peak %0d",
               env.test_name, hosts[i], quota[i], pieces[i], lines, held, peak);
      check(held == expected && peak == expected, $sformatf(
            "host %0d with quota %0d holds %0d lines at port %0d (peak %0d), expected %0d",
            hosts[i],
            quota[i],
            held,
            port,
            peak,
            expected
            ));
    end
  endtask

  // One held line is let through at a time, taken from each host in turn. The host that owned it
  // must get exactly the pieces that now fit its quota, the first within QUOTA_RETURN cycles and
  // its lines in consecutive cycles, and every other host nothing.
  task automatic walk(int port, int hosts[$], int quota[$], int pieces[$], int lines, int steps);
    clm_tb_dram dram = env.dram[port];
    int delays[$];
    for (int s = 0; s < steps; s++) begin
      int done_before = reads_done(port);
      int done_now;
      longint t_end = env.now + 500;
      clm_tb_mem_event freed;
      longint t_r;
      int owner;
      dram.r_choice = null;
      for (int k = 0; k < hosts.size() && dram.r_choice == null; k++) begin
        int h = hosts[(s+k)%hosts.size()];
        foreach (dram.rd[i])
        if (dram.r_choice == null && host_of(dram.rd[i]) == h) dram.r_choice = dram.rd[i];
      end
      dram.r_release = 1;
      do begin
        if (env.now > t_end) sb.fail($sformatf("port %0d did not return a held read", port));
        @(posedge env.apb.clk);
        done_now = reads_done(port);
      end while (done_now == done_before);
      freed = last_done(port);
      t_r   = freed.t_done;
      owner = host_of(freed);
      env.cycles(QUOTA_RETURN + lines + 16);
      foreach (hosts[i]) begin
        longint first, last, unused_first, unused_last;
        int fresh = reads_after(port, hosts[i], t_r, first, last);
        int expected = 0;
        int held = held_at(port, hosts[i], t_r);
        if (hosts[i] == owner) begin
          int all = reads_after(port, hosts[i], -1, unused_first, unused_last);
          int queued = pieces[i] - (all - fresh) / lines;
          int room = quota[i] - (held - 1);
          int fit = (room > 0) ? room / lines : 0;
          expected = ((queued < fit) ? queued : fit) * lines;
        end
        check(fresh == expected, $sformatf(
              "host %0d (quota %0d, %0d lines held at cycle %0d): %0d lines admitted after the R of host %0d, expected %0d",
              hosts[i],
              quota[i],
              held,
              t_r,
              fresh,
              owner,
              expected
              ));
        if (expected > 0) begin
          delays.push_back(int'(first - t_r));
          check(first - t_r <= QUOTA_RETURN, $sformatf(
                "host %0d: AR valid %0d cycles after the R that freed its quota, at most %0d expected",
                hosts[i],
                first - t_r,
                QUOTA_RETURN
                ));
          if (expected == lines)
            check(last - first == lines - 1, $sformatf(
                  "host %0d: the %0d lines of a piece reached memory over %0d cycles",
                  hosts[i],
                  lines,
                  last - first + 1
                  ));
        end
      end
    end
    dram.r_choice = null;
    begin
      string text = "";
      foreach (delays[i]) text = {text, $sformatf(" %0d", delays[i])};
      $display("%s: %0d steps of %0d-line pieces, cycles from R to the next AR:%s", env.test_name,
               steps, lines, text);
    end
  endtask

  task automatic body();
    int port = 0;
    int a = pick_host(2, 0);
    int b = pick_host(13, 3);
    clm_tb_req reads[$];
    env.watchdog = 400000;
    env.start();

    // 4 KiB granules keep a four-line read on one port
    fm.set_channel(clm_tb_log2(longint'(env.num_ports)), 12, 0);
    window(a, 0, 'h100, 1);
    window(b, 0, 'h200, 1);
    env.map(a, 0, 20, 1);
    env.map(a, 1, 21, 1);
    env.map(b, 0, 22, 1);
    env.map(b, 1, 23, 1);
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    env.dram[port].keep_reads = 1;
    env.dram[port].hold_r = 1;

    // single lines at quota 7
    fm.set_qos(a, 1, 0, 7);
    queue_reads(a, port, 24, 1, reads);
    fill_check(port, '{a}, '{7}, '{24}, 1);
    walk(port, '{a}, '{7}, '{24}, 1, 12);
    drain(port);

    // four-line pieces at quota 10, where a third piece needs two lines freed
    fm.set_qos(a, 1, 0, 10);
    queue_reads(a, port, 8, 4, reads);
    fill_check(port, '{a}, '{10}, '{8}, 4);
    walk(port, '{a}, '{10}, '{8}, 4, 14);
    drain(port);

    // two hosts at quotas 5 and 59 fill every tracker entry of the port
    fm.set_qos(a, 1, 0, 5);
    fm.set_qos(b, 1, 0, 59);
    queue_reads(a, port, 16, 1, reads);
    queue_reads(b, port, 62, 1, reads);
    fill_check(port, '{a, b}, '{5, 59}, '{16, 62}, 1);
    walk(port, '{a, b}, '{5, 59}, '{16, 62}, 1, 24);
    drain(port);
    fm.set_qos(a, 1, 0, 64);
    fm.set_qos(b, 1, 0, 64);
    env.dram[port].hold_r = 0;
    env.dram[port].keep_reads = 0;
    foreach (reads[i]) check(reads[i].outcome == OUT_MEMORY, {reads[i].describe(), " not served"});
  endtask
endclass

// SET_QOS raising and then lowering a quota below the lines in flight
class clm_tb_test_qos_quota_change extends clm_tb_test_qos_quota;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int port = 0;
    int a = pick_host(9, 2);
    clm_tb_req reads[$];
    longint first, last;
    int fresh;
    env.watchdog = 400000;
    env.start();
    window(a, 0, 'h100, 1);
    env.map(a, 0, 30, 1);
    env.map(a, 1, 31, 1);
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    env.dram[port].keep_reads = 1;
    env.dram[port].hold_r = 1;
    fm.set_qos(a, 1, 0, 20);
    queue_reads(a, port, 60, 1, reads);
    fill_check(port, '{a}, '{20}, '{60}, 1);

    // raised: the queued pieces fill the new quota and no more
    fm.set_qos(a, 1, 0, 48);
    env.cycles(2 + 28 + QUOTA_RETURN + 40);
    fill_check(port, '{a}, '{48}, '{60}, 1);

    // Lowered to 8 with 48 lines in flight. The lines run on, and no piece is admitted until
    // fewer than 8 remain.
    fm.set_qos(a, 1, 0, 8);
    env.cycles(4);
    fresh = reads_after(port, a, -1, first, last);
    check(fresh == 48, $sformatf("%0d lines admitted before the quota was lowered", fresh));
    walk(port, '{a}, '{8}, '{60}, 1, 46);
    check(held_at(port, a, env.now) == 8, $sformatf(
          "host %0d holds %0d lines at quota 8 after the walk", a, held_at(port, a, env.now)));
    drain(port);
    fm.set_qos(a, 1, 0, 64);
    env.dram[port].hold_r = 0;
    env.dram[port].keep_reads = 0;
    foreach (reads[i]) check(reads[i].outcome == OUT_MEMORY, {reads[i].describe(), " not served"});
  endtask
endclass

// token bucket caps: a burst from a full bucket and the rate over a window
class clm_tb_test_qos_cap extends clm_tb_qos_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // Lines taken over a window follow the bucket, B_end = B_start + cap * cycles - 256 * lines.
  // A request is taken while the bucket is not negative and charged a cycle later, so the bucket
  // stays above two requests below zero, and with a backlog it is taken down again within a cycle
  // of reaching zero. Up to two requests wait in the input register without a charge.
  task automatic rate(int h, int cap, int lines, int write_pct, int burst, int span);
    clm_tb_ops_load load;
    longint base, start, taken, delivered, held_start, held_stop, held_most;
    real   request = 256.0 * real'(lines);
    real   slack = 5.0 * real'(lines) + real'(cap) / 256.0;
    string name = $sformatf("cap %0d/256, %0d-line requests, %0d%% writes", cap, lines, write_pct);
    fm.set_qos(h, 1, cap, 64);
    env.wait_host(h);

    // full bucket after an idle spell, then a backlog
    if (burst > 0) env.cycles(((32 + 2 * lines + 1) * 256 + cap - 1) / cap + 16);
    load = add_load(h);
    load.lines = lines;
    load.write_pct = write_pct;
    offsets_on(h, 0, -1, lines, load.pool);
    offsets_on(h, 1, -1, lines, load.pool);
    base = env.host[h].accepted;
    start_loads();
    while (env.host[h].accepted == base) @(posedge env.apb.clk);
    if (burst > 0) begin
      real most = real'($floor((real'(BUCKET_DEPTH) + real'(cap * (burst + 2))) / request)) + 4.0;
      real least = real'($ceil(
          (real'(BUCKET_DEPTH) + real'(cap * (burst - 2)) - request - real'(cap)) / request
      ));
      env.cycles(burst - 1);
      in_band($sformatf("%s, requests taken in the first %0d cycles from a full bucket", name, burst
              ), real'(env.host[h].accepted - base), least, most);
    end

    // a window in the steady state
    env.cycles(400);
    start = env.host[h].accepted;
    delivered = sb.lines_read[h] + sb.lines_written[h];
    held_start = sb.outstanding[h];
    env.cycles(span);
    taken = (env.host[h].accepted - start) * lines;
    delivered = sb.lines_read[h] + sb.lines_written[h] - delivered;
    held_stop = sb.outstanding[h];
    stop_loads();
    in_band($sformatf("%s, lines taken in %0d cycles", name, span), real'(taken),
            real'(cap) * real'(span) / 256.0 - slack, real'(cap) * real'(span) / 256.0 + slack);
    held_most = held_start > held_stop ? held_start : held_stop;
    in_band($sformatf("%s, lines delivered in %0d cycles", name, span), real'(delivered),
            real'(cap) * real'(span) / 256.0 - slack - real'(held_most * lines),
            real'(cap) * real'(span) / 256.0 + slack + real'(held_most * lines));
    env.wait_host(h);
  endtask

  task automatic body();
    int h = pick_host(11, 1);
    env.watchdog = 400000;
    env.start();
    window(h, 0, 'h100, 1);
    env.map(h, 0, 40, 1);
    env.map(h, 1, 41, 1);
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    rate(h, 16, 1, 0, 64, 4096);
    rate(h, 75, 1, 50, 64, 4096);
    rate(h, 1, 1, 0, 0, 8192);
    rate(h, 128, 1, 0, 64, 4096);
    rate(h, 75, 4, 0, 0, 4096);
    fm.set_qos(h, 1, 0, 64);
  endtask
endclass

// delivered shares of backlogged hosts on one port against their weights
class clm_tb_test_qos_weights extends clm_tb_qos_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic shares(int hosts[$], int weights[$], int span);
    int port = 0;
    int sum = 0;
    string ratio = "";
    longint start[MAX_HOSTS], stop[MAX_HOSTS];
    longint total = 0;
    foreach (hosts[i]) begin
      clm_tb_ops_load load = add_load(hosts[i]);
      ratio = {ratio, (i > 0) ? ":" : "", $sformatf("%0d", weights[i])};
      fm.set_qos(hosts[i], weights[i], 0, 64);
      offsets_on(hosts[i], 0, port, 1, load.pool);
      offsets_on(hosts[i], 1, port, 1, load.pool);
      sum += weights[i];
    end
    start_loads();
    env.cycles(2000);
    snapshot(start);
    env.cycles(span);
    snapshot(stop);
    stop_loads();
    foreach (hosts[i]) total += stop[hosts[i]] - start[hosts[i]];
    foreach (hosts[i]) begin
      real share = real'(weights[i]) / real'(sum);
      real got = real'(stop[hosts[i]] - start[hosts[i]]) / real'(total);
      in_band($sformatf("weights %s, share of host %0d at weight %0d", ratio, hosts[i], weights[i]),
              got, share * (1.0 - SHARE_TOLERANCE), share * (1.0 + SHARE_TOLERANCE));
    end

    // A port admits a line a cycle while lines wait, entries are free and memory keeps up. The
    // lines delivered in a window can exceed those admitted in it by the 64 tracker entries.
    in_band($sformatf("weights %s, lines a cycle at port %0d", ratio, port),
            real'(total) / real'(span), 0.95, 1.0 + real'(TRACKERS) / real'(span));
    foreach (hosts[i]) fm.set_qos(hosts[i], 1, 0, 64);
    env.wait_idle();
  endtask

  task automatic body();
    int a = pick_host(3, 0);
    int b = pick_host(9, 2);
    int c = pick_host(14, 3);
    env.watchdog = 400000;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(30, 30, 100);
    window(a, 0, 'h100, 1);
    window(b, 0, 'h200, 1);
    window(c, 0, 'h300, 1);
    env.map(a, 0, 50, 1);
    env.map(a, 1, 51, 1);
    env.map(b, 0, 52, 1);
    env.map(b, 1, 53, 1);
    env.map(c, 0, 54, 1);
    env.map(c, 1, 55, 1);
    shares('{a, c}, '{1, 3}, 10000);
    shares('{a, b, c}, '{1, 2, 5}, 10000);
  endtask
endclass

// grants to a host whose next piece arrives in the cycle after its grant
class clm_tb_test_qos_back_to_back extends clm_tb_qos_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // the port's reads in order of AR valid, with no cycle lost between the first and the last
  function void stream_check(string what, int port, int expected, longint host_span,
                             ref int owners[$]);
    clm_tb_mem_event log[$] = env.dram[port].reads_log;
    longint first = -1, last = -1;
    log.sort(ev) with (ev.t_valid);
    owners.delete();
    foreach (log[i]) begin
      owners.push_back(host_of(log[i]));
      if (first < 0) first = log[i].t_valid;
      last = log[i].t_valid;
    end
    $display("%s: %s, %0d reads at port %0d from cycle %0d to %0d, host handshakes over %0d cycles",
             env.test_name, what, log.size(), port, first, last, host_span + 1);
    check(log.size() == expected, $sformatf(
          "%s: %0d reads at port %0d, expected %0d", what, log.size(), port, expected));
    check(last - first <= host_span, $sformatf(
          "%s: the port's ARs took %0d cycles, the hosts' handshakes %0d",
          what,
          last - first + 1,
          host_span + 1
          ));
  endfunction

  function longint handshake_span(clm_tb_req reads[$]);
    longint first = -1, last = -1;
    foreach (reads[i]) begin
      if (first < 0 || reads[i].t_acc < first) first = reads[i].t_acc;
      if (reads[i].t_acc > last) last = reads[i].t_acc;
    end
    return last - first;
  endfunction

  function void served(clm_tb_req reads[$]);
    foreach (reads[i])
    check(reads[i].outcome == OUT_MEMORY && reads[i].mem_events.size() == reads[i].nlines,
          $sformatf("%s: %0d memory reads", reads[i].describe(), reads[i].mem_events.size()));
  endfunction

  // Deficit round-robin gives each backlogged host 4 * weight lines a round. While both hosts
  // still have reads waiting, the rounds they have had differ by at most one, with one more
  // allowed for the deficits carried in from earlier traffic.
  function void rounds_check(int owners[$], int hosts[$], int weights[$], int counts[$]);
    int granted[2] = '{0, 0};
    int worst = 0;
    int bound = 8 * weights[0] * weights[1];
    foreach (owners[i]) begin
      int drift;
      foreach (hosts[k]) if (owners[i] == hosts[k]) granted[k]++;
      if (granted[0] == counts[0] || granted[1] == counts[1]) break;
      drift = weights[1] * granted[0] - weights[0] * granted[1];
      if (drift < 0) drift = -drift;
      if (drift > worst) worst = drift;
    end
    $display("%s: weights %0d and %0d, largest drift %0d of weight-scaled lines, at most %0d",
             env.test_name, weights[0], weights[1], worst, bound);
    check(worst <= bound, $sformatf(
          "hosts %0d and %0d at weights %0d and %0d drift %0d weight-scaled lines apart, at most %0d",
          hosts[0],
          hosts[1],
          weights[0],
          weights[1],
          worst,
          bound
          ));
  endfunction

  task automatic body();
    int port = 0;
    int a = pick_host(6, 1);
    int b = pick_host(7, 2);
    int owners[$];
    clm_tb_req reads[$], mine[$], other[$], writes[$];
    addr_t line_x, line_y;
    line_t last_x, last_y;
    env.watchdog = 400000;
    env.start();
    window(a, 0, 'h100, 1);
    window(b, 0, 'h200, 1);
    env.map(a, 0, 60, 1);
    env.map(a, 1, 61, 1);
    env.map(b, 0, 62, 1);
    env.map(b, 1, 63, 1);
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);
    env.dram[port].keep_reads = 1;

    // one host, a read every cycle
    queue_reads(a, port, 48, 1, reads);
    env.wait_idle();
    served(reads);
    stream_check("one host", port, 48, handshake_span(reads), owners);
    env.dram[port].reads_log.delete();

    // writes to two lines back to back, with reads of one of them between
    line_x = addr_on_port(a, 0, port, 3);
    line_y = addr_on_port(a, 0, port, 5);
    for (int i = 0; i < 16; i++) begin
      writes.push_back(env.host[a].write(1, (i % 2) ? line_y : line_x));
      if (i % 2 == 0) void'(env.host[a].read(2, line_x));
    end
    env.wait_idle();
    foreach (writes[i]) check(writes[i].bresp == RESP_OKAY, {writes[i].describe(), " not OKAY"});
    last_x = writes[14].line_data[0];
    last_y = writes[15].line_data[0];
    begin
      addr_t dev_x = device(a, 0, line_x - env.addr_of(a, 0, 0));
      addr_t dev_y = device(a, 0, line_y - env.addr_of(a, 0, 0));
      check(env.dram[port].contents(model.chan_local(dev_x) >> 6) == last_x,
            "line x does not hold the last write of the host");
      check(env.dram[port].contents(model.chan_local(dev_y) >> 6) == last_y,
            "line y does not hold the last write of the host");
    end
    env.dram[port].reads_log.delete();

    // two hosts at weights 1 and 2, a read every cycle from each
    fm.set_qos(b, 2, 0, 64);
    mine.delete();
    other.delete();
    queue_reads(a, port, 48, 1, mine);
    queue_reads(b, port, 48, 1, other);
    env.wait_idle();
    served(mine);
    served(other);
    reads = {mine, other};
    stream_check("two hosts together", port, 96, 95, owners);
    rounds_check(owners, '{a, b}, '{1, 2}, '{48, 48});
    fm.set_qos(b, 1, 0, 64);
    env.dram[port].reads_log.delete();

    // two hosts in turn, each every other cycle
    begin
      addr_t pool_a[$], pool_b[$];
      mine.delete();
      other.delete();
      offsets_on(a, 1, port, 1, pool_a);
      offsets_on(b, 1, port, 1, pool_b);
      for (int i = 0; i < 64; i++) begin
        int h = (i % 2) ? b : a;
        clm_tb_req req = env.host[h].make(
            0, i % 8, (i % 2) ? pool_b[i/2] : pool_a[i/2], 0, 6, BURST_INCR
        );
        present_read(h, req);
        if (i % 2) other.push_back(req);
        else mine.push_back(req);
        @(posedge env.apb.clk);
      end
      env.wait_idle();
      served(mine);
      served(other);
      reads = {mine, other};
      stream_check("two hosts in turn", port, 64, handshake_span(reads), owners);
      foreach (owners[i])
      check(owners[i] == ((i % 2) ? b : a), $sformatf(
            "read %0d at port %0d came from host %0d, the hosts alternate", i, port, owners[i]));
    end
    env.dram[port].keep_reads = 0;
  endtask
endclass

// zero-fill of an owner release against backlogged hosts on the same port
class clm_tb_test_qos_zero_share extends clm_tb_qos_base;
  int releasing;
  int loaded[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // Share of the cycles that the engine may take: its own, and at most the turns of the idle
  // releasing host at weight 1 against the loaded hosts at 255.
  function void share_band(int share, output real low, output real high);
    real own = real'(share) / 256.0;
    real turns = 4.0 / (4.0 + 4.0 * 255.0 * real'(loaded.size()));
    low  = own * (1.0 - SHARE_TOLERANCE);
    high = (own + (1.0 - own) * turns) * (1.0 + SHARE_TOLERANCE);
  endfunction

  task automatic fill(int share, int lx);
    clm_tb_op op;
    real low, high;
    longint hosts_before, hosts_after;
    fm.set_zero_share(share);
    env.map(releasing, lx, 90 + lx, 1);
    env.cycles(1000);
    hosts_before = sb.mem_reads;
    start_release(releasing, lx, ST_OK, op);
    wait_op(op, 40000, $sformatf("release at zero-fill share %0d", share));
    hosts_after = sb.mem_reads;
    env.forget(releasing, lx);
    share_band(share, low, high);
    in_band($sformatf(
            "zero-fill share %0d/256, lines a cycle from the first to the last write", share),
            real'(op.lines) / real'(op.t_zero_written - op.t_zero_first + 1), low, high);
    $display("%s: %0d host reads at the port from the command to the completion, %0d cycles",
             env.test_name, hosts_after - hosts_before, op.t_done - op.t_cmd);
  endtask

  task automatic body();
    int port = 0;
    real low, high;
    longint   written;
    clm_tb_op op;
    releasing = pick_host(5, 1);
    loaded = env.large_build ? '{4, 12} : '{0, 2};
    env.watchdog = 400000;
    env.start();

    // every line on one port
    fm.set_channel(0, 8, 0);
    foreach (env.dram[p]) env.dram[p].configure(30, 30, 100);
    window(releasing, 0, 'h100, 1);
    fm.set_qos(releasing, 1, 0, 64);
    foreach (loaded[i]) begin
      clm_tb_ops_load load = add_load(loaded[i]);
      window(loaded[i], 0, 'h200 + 'h10 * i, 1);
      env.map(loaded[i], 0, 70 + 2 * i, 1);
      env.map(loaded[i], 1, 71 + 2 * i, 1);
      fm.set_qos(loaded[i], 255, 0, 64);
      offsets_on(loaded[i], 0, port, 1, load.pool);
      offsets_on(loaded[i], 1, port, 1, load.pool);
    end
    start_loads();
    fill(32, 0);
    fill(256, 1);

    // share 1 over a window, then the rest of the pass at 256
    fm.set_zero_share(1);
    env.map(releasing, 3, 93, 1);
    env.cycles(1000);
    start_release(releasing, 3, ST_OK, op);
    while (op.t_zero_first < 0) @(posedge env.apb.clk);
    written = op.zero_writes;
    env.cycles(12800);
    share_band(1, low, high);
    in_band("zero-fill share 1/256, lines a cycle over 12800 cycles",
            real'(op.zero_writes - written) / 12800.0, low, high);
    fm.set_zero_share(256);
    wait_op(op, 40000, "release finished at zero-fill share 256");
    env.forget(releasing, 3);
    fill(51, 2);
    stop_loads();
    fm.set_zero_share(32);
    foreach (loaded[i]) fm.set_qos(loaded[i], 1, 0, 64);
  endtask
endclass

// a cap of 0 set while the bucket is in debt, and a cap set after it
class clm_tb_test_qos_cap_zero extends clm_tb_qos_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // ARREADY in cycle t, read at the falling edge inside it
  task automatic arready_at(int h, longint t, output bit ready);
    while (env.now + 1 < t) @(negedge env.apb.clk);
    check(env.now + 1 == t, $sformatf(
          "ARREADY read in cycle %0d, meant for cycle %0d", env.now + 1, t));
    ready = env.host[h].vif.arready;
  endtask

  task automatic body();
    int h = pick_host(11, 1);
    int burst = 200;
    int tag;
    bit slverr;
    bit early;
    bit late;
    longint t_lo;
    longint base;
    clm_tb_cmd_t uncap;
    clm_tb_exec_cmd entry;
    clm_tb_resp_t resp;
    real most;
    real least;
    env.start();
    window(h, 0, 'h100, 1);
    env.map(h, 0, 40, 1);
    foreach (env.dram[p]) env.dram[p].configure(10, 10, 100);

    // nine 4-line reads from a full bucket at 1/256 line a cycle leave it about 4 lines in debt
    fm.set_qos(h, 1, 1, 64);
    for (int i = 0; i < 9; i++) void'(env.host[h].read(i, env.addr_of(h, 0, 64'h100 * i), 3));
    env.wait_host(h);
    @(negedge env.apb.clk);
    check(env.host[h].vif.arready == 0, "ARREADY high with the bucket in debt");

    // one read waits with room in the input register, and the cap of 0 takes effect in T + 4
    void'(env.host[h].read(0, env.addr_of(h, 0, 64'h1000)));
    env.cycles(20);
    check(env.host[h].accepted == 9, "a read was taken with the bucket in debt");
    uncap.opcode = OP_SET_QOS;
    uncap.arg = '{32'(h), 1, 0, 64};
    t_lo = env.now;
    fm.push(uncap, tag, slverr);
    check(!slverr, "SET_QOS refused with PSLVERR");
    entry = sb.last_cmd;
    check(entry.exact() && entry.t_lo == entry.t_write + 1, $sformatf(
          "SET_QOS written in cycle %0d alone is taken in cycles %0d to %0d",
          entry.t_write,
          entry.t_lo,
          entry.t_hi
          ));
    arready_at(h, entry.t_lo + 3, early);
    arready_at(h, entry.t_lo + 4, late);
    check(!early, "ARREADY high in cycle T + 3 of a cap of 0, before the cap takes effect");
    check(late, "ARREADY low in cycle T + 4 of a cap of 0 with room in the input register");
    fm.wait_resp(tag, resp);
    fm.settle(uncap, tag, t_lo, resp, ST_OK);
    env.wait_host(h);
    sb.tally("qos.cap_zero_in_debt");

    // a cap set later starts from a full bucket of 32 lines
    fm.set_qos(h, 1, 1, 64);
    base = env.host[h].accepted;
    for (int i = 0; i < 40; i++) void'(env.host[h].read(i % 16, env.addr_of(h, 0, 64'h40 * i)));
    while (env.host[h].accepted == base) @(posedge env.apb.clk);
    env.cycles(burst - 1);
    most  = real'($floor((real'(BUCKET_DEPTH) + real'(burst + 2)) / 256.0)) + 4.0;
    least = real'($ceil((real'(BUCKET_DEPTH) + real'(burst - 2) - 257.0) / 256.0));
    in_band($sformatf("reads taken in the first %0d cycles of a cap set after a cap of 0", burst),
            real'(env.host[h].accepted - base), least, most);
    fm.set_qos(h, 1, 0, 64);
    env.wait_host(h);
  endtask
endclass

// shares of each memory port against the weights, with every host's lines spread over two ports
class clm_tb_test_qos_weight_ports extends clm_tb_qos_base;
  localparam int PORTS_USED = 2;
  string misses[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic shares(string what, int hosts[$], int weights[$], bit write, int span);
    int sum = 0;
    longint start[MAX_PORTS][MAX_HOSTS], stop[MAX_PORTS][MAX_HOSTS];
    foreach (hosts[i]) begin
      clm_tb_ops_load load = add_load(hosts[i]);
      load.ids = 64;
      load.write_pct = write ? 100 : 0;
      for (int lx = 0; lx < 4; lx++) offsets_on(hosts[i], lx, -1, 1, load.pool);
      if (weights[i] != 1) fm.set_qos(hosts[i], weights[i], 0, 64);
      sum += weights[i];
    end
    start_loads();
    env.cycles(2000);
    port_counts(write, start);
    env.cycles(span);
    port_counts(write, stop);
    stop_loads();

    for (int p = 0; p < PORTS_USED; p++) begin
      longint total = 0;
      real rate;
      foreach (hosts[i]) total += stop[p][hosts[i]] - start[p][hosts[i]];
      foreach (hosts[i]) begin
        longint lines = stop[p][hosts[i]] - start[p][hosts[i]];
        real share = real'(weights[i]) / real'(sum);
        real got = real'(lines) / real'(total);
        real low = share * (1.0 - SHARE_TOLERANCE);
        real high = share * (1.0 + SHARE_TOLERANCE);
        string text = $sformatf(
            "%s, port %0d, host %0d at weight %0d: %0d of %0d lines, share %0.4f, expected %0.4f to %0.4f",
            what,
            p,
            hosts[i],
            weights[i],
            lines,
            total,
            got,
            low,
            high
        );
        $display("%s: %s", env.test_name, text);
        if (got < low || got > high) misses.push_back(text);
      end

      // The testbench cannot see whether every host had lines queued at the port in every cycle,
      // so the port's rate is printed and not checked.
      rate = real'(total) / real'(span);
      $display("%s: %s, port %0d admitted %0.4f lines a cycle", env.test_name, what, p, rate);
    end
    foreach (hosts[i]) if (weights[i] != 1) fm.set_qos(hosts[i], 1, 0, 64);
    env.wait_idle();
  endtask

  task automatic body();
    int four  [$] = '{0, 1, 2, 3};
    int every [$];
    int spread[$];
    env.watchdog = 400000;
    env.start();
    fm.set_channel(1, 8, 0);
    foreach (env.dram[p]) env.dram[p].configure(20, 20, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      for (int lx = 0; lx < 4; lx++) env.map(h, lx, 4 * h + lx, 1);
      every.push_back(h);
      spread.push_back(1);
    end
    count_extents();

    // host 0 at weight 2 against three hosts at 1, reads and then writes
    shares("reads at 2:1:1:1", four, '{2, 1, 1, 1}, 0, 10000);
    shares("writes at 2:1:1:1", four, '{2, 1, 1, 1}, 1, 10000);

    // every host, three of them weighted in the large build and two in the small one
    if (env.large_build) begin
      spread[2]  = 2;
      spread[7]  = 3;
      spread[13] = 4;
    end else begin
      spread[1] = 2;
      spread[3] = 2;
    end
    shares("reads of every host", every, spread, 0, 10000);

    foreach (misses[i]) $display("%s: outside the band: %s", env.test_name, misses[i]);
    check(misses.size() == 0, $sformatf(
          "%0d shares outside their bands, the first: %s",
          misses.size(),
          (misses.size() > 0) ? misses[0] : ""
          ));
  endtask
endclass

// a host that always has a read waiting at AR, in single lines or in 256-byte reads
class clm_tb_heavy_load extends clm_tb_ops_load;
  bit bursts;
  int max_reqs;
  addr_t pages[$];

  function new(clm_tb_env env, int h, bit bursts);
    super.new(env, h);
    this.bursts = bursts;

    // 64 tags and two input registers, and one more request at AR
    max_reqs = bursts ? 24 : 67;
  endfunction

  virtual function bit room();
    return env.sb.outstanding[h] + env.host[h].queued() < max_reqs;
  endfunction

  // A 256-byte read at a random 256-byte position of a 4 KiB page is aligned in four full
  // lines, 32 bytes in with four full beats, or 32 bytes in with eight 32-byte beats over five
  // lines. The last form stops one position short of the page end, because from there it would
  // cross into the next page.
  virtual function void issue();
    int id = rng.below(ids);
    int form;
    addr_t slot;
    addr_t addr;
    if (!bursts) begin
      void'(env.host[h].read(id, pool[rng.below(pool.size())], 0, 6, BURST_INCR));
      return;
    end
    form = rng.below(3);
    slot = addr_t'(rng.below((form == 2) ? 15 : 16));
    addr = pages[rng.below(pages.size())] + slot * 256 + ((form > 0) ? 32 : 0);
    if (form == 2) void'(env.host[h].read(id, addr, 7, 5, BURST_INCR));
    else void'(env.host[h].read(id, addr, 3, 6, BURST_INCR));
  endfunction
endclass

// fairness target with every memory port in use, at the reset channel setting
// four times its share: host 0 offers 4 * NUM_PORTS / NUM_HOSTS lines a cycle, 2 in both builds
// A host port takes one request a cycle, so host 0 offers that only in 256-byte reads. In 64-byte
// reads it offers all its port takes, with a read always waiting at AR as in 256-byte reads.
class clm_tb_test_fairness_ports extends clm_tb_qos_base;
  bit bursts;

  function new(clm_tb_env env, bit bursts);
    super.new(env);
    this.bursts = bursts;
  endfunction

  task automatic body();
    int n = env.num_hosts;
    int span = 100000;
    longint start[MAX_HOSTS], stop[MAX_HOSTS];
    longint at_start[MAX_PORTS][MAX_HOSTS], at_stop[MAX_PORTS][MAX_HOSTS];
    longint stall_start;
    longint total = 0;
    real share, worst = 0.0;
    string form = bursts ? "256-byte reads" : "64-byte reads";
    env.watchdog = 400000;
    env.start();

    // Only the HOST_DOWN and release checks read the accesses kept per line or those of a
    // finished read, and neither runs here. Nothing is kept, because over 100,000 cycles of the
    // large build the kept requests take several GB.
    sb.claim_depth  = 0;
    sb.unlink_reads = 1;
    foreach (env.dram[p]) env.dram[p].history_depth = 0;
    foreach (env.dram[p]) env.dram[p].configure(40, 40, 100);
    for (int h = 0; h < n; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      for (int lx = 0; lx < 16; lx++) env.map(h, lx, 16 * h + lx, 1);
    end
    count_extents();

    // hosts 1 and up keep 64 single-line reads outstanding
    for (int h = 0; h < n; h++) begin
      clm_tb_ops_load load;
      if (h == 0) begin
        clm_tb_heavy_load heavy = new(env, h, bursts);
        for (int lx = 0; lx < 16; lx++) begin
          for (addr_t page = 0; page < (addr_t'(1) << model.ext_log); page += 4096)
          heavy.pages.push_back(env.addr_of(h, lx, page));
        end
        load = heavy;
        loads.push_back(load);
      end else begin
        load = add_load(h);
      end
      for (int lx = 0; lx < 16; lx++) offsets_on(h, lx, -1, 1, load.pool);
      load.ids = 64;
    end
    start_loads();
    env.cycles(3000);
    snapshot(start);
    port_counts(0, at_start);
    stall_start = env.host[0].ar_stall_cycles;
    env.cycles(span);
    snapshot(stop);
    port_counts(0, at_stop);

    // Delivered bandwidth is the lines of the requests answered through memory whose last
    // response reached the host in the window, each request counting the lines it touches.
    for (int h = 0; h < n; h++) total += stop[h] - start[h];
    share = real'(total) / real'(n);
    for (int h = 0; h < n; h++) begin
      real deviation = (real'(stop[h] - start[h]) - share) / share;
      $display("%s: host %0d delivered %0d lines, %0.4f a cycle, %0.2f%% off its share",
               env.test_name, h, stop[h] - start[h], real'(stop[h] - start[h]) / real'(span),
               100.0 * deviation);
      if (deviation < 0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
    end
    foreach (env.dram[p]) begin
      longint lines = 0;
      real low = 1.0, high = 0.0;
      for (int h = 0; h < n; h++) lines += at_stop[p][h] - at_start[p][h];
      for (int h = 1; h < n; h++) begin
        real got = real'(at_stop[p][h] - at_start[p][h]) / real'(lines);
        if (got < low) low = got;
        if (got > high) high = got;
      end
      $display(
          "%s: port %0d admitted %0d reads, %0.4f a cycle, host 0 took %0.4f, hosts 1 to %0d %0.4f to %0.4f, equal share %0.4f",
          env.test_name, p, lines, real'(lines) / real'(span),
          real'(at_stop[p][0] - at_start[p][0]) / real'(lines), n - 1, low, high, 1.0 / real'(n));
    end
    $display(
        "%s: host 0 in %s saw AR valid with ARREADY low in %0.2f%% of the cycles, %0d lines delivered in %0d cycles, share %0.1f lines, worst deviation %0.2f%%, target 5%%",
        env.test_name, form, 100.0 * real'(env.host[0].ar_stall_cycles - stall_start) / real'(span),
        total, span, share, 100.0 * worst);
    stop_loads();
    check(
        worst <= SHARE_TOLERANCE, $sformatf(
        "with host 0 in %s a host is %0.2f%% from its share, the target is 5%%", form, 100.0 * worst
        ));
  endtask
endclass

// A host that sends its lines to the ports in turn from a random first port. Its outstanding
// lines then stay spread evenly over the ports, so that it keeps work queued at each of them. With
// lines at random ports, a host of 64 outstanding lines runs dry at a port from time to time and
// loses its turns there.
class clm_tb_rotating_load extends clm_tb_ops_load;
  addr_t by_port[MAX_PORTS][$];
  int ports;
  int next_port;

  function new(clm_tb_env env, int h, int ports);
    super.new(env, h);
    this.ports = ports;
    next_port  = rng.below(ports);
  endfunction

  virtual function void issue();
    addr_t addr = by_port[next_port][rng.below(by_port[next_port].size())];
    int id = rng.below(ids);
    next_port = (next_port + 1) % ports;
    if (rng.chance(write_pct)) void'(env.host[h].write(id, addr, 0, 6, BURST_INCR));
    else void'(env.host[h].read(id, addr, 0, 6, BURST_INCR));
  endfunction
endclass

// Shares of the lines admitted at every port in use, against the weights of the hosts that keep
// work queued there. A host whose RREADY takes fewer lines than its weighted rate fills its
// reorder buffer and has no work queued most of the time, so the expected rates come from water
// filling: such a host gets what its RREADY takes, and the others split the rest by weight.
class clm_tb_qos_share_base extends clm_tb_qos_base;
  // a host's rate in lines a cycle above which its own AR and R channels may hold it back
  localparam real HOST_RATE_LIMIT = 0.85;

  // share of its RREADY cycles in which a host held back by RREADY must take a line
  localparam real RREADY_USE = 0.9;

  int ports_used;
  string misses[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // every host with four extents, lines spread over 2^p ports at 256-byte granules
  task automatic setup(int p);
    env.watchdog = 400000;
    env.start();
    ports_used = 1 << p;
    fm.set_channel(p, 8, 0);
    foreach (env.dram[i]) env.dram[i].configure(20, 20, 100);
    for (int h = 0; h < env.num_hosts; h++) begin
      window(h, 0, 'h100 + 'h10 * h, 1);
      for (int lx = 0; lx < 4; lx++) env.map(h, lx, 4 * h + lx, 1);
    end
    count_extents();
  endtask

  // Expected rates of the busy hosts with every port in use carrying a line a cycle. A host is
  // held back when its RREADY share is below the rate its weight gives it among the hosts that
  // are not held back.
  function void water_fill(int weights[$], bit busy[$], int rready[$], ref bit held[$],
                           ref real rate[$]);
    bit settled = 0;
    held.delete();
    rate.delete();
    foreach (weights[h]) begin
      held.push_back(0);
      rate.push_back(0.0);
    end
    while (!settled) begin
      real left = real'(ports_used);
      int  sum = 0;
      foreach (weights[h]) begin
        if (!busy[h]) continue;
        if (held[h]) left -= real'(rready[h]) / 100.0;
        else sum += weights[h];
      end
      settled = 1;
      foreach (weights[h]) begin
        if (!busy[h]) continue;
        if (held[h]) begin
          rate[h] = real'(rready[h]) / 100.0;
        end else begin
          rate[h] = left * real'(weights[h]) / real'(sum);
          if (real'(rready[h]) / 100.0 < rate[h]) begin
            held[h] = 1;
            settled = 0;
          end
        end
      end
    end
  endfunction

  function string held_note(bit held);
    string note = "";
    if (held) note = ", held back by RREADY";
    return note;
  endfunction

  function void miss(string text);
    $display("%s: %s", env.test_name, text);
    misses.push_back(text);
  endfunction

  // Busy hosts keep 64 single-line requests outstanding on 64 IDs at random lines of their four
  // extents, taking the ports in turn. Weights of idle hosts are set too, and must not count.
  task automatic shares(string what, int weights[$], bit busy[$], int write_pct, int rready[$],
                        int span);
    longint reads_start[MAX_PORTS][MAX_HOSTS], reads_stop[MAX_PORTS][MAX_HOSTS];
    longint writes_start[MAX_PORTS][MAX_HOSTS], writes_stop[MAX_PORTS][MAX_HOSTS];
    longint lines[MAX_PORTS][MAX_HOSTS];
    longint ready_start[MAX_HOSTS], beats_start[MAX_HOSTS];
    bit held[$];
    real rate[$];
    int queued_sum = 0;
    water_fill(weights, busy, rready, held, rate);
    foreach (weights[h]) begin
      if (weights[h] != 1) fm.set_qos(h, weights[h], 0, 64);
      if (!busy[h]) continue;
      if (!held[h]) queued_sum += weights[h];
      check(held[h] || rate[h] <= HOST_RATE_LIMIT, $sformatf(
            "%s: host %0d at %0.3f lines a cycle would be limited by its own channels",
            what,
            h,
            rate[h]
            ));
      $display("%s: %s, host %0d at weight %0d with RREADY %0d%%: %0.3f lines a cycle expected%s",
               env.test_name, what, h, weights[h], rready[h], rate[h], held_note(held[h]));
      env.host[h].rready_pct = rready[h];
      begin
        clm_tb_rotating_load load = new(env, h, ports_used);
        load.ids = 64;
        load.write_pct = write_pct;
        for (int p = 0; p < ports_used; p++) begin
          for (int lx = 0; lx < 4; lx++) offsets_on(h, lx, p, 1, load.by_port[p]);
          check(load.by_port[p].size() > 0, $sformatf("host %0d has no line on port %0d", h, p));
          load.pool.push_back(load.by_port[p][0]);
        end
        loads.push_back(load);
      end
    end

    start_loads();
    env.cycles(2000);
    port_counts(0, reads_start);
    port_counts(1, writes_start);
    foreach (weights[h]) begin
      ready_start[h] = env.host[h].rready_cycles;
      beats_start[h] = env.host[h].r_beats;
    end
    env.cycles(span);
    port_counts(0, reads_stop);
    port_counts(1, writes_stop);

    // a host held back by RREADY takes a line in most of its RREADY cycles
    foreach (weights[h]) begin
      longint ready_cycles = env.host[h].rready_cycles - ready_start[h];
      longint beats = env.host[h].r_beats - beats_start[h];
      real used = real'(beats) / real'(ready_cycles);
      if (!busy[h] || rready[h] == 100) continue;
      $display(
          "%s: %s, host %0d with RREADY %0d%% took %0d lines in %0d cycles with RREADY high, %0.4f",
          env.test_name, what, h, rready[h], beats, ready_cycles, used);
      if (held[h] && used < RREADY_USE)
        miss($sformatf(
             "%s, host %0d held back by RREADY %0d%% took %0d lines in %0d cycles with RREADY high (%0.4f), at least %0.2f expected",
             what,
             h,
             rready[h],
             beats,
             ready_cycles,
             used,
             RREADY_USE
             ));
    end
    stop_loads();

    for (int p = 0; p < ports_used; p++) begin
      longint total = 0;
      longint queued_total = 0;
      foreach (weights[h]) begin
        lines[p][h] = reads_stop[p][h] - reads_start[p][h] + writes_stop[p][h] - writes_start[p][h];
        total += lines[p][h];
        if (busy[h] && !held[h]) queued_total += lines[p][h];
      end
      foreach (weights[h]) begin
        real   got = real'(lines[p][h]) / real'(queued_total);
        real   share = real'(weights[h]) / real'(queued_sum);
        real   low = share * (1.0 - SHARE_TOLERANCE);
        real   high = share * (1.0 + SHARE_TOLERANCE);
        string text;
        if (!busy[h]) begin
          if (lines[p][h] != 0)
            miss($sformatf("%s, port %0d, idle host %0d: %0d lines", what, p, h, lines[p][h]));
          continue;
        end
        if (held[h]) begin
          $display("%s: %s, port %0d, host %0d at weight %0d held back by RREADY: %0d of %0d lines",
                   env.test_name, what, p, h, weights[h], lines[p][h], total);
          continue;
        end
        text = $sformatf(
            "%s, port %0d, host %0d at weight %0d: %0d of %0d lines of the hosts with work queued, share %0.4f, expected %0.4f to %0.4f",
            what,
            p,
            h,
            weights[h],
            lines[p][h],
            queued_total,
            got,
            low,
            high
        );
        $display("%s: %s", env.test_name, text);
        if (got < low || got > high) misses.push_back(text);
      end
      $display("%s: %s, port %0d admitted %0.4f lines a cycle", env.test_name, what, p,
               real'(total) / real'(span));
    end
    foreach (weights[h]) begin
      env.host[h].rready_pct = 100;
      if (weights[h] != 1) fm.set_qos(h, 1, 0, 64);
    end
    env.wait_idle();
  endtask

  function void verdict();
    foreach (misses[i]) $display("%s: outside the band: %s", env.test_name, misses[i]);
    check(misses.size() == 0, $sformatf(
          "%0d shares outside their bands, the first: %s",
          misses.size(),
          (misses.size() > 0) ? misses[0] : ""
          ));
  endfunction

  // weights of every host from a repeated pattern
  function void repeat_weights(int pattern[$], ref int weights[$]);
    weights.delete();
    for (int h = 0; h < env.num_hosts; h++) weights.push_back(pattern[h%pattern.size()]);
  endfunction

  function void all_busy(ref bit busy[$]);
    busy.delete();
    for (int h = 0; h < env.num_hosts; h++) busy.push_back(1);
  endfunction

  function void full_rready(ref int rready[$]);
    rready.delete();
    for (int h = 0; h < env.num_hosts; h++) rready.push_back(100);
  endfunction
endclass

// reads at several weight sets with every memory port of the build in use
class clm_tb_test_qos_weight_reads extends clm_tb_qos_share_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int  weights[$];
    bit  busy   [$];
    int  rready [$];
    setup(clm_tb_log2(longint'(env.num_ports)));
    all_busy(busy);
    full_rready(rready);
    // Deficit round-robin gives a host its weight only while it has a round's lines queued at the
    // port. Eight ports leave 8 of a host's 64 lines at each, so weights above 2 are not used.
    if (env.large_build) begin
      repeat_weights('{1, 2}, weights);
      shares("reads at 1:2 repeated", weights, busy, 0, rready, 10000);
      repeat_weights('{1, 1, 2, 2}, weights);
      shares("reads at 1:1:2:2 repeated", weights, busy, 0, rready, 10000);

      // twelve hosts at weight 1, and four idle at weight 8
      repeat_weights('{1}, weights);
      for (int h = 12; h < 16; h++) begin
        weights[h] = 8;
        busy[h] = 0;
      end
      shares("reads of hosts 0 to 11 with hosts 12 to 15 idle at weight 8", weights, busy, 0,
             rready, 10000);
    end else begin
      shares("reads at 1:2:3:4", '{1, 2, 3, 4}, busy, 0, rready, 10000);
      shares("reads at 2:1:1:1", '{2, 1, 1, 1}, busy, 0, rready, 10000);
      busy[3] = 0;
      shares("reads at 2:2:1 with host 3 idle at weight 6", '{2, 2, 1, 6}, busy, 0, rready, 10000);
    end
    verdict();
  endtask
endclass

// writes only, then reads and writes mixed, on two memory ports
class clm_tb_test_qos_weight_writes extends clm_tb_qos_share_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int weights[$];
    bit busy   [$];
    int rready [$];
    setup(1);
    all_busy(busy);
    full_rready(rready);
    if (env.large_build) begin
      weights = '{1, 1, 2, 2, 3, 4, 1, 1, 2, 2, 3, 4, 1, 2, 3, 4};
      shares("writes at 1:1:2:2:3:4:1:1:2:2:3:4:1:2:3:4", weights, busy, 100, rready, 10000);
      shares("half writes at 1:1:2:2:3:4:1:1:2:2:3:4:1:2:3:4", weights, busy, 50, rready, 10000);
    end else begin
      shares("writes at 1:1:2:2", '{1, 1, 2, 2}, busy, 100, rready, 10000);
      shares("writes at 2:1:1:1", '{2, 1, 1, 1}, busy, 100, rready, 10000);
      shares("half writes at 1:2:3:4", '{1, 2, 3, 4}, busy, 50, rready, 10000);
    end
    verdict();
  endtask
endclass

// reads on two memory ports with some hosts holding RREADY low part of the time
class clm_tb_test_qos_weight_rready extends clm_tb_qos_share_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int weights[$];
    bit busy   [$];
    int rready [$];
    setup(1);
    all_busy(busy);
    full_rready(rready);
    if (env.large_build) begin
      // host 5 held back at 10%, hosts 0 and 13 slow but still above their shares
      weights = '{1, 1, 2, 2, 3, 4, 1, 1, 2, 2, 3, 4, 1, 2, 3, 4};
      rready[5] = 10;
      rready[0] = 30;
      rready[13] = 50;
      shares("reads with RREADY of hosts 0, 5 and 13 at 30%, 10% and 50%", weights, busy, 0, rready,
             10000);
    end else begin
      // host 0 held back at 40%, host 1 slow but still above its share
      rready[0] = 40;
      rready[1] = 60;
      shares("reads at 3:1:1:2 with RREADY of hosts 0 and 1 at 40% and 60%", '{3, 1, 1, 2}, busy, 0,
             rready, 10000);
    end
    verdict();
  endtask
endclass

function automatic clm_tb_test clm_tb_create_qos_test(string name, clm_tb_env env);
  case (name)
    "qos_quota": begin
      clm_tb_test_qos_quota t = new(env);
      return t;
    end
    "qos_quota_change": begin
      clm_tb_test_qos_quota_change t = new(env);
      return t;
    end
    "qos_cap_zero": begin
      clm_tb_test_qos_cap_zero t = new(env);
      return t;
    end
    "qos_cap": begin
      clm_tb_test_qos_cap t = new(env);
      return t;
    end
    "qos_weights": begin
      clm_tb_test_qos_weights t = new(env);
      return t;
    end
    "qos_back_to_back": begin
      clm_tb_test_qos_back_to_back t = new(env);
      return t;
    end
    "qos_zero_share": begin
      clm_tb_test_qos_zero_share t = new(env);
      return t;
    end
    "qos_weight_ports": begin
      clm_tb_test_qos_weight_ports t = new(env);
      return t;
    end
    "fairness_ports_64": begin
      clm_tb_test_fairness_ports t = new(env, 0);
      return t;
    end
    "fairness_ports_256": begin
      clm_tb_test_fairness_ports t = new(env, 1);
      return t;
    end
    "qos_weight_reads": begin
      clm_tb_test_qos_weight_reads t = new(env);
      return t;
    end
    "qos_weight_writes": begin
      clm_tb_test_qos_weight_writes t = new(env);
      return t;
    end
    "qos_weight_rready": begin
      clm_tb_test_qos_weight_rready t = new(env);
      return t;
    end
    default: return clm_tb_create_exec_test(name, env);
  endcase
endfunction
