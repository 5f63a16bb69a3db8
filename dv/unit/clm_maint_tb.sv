module clm_maint_tb;
  import clm_pkg::*;

  localparam int H = 16;
  localparam int P = 8;
  localparam int DEV_AW = 42;
  parameter int SEED = 11;
  localparam longint WATCHDOG = 64'd4_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  // dut signals
  logic      [EXT_LOG_W-1:0]                   ext_log;
  chan_cfg_t                                   chan;
  logic                                        op_valid;
  mop_t                                        op;
  logic                                        op_ready;
  logic                                        done_valid;
  mop_done_t                                   done;
  logic                                        done_ready;
  logic      [        H-1:0]                   host_pending;
  logic      [MOP_QUEUE-1:0]                   pend_valid;
  logic      [MOP_QUEUE-1:0][   DX_W-1:0]      pend_dx;
  logic      [        H-1:0][        1:0]      host_pend_busy;
  logic      [        P-1:0][      H-1:0][1:0] trk_busy;
  logic      [        H-1:0]                   fence_pending;
  logic      [        P-1:0]                   zero_valid;
  logic      [        P-1:0][LINE_AW-1:0]      zero_line;
  logic      [        P-1:0]                   zero_grant;
  logic      [        P-1:0]                   zero_done;
  logic      [        P-1:0]                   zero_error;
  logic                                        zero_active;
  logic      [   HOST_W-1:0]                   zero_host;
  logic      [        P-1:0]                   grant_enable;
  logic      [        P-1:0]                   grant_hold = '0;

  // the grant answers the offered line in the same cycle, as the port arbiter does
  assign zero_grant = zero_valid & grant_enable & ~grant_hold;

  clm_maint #(
      .NUM_HOSTS(H),
      .NUM_PORTS(P),
      .DEV_AW   (DEV_AW)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ext_log       (ext_log),
      .i_chan          (chan),
      .i_op_valid      (op_valid),
      .i_op            (op),
      .o_op_ready      (op_ready),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .i_done_ready    (done_ready),
      .o_host_pending  (host_pending),
      .o_pend_valid    (pend_valid),
      .o_pend_dx       (pend_dx),
      .i_host_pend_busy(host_pend_busy),
      .i_trk_busy      (trk_busy),
      .o_fence_pending (fence_pending),
      .o_zero_valid    (zero_valid),
      .o_zero_line     (zero_line),
      .i_zero_grant    (zero_grant),
      .i_zero_done     (zero_done),
      .i_zero_error    (zero_error),
      .o_zero_active   (zero_active),
      .o_zero_host     (zero_host)
  );

  // one operation with its test plan
  typedef struct {
    mop_t    op;
    int      host_from;
    int      host_until;
    int      port_from[P];
    int      port_until[P];
    int      error_pass1[P];
    int      error_pass2[P];
    status_e status;
    int      passes;
    longint  accepted;
    longint  evidence;
    longint  busy_until;
    longint  host_busy_until;
    longint  head_since;
  } plan_t;

  plan_t  send_queue       [$];
  plan_t  pending          [$];

  // busy windows per host and epoch, absolute cycles
  longint host_from        [H] [2];
  longint host_until       [H] [2];
  longint port_from        [P] [H] [2];
  longint port_until       [P] [H] [2];

  // zero-fill model of the running owner release
  bit     fill_on;
  int     fill_pass;
  bit     fill_error_seen;
  longint fill_start       [P];
  longint fill_end         [P];
  longint fill_next        [P];
  longint fill_done        [P];
  bit     fill_errored     [P] [$];
  longint done_due         [P] [$];
  bit     done_err         [P] [$];

  // settings
  int     grant_percent;
  int     ready_percent;
  int     done_latency_max;

  longint now;
  int     errors;
  bit     done_seen;
  bit     full_seen;
  longint lines_granted;
  longint last_release_done[H];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%0d: %s", now, msg);
  endtask

  function automatic bit busy_at(input longint rise, input longint fall, input longint cycle);
    return (cycle >= rise) && (cycle < fall);
  endfunction

  function automatic int release_count();
    int count;
    count = 0;
    foreach (pending[i]) if (pending[i].op.kind != MOP_HOST_DOWN) count++;
    return count;
  endfunction

  function automatic bit down_pending_of(input int host);
    foreach (pending[i]) begin
      if (pending[i].op.kind == MOP_HOST_DOWN && int'(pending[i].op.host) == host) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int oldest_release();
    foreach (pending[i]) if (pending[i].op.kind != MOP_HOST_DOWN) return i;
    return -1;
  endfunction

  // expected port-local range, written from the definition
  task automatic extent_range(input int dx, input int p, output longint first, output longint last);
    longint lines;
    int ports;
    lines = longint'(1) << (int'(ext_log) - LINE_OFF_W);
    ports = 1 << int'(chan.ports_log);
    if (p >= ports) begin
      first = 0;
      last  = 0;
    end else begin
      first = (longint'(dx) * lines) / longint'(ports);
      last  = (longint'(dx + 1) * lines) / longint'(ports);
    end
  endtask

  task automatic start_fill_pass();
    for (int p = 0; p < P; p++) begin
      extent_range(int'(pending[oldest_release()].op.dx), p, fill_start[p], fill_end[p]);
      fill_next[p] = fill_start[p];
      fill_done[p] = 0;
    end
    fill_pass++;
  endtask

  // outputs of cycle "now"
  task automatic check_outputs();
    int idx;
    int found;
    plan_t plan;
    int dx_model[$];
    int dx_dut[$];

    // completion
    if (done_valid && !done_seen) begin
      done_seen = 1'b1;
      found = -1;
      foreach (pending[i]) begin
        if (found < 0 && pending[i].op.tag == done.op.tag) found = i;
      end
      if (found < 0) begin
        fail($sformatf("completion of an unknown operation, tag %0d", done.op.tag));
      end else begin
        plan = pending[found];
        if (done.op != plan.op) fail($sformatf("completion fields differ, tag %0d", plan.op.tag));
        if (plan.op.kind != MOP_HOST_DOWN) begin
          if (found != oldest_release()) fail("releases completed out of order");
          if (done.status != plan.status) begin
            fail($sformatf(
                 "release tag %0d status %0d, expected %0d", plan.op.tag, done.status, plan.status
                 ));
          end
          if (plan.op.kind == MOP_RELEASE_SHARER) begin
            plan.evidence = now;
            check_fence(plan);
          end else begin
            if (fill_on == 1'b0 || fill_pass != plan.passes) begin
              fail($sformatf(
                   "release tag %0d ran %0d passes, expected %0d",
                   plan.op.tag,
                   fill_pass,
                   plan.passes
                   ));
            end
            for (int p = 0; p < P; p++) begin
              if (fill_next[p] != fill_end[p] || fill_done[p] != fill_end[p] - fill_start[p]) begin
                fail($sformatf("release tag %0d port %0d range not finished", plan.op.tag, p));
              end
            end
            fill_on = 1'b0;
          end
          last_release_done[plan.op.host] = now;
        end else begin
          if (done.status != ST_OK) fail("host-down status not OK");
          if (now < earliest_pass(plan)) begin
            fail($sformatf("host-down of host %0d completed while the host was busy", plan.op.host
                 ));
          end
          foreach (pending[i]) begin
            if (i < found && pending[i].op.kind != MOP_HOST_DOWN && pending[i].op.host == plan.op.host) begin
              fail("host-down completed ahead of an earlier release of its host");
            end
          end
        end
        pending.delete(found);
      end
    end
    if (done_valid && done_ready) done_seen = 1'b0;

    // operation handshake, a ready for a release whatever is offered
    if (op_ready != (release_count() < MOP_QUEUE)) fail("operation ready wrong");
    if (op_valid && op.kind != MOP_HOST_DOWN && !op_ready) full_seen = 1'b1;

    // pending views
    for (int h = 0; h < H; h++) begin
      bit expected;
      expected = 1'b0;
      foreach (pending[i]) if (int'(pending[i].op.host) == h) expected = 1'b1;
      if (host_pending[h] != expected) fail($sformatf("host %0d pending flag wrong", h));
    end
    foreach (pending[i])
      if (pending[i].op.kind != MOP_HOST_DOWN) dx_model.push_back(int'(pending[i].op.dx));
    for (int i = 0; i < MOP_QUEUE; i++) if (pend_valid[i]) dx_dut.push_back(int'(pend_dx[i]));
    dx_model.sort();
    dx_dut.sort();
    if (dx_model != dx_dut) fail("pending extents differ");

    // fence and zero-fill of the running release
    idx = oldest_release();
    for (int h = 0; h < H; h++) begin
      bit may;
      may = (idx >= 0) && (int'(pending[idx].op.host) == h);
      if (fence_pending[h] && !may)
        fail($sformatf("fence pending for host %0d without its release", h));
    end
    if (idx >= 0 && pending[idx].head_since == 0) pending[idx].head_since = now;
    if (zero_active && fence_pending != '0) fail("fence pending during zero-fill");
    if (idx >= 0) begin
      plan = pending[idx];
      if (now >= plan.accepted + 2 && now >= plan.head_since + 1 && now <= plan.busy_until
          && plan.evidence == 0 && !fence_pending[plan.op.host]) begin
        fail($sformatf("fence of host %0d waits without its pending flag", plan.op.host));
      end
      if ((zero_active || zero_valid != '0) && plan.evidence == 0) begin
        pending[idx].evidence = now;
        check_fence(pending[idx]);
      end
    end
    if (zero_valid != '0 && !zero_active) fail("zero lines offered while not active");
    if (zero_active) begin
      if (idx < 0 || pending[idx].op.kind != MOP_RELEASE_OWNER) begin
        fail("zero-fill without an owner release");
      end else if (zero_host != pending[idx].op.host) begin
        fail("zero-fill names the wrong host");
      end
      if (!fill_on) begin
        fill_on = 1'b1;
        fill_pass = 0;
        fill_error_seen = 1'b0;
        start_fill_pass();
      end
    end

    // zero lines in order over each port's range
    for (int p = 0; p < P; p++) begin
      if (zero_valid[p] && (!fill_on || fill_next[p] >= fill_end[p])) begin
        fail($sformatf("port %0d offers a line outside its range", p));
      end
      if (zero_grant[p] && fill_on && fill_next[p] < fill_end[p]) begin
        if (longint'(zero_line[p]) != fill_next[p]) begin
          fail($sformatf("port %0d zero line %0h, expected %0h", p, zero_line[p], fill_next[p]));
        end
        done_due[p].push_back(now + 2 + longint'($urandom_range(done_latency_max, 0)));
        done_err[p].push_back(error_planned(p, fill_next[p] - fill_start[p]));
        fill_next[p]++;
        lines_granted++;
      end
      if (zero_done[p]) begin
        fill_done[p]++;
        if (zero_error[p]) fill_error_seen = 1'b1;
      end
    end

    // a pass has ended once every port has its completions
    if (fill_on && zero_done != '0) begin
      bit ended;
      ended = 1'b1;
      for (int p = 0; p < P; p++) begin
        if (fill_done[p] != fill_end[p] - fill_start[p]) ended = 1'b0;
      end
      if (ended && fill_error_seen && fill_pass == 1) begin
        fill_error_seen = 1'b0;
        start_fill_pass();
      end
    end
  endtask

  function automatic bit error_planned(input int p, input longint index);
    int idx;
    idx = oldest_release();
    if (idx < 0) return 1'b0;
    if (fill_pass == 1) return longint'(pending[idx].error_pass1[p]) == index;
    return longint'(pending[idx].error_pass2[p]) == index;
  endfunction

  // The busy inputs may be sampled from the cycle after acceptance, and the result shows a
  // cycle after the sample. The engine registers the host ports' busy bits, so it samples them
  // a cycle late.
  function automatic longint earliest_pass(input plan_t plan);
    longint sample;
    sample = plan.accepted + 1;
    if (plan.busy_until + 1 > sample) sample = plan.busy_until + 1;
    if (plan.host_busy_until + 2 > sample) sample = plan.host_busy_until + 2;
    return sample + 1;
  endfunction

  task automatic check_fence(input plan_t plan);
    if (plan.evidence < earliest_pass(plan)) begin
      fail($sformatf(
           "release of host %0d passed its fence at %0d (accepted %0d, busy until %0d)",
           plan.op.host,
           plan.evidence,
           plan.accepted,
           plan.busy_until
           ));
    end
  endtask

  // accept the operation of this cycle and arm its busy windows
  task automatic accept_op();
    plan_t plan;
    int h;
    int e;
    if (!op_valid || (op.kind != MOP_HOST_DOWN && !op_ready)) return;
    plan = send_queue.pop_front();
    plan.accepted = now;
    plan.evidence = 0;
    plan.head_since = 0;
    h = int'(plan.op.host);
    plan.busy_until = now + longint'(plan.host_until);
    plan.host_busy_until = plan.busy_until;
    for (int p = 0; p < P; p++) begin
      if (now + longint'(plan.port_until[p]) > plan.busy_until) begin
        plan.busy_until = now + longint'(plan.port_until[p]);
      end
    end
    for (int k = 0; k < 2; k++) begin
      e = (plan.op.kind == MOP_HOST_DOWN) ? k : int'(plan.op.epoch);
      host_from[h][e] = now + longint'(plan.host_from);
      if (now + longint'(plan.host_until) > host_until[h][e])
        host_until[h][e] = now + longint'(plan.host_until);
      for (int p = 0; p < P; p++) begin
        port_from[p][h][e] = now + longint'(plan.port_from[p]);
        if (now + longint'(plan.port_until[p]) > port_until[p][h][e]) begin
          port_until[p][h][e] = now + longint'(plan.port_until[p]);
        end
      end
    end
    if (plan.op.kind == MOP_HOST_DOWN) begin
      for (int k = 0; k < 2; k++) begin
        if (host_until[h][k] > plan.busy_until) plan.busy_until = host_until[h][k];
        if (host_until[h][k] > plan.host_busy_until) plan.host_busy_until = host_until[h][k];
        for (int p = 0; p < P; p++) begin
          if (port_until[p][h][k] > plan.busy_until) plan.busy_until = port_until[p][h][k];
        end
      end
    end
    plan.busy_until = plan.busy_until - 1;
    plan.host_busy_until = plan.host_busy_until - 1;
    pending.push_back(plan);
  endtask

  task automatic drive();
    longint next;
    bit     offer;
    next = now + 1;
    for (int h = 0; h < H; h++) begin
      for (int e = 0; e < 2; e++) begin
        host_pend_busy[h][e] <= busy_at(host_from[h][e], host_until[h][e], next);
        for (int p = 0; p < P; p++) begin
          trk_busy[p][h][e] <= busy_at(port_from[p][h][e], port_until[p][h][e], next);
        end
      end
    end
    offer = (send_queue.size() != 0) && ($urandom_range(3, 0) != 0);
    // management offers no host-down for a host already going down
    if (offer && (send_queue[0].op.kind == MOP_HOST_DOWN) && down_pending_of(
            int'(send_queue[0].op.host)
        )) begin
      offer = 1'b0;
    end
    if (offer) begin
      op_valid <= 1'b1;
      op <= send_queue[0].op;
    end else begin
      op_valid <= 1'b0;
    end
    done_ready <= ($urandom_range(99, 0) < ready_percent);
    for (int p = 0; p < P; p++) begin
      grant_enable[p] <= ($urandom_range(99, 0) < grant_percent);
      zero_done[p] <= 1'b0;
      zero_error[p] <= 1'b0;
      if (done_due[p].size() != 0 && done_due[p][0] <= next) begin
        void'(done_due[p].pop_front());
        zero_done[p]  <= 1'b1;
        zero_error[p] <= done_err[p].pop_front();
      end
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid <= 1'b0;
      done_ready <= 1'b0;
      grant_enable <= '0;
      zero_done <= '0;
      zero_error <= '0;
      host_pend_busy <= '0;
      trk_busy <= '0;
    end else begin
      check_outputs();
      accept_op();
      drive();
      now++;
      if (now > WATCHDOG) $fatal(1, "clm_maint_tb: watchdog");
    end
  end

  // the zero-fill grant ends in a register: with this cycle's grants held low, the offers and
  // the walkers' next state come out the same
  localparam int WALKER_NEXT_W = 2 * LINE_AW + 2 * (EXT_LINE_W + 1) + 4;

  logic [P-1:0][WALKER_NEXT_W-1:0] walker_next;
  int                              grant_checks = 0;

  for (genvar p = 0; p < P; p++) begin : g_walker_next
    assign walker_next[p] = {
      u_dut.g_walker[p].u_walker.line_nxt,
      u_dut.g_walker[p].u_walker.line_next_nxt,
      u_dut.g_walker[p].u_walker.issue_left_nxt,
      u_dut.g_walker[p].u_walker.done_left_nxt,
      u_dut.g_walker[p].u_walker.valid_nxt,
      u_dut.g_walker[p].u_walker.more_nxt,
      u_dut.g_walker[p].u_walker.finished_nxt,
      u_dut.g_walker[p].u_walker.error_nxt
    };
  end

  always @(negedge i_clk) begin
    logic [P-1:0]                    granted;
    logic [P-1:0]                    valid_seen;
    logic [P-1:0][      LINE_AW-1:0] line_seen;
    logic [P-1:0][WALKER_NEXT_W-1:0] next_seen;
    if (i_rst_n && (zero_grant != '0)) begin
      granted    = zero_grant;
      valid_seen = zero_valid;
      line_seen  = zero_line;
      next_seen  = walker_next;
      grant_hold = '1;
      #1;
      if ((zero_valid !== valid_seen) || (zero_line !== line_seen) || (walker_next !== next_seen)) begin
        fail($sformatf("zero-fill grant %b reaches logic before a register", granted));
      end
      grant_hold = '0;
      #1;
      grant_checks++;
    end
  end

  // test plans
  function automatic plan_t new_plan(input mop_kind_e kind, input int host, input int dx,
                                     input bit old_epoch);
    plan_t plan;
    static int tag = 0;
    plan.op.kind = kind;
    plan.op.host = HOST_W'(host);
    plan.op.lx = LX_W'($urandom_range(2047, 0));
    plan.op.dx = DX_W'(dx);
    plan.op.epoch = old_epoch;
    plan.op.tag = CMD_TAG_W'(tag);
    tag++;
    plan.host_from  = 0;
    plan.host_until = 0;
    for (int p = 0; p < P; p++) begin
      plan.port_from[p]   = 0;
      plan.port_until[p]  = 0;
      plan.error_pass1[p] = -1;
      plan.error_pass2[p] = -1;
    end
    plan.status = ST_OK;
    plan.passes = (kind == MOP_RELEASE_OWNER) ? 1 : 0;
    return plan;
  endfunction

  // lines move from the host count to a tracker count in one cycle, so the busy inputs
  // of one host and epoch fall once and stay low
  function automatic plan_t random_busy(input plan_t plan, input int span);
    plan.host_from  = 1;
    plan.host_until = 1 + int'($urandom_range(span, 0));
    for (int p = 0; p < P; p++) begin
      plan.port_from[p]  = 1;
      plan.port_until[p] = 1 + int'($urandom_range(span, 0));
    end
    return plan;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (send_queue.size() != 0 || pending.size() != 0) begin
      @(negedge i_clk);
      guard++;
      if (guard > 3_000_000) $fatal(1, "clm_maint_tb: operations never completed");
    end
    repeat (5) @(negedge i_clk);
  endtask

  task automatic set_config(input int extent_log, input int ports_log);
    ext_log = EXT_LOG_W'(extent_log);
    chan.ports_log = 2'(ports_log);
    chan.gran_log = 4'($urandom_range(12, 8));
    chan.fold = 1'($urandom_range(1, 0));
  endtask

  task automatic run_owner(input int extent_log, input int ports_log, input int host, input int dx);
    plan_t  plan;
    longint lines_before;
    set_config(extent_log, ports_log);
    plan = random_busy(new_plan(MOP_RELEASE_OWNER, host, dx, 1'($urandom_range(1, 0))), 60);
    lines_before = lines_granted;
    send_queue.push_back(plan);
    wait_idle();
    $display("owner release: extent 2^%0d bytes, %0d ports, dx %0d: %0d zero lines", extent_log,
             1 << ports_log, dx, lines_granted - lines_before);
    if (lines_granted - lines_before != (longint'(1) << (extent_log - LINE_OFF_W))) begin
      fail("zero lines do not cover the extent");
    end
  endtask

  initial begin
    plan_t plan;
    void'($urandom(SEED));
    errors = 0;
    now = 0;
    done_seen = 1'b0;
    full_seen = 1'b0;
    fill_on = 1'b0;
    lines_granted = 0;
    grant_percent = 70;
    ready_percent = 60;
    done_latency_max = 30;
    op_valid = 1'b0;
    op = '0;
    set_config(16, 3);
    for (int h = 0; h < H; h++) begin
      last_release_done[h] = 0;
      for (int e = 0; e < 2; e++) begin
        host_from[h][e]  = 0;
        host_until[h][e] = 0;
        for (int p = 0; p < P; p++) begin
          port_from[p][h][e]  = 0;
          port_until[p][h][e] = 0;
        end
      end
    end
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // fence: busy rises one cycle after the op and holds for a single cycle
    plan = new_plan(MOP_RELEASE_SHARER, 1, 40, 1'b0);
    plan.host_from = 1;
    plan.host_until = 2;
    send_queue.push_back(plan);
    wait_idle();

    // fence: a tracker of one port holds the old epoch longest
    plan = new_plan(MOP_RELEASE_SHARER, 2, 41, 1'b1);
    plan.host_from = 1;
    plan.host_until = 50;
    plan.port_from[3] = 1;
    plan.port_until[3] = 80;
    send_queue.push_back(plan);
    plan = random_busy(new_plan(MOP_RELEASE_SHARER, 9, 42, 1'b0), 100);
    send_queue.push_back(plan);
    wait_idle();

    // zero-fill ranges over extent sizes and channel settings
    run_owner(16, 0, 3, 5);
    run_owner(16, 1, 4, 3);
    run_owner(16, 2, 5, 'h1f3);
    run_owner(16, 3, 6, 7);
    run_owner(17, 3, 7, 1000);
    run_owner(18, 1, 8, 2);
    run_owner(20, 2, 9, 1);
    run_owner(21, 3, 10, 9);
    run_owner(22, 0, 11, 4);

    // an error in the first pass only: one more pass, then OK
    set_config(16, 3);
    plan = random_busy(new_plan(MOP_RELEASE_OWNER, 12, 21, 1'b0), 40);
    plan.error_pass1[2] = 5;
    plan.passes = 2;
    send_queue.push_back(plan);
    wait_idle();

    // errors in both passes: ZERO_FAIL
    set_config(17, 1);
    plan = random_busy(new_plan(MOP_RELEASE_OWNER, 13, 22, 1'b1), 40);
    plan.error_pass1[0] = 0;
    plan.error_pass2[1] = 100;
    plan.passes = 2;
    plan.status = ST_ZERO_FAIL;
    send_queue.push_back(plan);
    wait_idle();

    // host-down waits for its host and for its host's earlier release
    set_config(16, 2);
    plan = random_busy(new_plan(MOP_RELEASE_OWNER, 1, 30, 1'b0), 300);
    send_queue.push_back(plan);
    plan = random_busy(new_plan(MOP_RELEASE_SHARER, 7, 31, 1'b0), 100);
    send_queue.push_back(plan);
    plan = new_plan(MOP_HOST_DOWN, 7, 0, 1'b0);
    plan.host_from = 1;
    plan.host_until = 20;
    send_queue.push_back(plan);
    plan = new_plan(MOP_HOST_DOWN, 4, 0, 1'b0);
    plan.host_from = 1;
    plan.host_until = 100;
    plan.port_from[6] = 1;
    plan.port_until[6] = 150;
    send_queue.push_back(plan);
    plan = new_plan(MOP_HOST_DOWN, 8, 0, 1'b0);
    send_queue.push_back(plan);
    plan = new_plan(MOP_HOST_DOWN, 5, 0, 1'b0);
    plan.host_from = 1;
    plan.host_until = 200;
    plan.port_from[0] = 1;
    plan.port_until[0] = 40;
    send_queue.push_back(plan);
    wait_idle();
    if (last_release_done[7] == 0) fail("release of host 7 never completed");

    // a full queue refuses releases and still takes host-down
    full_seen = 1'b0;
    set_config(16, 3);
    for (int i = 0; i < 5; i++) begin
      plan = new_plan(MOP_RELEASE_OWNER, 2 + i, 50 + i, 1'b1);
      plan.host_from = 1;
      plan.host_until = 400;
      send_queue.push_back(plan);
    end
    plan = new_plan(MOP_HOST_DOWN, 14, 0, 1'b0);
    send_queue.push_back(plan);
    wait_idle();
    if (!full_seen) fail("queue never reported full");

    // random mix
    for (int i = 0; i < 40; i++) begin
      int kind;
      int host;
      kind = int'($urandom_range(2, 0));
      host = int'($urandom_range(H - 1, 0));
      if (kind == 2) begin
        plan = random_busy(new_plan(MOP_HOST_DOWN, host, 0, 1'b0), 80);
      end else begin
        plan = random_busy(
            new_plan(
                mop_kind_e'(kind), host, int'($urandom_range(4000, 0)), 1'($urandom_range(1, 0))
            ),
            80
        );
        if (kind == 1 && $urandom_range(3, 0) == 0) begin
          plan.error_pass1[$urandom_range(P-1, 0)] = int'($urandom_range(15, 0));
          plan.passes = 2;
        end
      end
      send_queue.push_back(plan);
      if ($urandom_range(3, 0) == 0) wait_idle();
    end
    wait_idle();

    // largest extent on eight ports
    grant_percent = 100;
    done_latency_max = 20;
    run_owner(30, 3, 15, 3);

    if (grant_checks < 1000) fail($sformatf("only %0d zero-fill grants checked", grant_checks));
    if (errors != 0) $fatal(1, "clm_maint_tb: %0d errors", errors);
    $display("PASS clm_maint_tb");
    $finish;
  end

endmodule
