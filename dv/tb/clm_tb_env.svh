// an extent as the traffic generators see it
typedef struct {
  int host;
  int lx;
  int dx;
  bit rw;
} clm_tb_target_t;

class clm_tb_env;
  int num_hosts;
  int num_ports;
  int dev_aw;
  int fmap_entries;
  int own_entries;
  bit large_build;

  virtual clm_tb_apb_if apb;
  clm_tb_model model;
  clm_tb_scoreboard sb;
  clm_tb_fm fm;
  clm_tb_host host[];
  clm_tb_dram dram[];

  string test_name;
  bit [63:0] seed;
  clm_tb_rng rng;
  longint now;
  longint watchdog = 200000;
  longint t_assert = -1;
  longint t_release = -1;
  longint t_init = -1;
  bit in_reset = 1;
  bit drainer_on;
  clm_tb_target_t targets[$];

  // ready rule: i_rst_n at the edge before, and the cycles that broke it
  bit rst_n_before;
  bit ready_report;
  longint ready_faults;
  string ready_first;

  function new(int num_hosts, int num_ports, int dev_aw, int fmap_entries, int own_entries,
               virtual clm_tb_apb_if apb, virtual clm_tb_host_if host_vif[MAX_HOSTS],
               virtual clm_tb_mem_if mem_vif[MAX_PORTS]);
    this.num_hosts = num_hosts;
    this.num_ports = num_ports;
    this.dev_aw = dev_aw;
    this.fmap_entries = fmap_entries;
    this.own_entries = own_entries;
    this.large_build = (num_hosts == 16);
    this.apb = apb;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog));
    ready_report = $test$plusargs("ready_rule_report");
    rng = new(seed);
    model = new(num_hosts, num_ports, dev_aw, fmap_entries, own_entries);
    sb = new(model, num_hosts, num_ports);
    sb.verbose = $test$plusargs("verbose");
    fm = new(this, apb, model, sb);
    host = new[num_hosts];
    dram = new[num_ports];
    for (int h = 0; h < num_hosts; h++) host[h] = new(h, host_vif[h], sb, seed);
    for (int p = 0; p < num_ports; p++) dram[p] = new(p, dev_aw, mem_vif[p], sb, seed);
  endfunction

  // cycle hooks: sampling at the rising edge, driving at the falling edge

  function void on_posedge();
    bit rst_n = apb.rst_n;
    now++;
    sb.now = now;
    check_readies(rst_n);
    foreach (dram[p]) dram[p].sample(now, rst_n);
    foreach (host[h]) host[h].sample(now, rst_n);
  endfunction

  function void on_negedge();
    if (now > watchdog)
      clm_tb_fail($sformatf("watchdog: %s still running after %0d cycles", test_name, now));
    foreach (dram[p]) dram[p].drive(now);
    foreach (host[h]) host[h].drive(now);
  endfunction

  // PREADY, RREADY and BREADY show i_rst_n as the edge before sampled it, so they fall in the
  // cycle after the first edge of a reset and rise in the second cycle after the reset
  function void check_readies(bit rst_n);
    if (now > 1) begin
      ready_rule("PREADY", -1, apb.pready);
      foreach (dram[p]) begin
        ready_rule("RREADY", p, dram[p].vif.rready);
        ready_rule("BREADY", p, dram[p].vif.bready);
      end
    end
    rst_n_before = rst_n;
  endfunction

  // With +ready_rule_report a fault is printed and fails the test at its end, so that the test's
  // own checks show what the fault leads to.
  function void ready_rule(string name, int port, logic value);
    string text;
    string level = "low";
    if (value === rst_n_before) return;
    if (rst_n_before) level = "high";
    if (port >= 0) name = $sformatf("%s of port %0d", name, port);
    text = $sformatf("%s is %b in the cycle after an edge that sampled i_rst_n %s", name, value,
                     level);
    if (!ready_report) sb.fail(text);
    ready_faults++;
    if (ready_faults == 1) ready_first = $sformatf("cycle %0d: %s", now, text);
    if (ready_faults <= 10) $display("ready rule broken at cycle %0d: %s", now, text);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge apb.clk);
  endtask

  // reset and initialization

  task automatic assert_reset();
    fm.lock();
    fm.service_on = 0;
    @(negedge apb.clk);
    apb.rst_n = 0;
    fm.idle_bus();
    in_reset = 1;
    t_assert = now + 1;
    if (now > 2) $display("block reset asserted at cycle %0d", now + 1);
    if (sb.outstanding_total() > 0) sb.tally("reset.mid_traffic");
  endtask

  // keep_lock leaves the bus to a test whose access runs on across the release
  task automatic release_reset(bit keep_lock = 0);
    @(negedge apb.clk);
    apb.rst_n = 1;
    t_release = now + 1;
    $display("block reset released at cycle %0d", t_release);
    in_reset = 0;
    sb.reset(t_release);
    model.reset();
    targets.delete();
    fm.resp_q.delete();
    fm.last_resp_tag = -1;
    foreach (host[h]) begin
      host[h].abandon();
      host[h].t_first_ready   = -1;
      host[h].t_first_arready = -1;
    end
    if (!keep_lock) fm.unlock();
  endtask

  task automatic reset_block(int hold = 8, bit wait_init = 1);
    assert_reset();
    repeat (hold - 1) @(negedge apb.clk);
    release_reset();
    if (wait_init) init();
  endtask

  // waits for INIT_DONE and checks that no host port accepted anything before it
  task automatic init();
    bit [31:0] value;
    longint t_poll;
    t_init = -1;
    while (t_init < 0) begin
      fm.read_ok(REG_STATUS, value);
      t_poll = now;
      if (value[0]) begin
        t_init = now;
        sb.ready_rule = 1;
        sb.exec.init_seen(now);
      end else begin
        foreach (host[h])
        if (host[h].t_first_ready >= 0 && host[h].t_first_ready <= t_poll)
          sb.fail($sformatf(
                  "host %0d ready at cycle %0d before INIT_DONE (still clear at %0d)",
                  h,
                  host[h].t_first_ready,
                  t_poll
                  ));
        if (now - t_release > 20000) sb.fail("INIT_DONE never rose");
      end
    end
    $display("INIT_DONE read %0d cycles after the reset", t_init - t_release);
    if (large_build && t_init - t_release > 2048 + 4)
      sb.fail($sformatf(
              "initialization took %0d cycles, the specification allows 2,048", t_init - t_release
              ));
    fm.read_ok(REG_ID, value);
    if (value != ID_VALUE) sb.fail($sformatf("ID reads 0x%08h", value));
    fm.read_ok(REG_BUILD, value);
    if (value[7:0] != num_hosts || value[15:8] != num_ports || value[23:16] != dev_aw)
      sb.fail($sformatf("BUILD reads 0x%08h", value));
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    fm.service_on = 1;
  endtask

  // reads the log now and then while a test runs, so that it rarely overflows
  task automatic drainer();
    forever begin
      bit got;
      repeat (150) @(posedge apb.clk);
      if (!drainer_on || in_reset || !fm.service_on) continue;
      got = 1;
      for (int i = 0; i < 16 && got && drainer_on; i++) fm.read_log(got);
    end
  endtask

  task automatic start();
    apb.rst_n = 0;
    fm.idle_bus();
    fork
      fm.service();
      drainer();
    join_none
    reset_block(8, 1);
  endtask

  // completion records

  function void completion(int status, int tag, int opcode, int h, int dx, int lx, longint t_shown);
    clm_tb_op op = model.find_op(tag);
    int expected;
    if (op == null)
      sb.fail(
          $sformatf(
          "completion for tag %0d (opcode 0x%0h host %0d) with no operation started", tag, opcode, h
          ));
    if (opcode != ((op.kind == OPK_RELEASE) ? OP_RELEASE_EXTENT : OP_HOST_DOWN) || h != op.host)
      sb.fail($sformatf(
              "completion tag %0d names opcode 0x%0h host %0d, the operation was kind %0d host %0d",
              tag,
              opcode,
              h,
              op.kind,
              op.host
              ));
    if (op.kind == OPK_RELEASE && (dx != op.dx || lx != op.lx))
      sb.fail($sformatf(
              "completion tag %0d names dx 0x%0h lx %0d, the release was dx 0x%0h lx %0d",
              tag,
              dx,
              lx,
              op.dx,
              op.lx
              ));
    if (op.kind == OPK_HOST_DOWN && (dx != 0 || lx != 0))
      sb.fail($sformatf("HOST_DOWN completion with COMP_DATA dx %0d lx %0d", dx, lx));
    expected = ST_OK;
    if (op.kind == OPK_RELEASE && op.owner) begin
      int passes = (op.zero_errors_first > 0) ? 2 : 1;
      if (op.zero_writes != passes * op.lines)
        sb.fail($sformatf(
                "release of dx 0x%0h completed after %0d zero-fill writes, expected %0d (%0d lines, %0d passes)",
                op.dx,
                op.zero_writes,
                passes * op.lines,
                op.lines,
                passes
                ));
      if (op.zero_errors_second > 0) expected = ST_ZERO_FAIL;
    end else if (op.kind == OPK_RELEASE && op.zero_writes != 0) begin
      sb.fail($sformatf("sharer release of dx 0x%0h wrote zeros", op.dx));
    end
    if (status != expected)
      sb.fail($sformatf(
              "completion tag %0d status %s, expected %s",
              tag,
              clm_tb_status_name(
                  status
              ),
              clm_tb_status_name(
                  expected
              )
              ));
    if (op.kind == OPK_HOST_DOWN && op.provisional) sb.host_down_started(op.host, t_shown);
    if (!op.implied_done) model.finish_op(op, status);
    else if (status == ST_ZERO_FAIL) model.own_state[op.dx] = OWN_RELEASING;
    op.t_done = now;
    model.remove_op(op);

    if (op.kind == OPK_RELEASE && op.owner && status == ST_OK) check_zero(op.dx);
    if (op.kind == OPK_RELEASE)
      sb.tally(
          !op.owner ? "release.sharer" : (status == ST_ZERO_FAIL) ? "release.zero_fail" :
               (op.zero_errors_first > 0) ? "release.second_pass" : "release.owner");
    else sb.tally("host_down.complete");
    if (op.kind == OPK_HOST_DOWN) begin
      clm_tb_mem_event left[$];
      sb.host_down_done(op.host, t_shown, left);
      foreach (left[i])
      sb.fail($sformatf(
              "HOST_DOWN of host %0d completed with its read of port %0d line 0x%0h outstanding",
              op.host,
              left[i].port,
              left[i].local_line
              ));
      foreach (dram[p])
      foreach (dram[p].wr[i])
      if (!dram[p].wr[i].stale && dram[p].wr[i].req != null && dram[p].wr[i].req.host == op.host)
        sb.fail($sformatf(
                "HOST_DOWN of host %0d completed with its write of port %0d line 0x%0h outstanding",
                op.host,
                p,
                dram[p].wr[i].local_line
                ));
    end
  endfunction

  // every line of a released extent reads zero at memory
  function void check_zero(int dx);
    addr_t first = addr_t'(dx) << (model.ext_log - 6);
    addr_t count = addr_t'(1) << (model.ext_log - 6);
    for (addr_t d = first; d < first + count; d++) begin
      int p = model.chan_port(d << 6);
      addr_t line = model.chan_local(d << 6) >> 6;
      if (dram[p].contents(line) != '0)
        sb.fail(
            $sformatf(
            "released dx 0x%0h: device line 0x%0h (port %0d line 0x%0h) not zero", dx, d, p, line));
    end
  endfunction

  // configuration helpers

  function addr_t addr_of(int h, int lx, addr_t offset);
    addr_t logical = (addr_t'(lx) << model.ext_log) + offset;
    for (int w = 0; w < WINDOWS; w++) begin
      addr_t a = model.host_addr(h, w, logical);
      if (a != '1) return a;
    end
    sb.fail($sformatf("no window of host %0d covers lx %0d offset 0x%0h", h, lx, offset));
    return 0;
  endfunction

  task automatic map(int h, int lx, int dx, bit rw = 1);
    clm_tb_target_t t;
    fm.add_extent(h, lx, dx, rw);
    t = '{host: h, lx: lx, dx: dx, rw: rw};
    targets.push_back(t);
  endtask

  task automatic share(int h, int lx, int dx, bit rw = 0);
    clm_tb_target_t t;
    fm.share_extent(h, lx, dx, rw);
    t = '{host: h, lx: lx, dx: dx, rw: rw};
    targets.push_back(t);
  endtask

  function void forget(int h, int lx);
    for (int i = targets.size() - 1; i >= 0; i--)
    if (targets[i].host == h && targets[i].lx == lx) targets.delete(i);
  endfunction

  // waiting

  function bit quiet();
    foreach (host[h]) if (host[h].link_up && !host[h].idle()) return 0;
    foreach (dram[p]) if (dram[p].outstanding() > 0) return 0;
    return 1;
  endfunction

  task automatic wait_idle(longint limit = 20000);
    longint t_end = now + limit;
    while (!quiet()) begin
      if (now > t_end) begin
        string text = "traffic did not drain:";
        foreach (host[h])
        if (!host[h].idle())
          text = {
            text,
            $sformatf(
                " host %0d (queued %0d, writes sending %0d, outstanding %0d)",
                h,
                host[h].queued(),
                host[h].w_q.size(),
                sb.outstanding[h]
            )
          };
        foreach (dram[p])
        if (dram[p].outstanding() > 0)
          text = {text, $sformatf(" port %0d (%0d)", p, dram[p].outstanding())};
        sb.fail(text);
      end
      @(posedge apb.clk);
    end
  endtask

  task automatic wait_host(int h, longint limit = 20000);
    longint t_end = now + limit;
    while (!host[h].idle()) begin
      if (now > t_end)
        sb.fail($sformatf(
                "host %0d did not drain (queued %0d, outstanding %0d)",
                h,
                host[h].queued(),
                sb.outstanding[h]
                ));
      @(posedge apb.clk);
    end
  endtask

  task automatic drain_log();
    bit got = 1;
    bit [31:0] lost;
    cycles(4);
    while (got) fm.read_log(got);
    fm.read_ok(REG_LOST, lost);
    sb.log_account(longint'(lost));
  endtask

  task automatic finish();
    wait_idle();
    fm.wait_ops(200000);
    wait_idle();
    drain_log();
    sb.final_check();
    if (ready_faults > 0)
      sb.fail($sformatf(
              "%0d cycles broke the ready rule, the first at %s", ready_faults, ready_first));
    report();
    sb.report_cover();
    $display("PASS %s", test_name);
    $finish;
  endtask

  function void report();
    longint reads = 0, writes = 0;
    foreach (host[h]) begin
      reads += sb.reads_done[h];
      writes += sb.writes_done[h];
    end
    $display(
        "%s: %0d cycles, %0d reads and %0d writes answered, %0d memory reads, %0d memory writes, %0d zero-fill writes, %0d error responses, %0d poisoned lines, %0d log entries",
        test_name, now, reads, writes, sb.mem_reads, sb.mem_writes, sb.zero_writes, sb.errors_seen,
        sb.poison_seen, sb.log_read);
  endfunction
endclass
