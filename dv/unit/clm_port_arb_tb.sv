module clm_port_arb_tb;
  import clm_pkg::*;

  // sized for the large build; the small build's host count can be set with -GH=4
  parameter int H = 16;
  localparam int P = 2;
  localparam int FENCE_HOST = H - 1;
  localparam int LATE_HOST = H / 2 + 1;
  localparam int HALF = H / 2;
  parameter int SEED = 7;
  localparam int RING = 1024;
  localparam int WATCHDOG = 3_000_000;
  localparam int BUCKET_FULL = 32 * 256;
  localparam int TURN_TRIALS = 300;

  // generator modes
  localparam int GEN_OFF = 0;
  localparam int GEN_BACKLOG = 1;
  localparam int GEN_RANDOM = 2;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = !i_clk;

  // dut inputs
  qos_cfg_t   [      H-1:0]                               qos;
  level_cfg_t                                             levels;
  logic       [SHARE_W-1:0]                               zero_share;
  logic       [      H-1:0]                               stop;
  logic       [      H-1:0]                               charge_valid;
  logic       [      H-1:0][  LINES_W-1:0]                charge_lines;
  logic       [      H-1:0][        P-1:0]                head_valid;
  piece_t     [      H-1:0][        P-1:0]                head;
  logic       [      H-1:0][        P-1:0][ QLINES_W-1:0] queued_lines;
  logic       [      P-1:0][TRK_CNT_W-1:0]                trk_free;
  logic       [      P-1:0][        H-1:0][TRK_CNT_W-1:0] trk_occ;
  logic       [      P-1:0]                               zero_valid;
  logic       [      P-1:0][  LINE_AW-1:0]                zero_line;
  logic                                                   zero_active;
  logic       [ HOST_W-1:0]                               zero_host;
  logic       [      H-1:0]                               epoch;
  logic       [      H-1:0]                               fence_pending;

  // dut outputs
  logic       [      H-1:0]                               bucket_neg;
  logic       [      H-1:0][        P-1:0]                adm_valid;
  logic       [      H-1:0][        P-1:0]                adm_last;
  logic       [      P-1:0]                               alloc_valid;
  line_req_t  [      P-1:0]                               alloc;
  logic       [      P-1:0]                               zero_grant;
  logic       [      P-1:0][  LEVEL_W-1:0]                level;

  clm_qos #(
      .NUM_HOSTS(H),
      .NUM_PORTS(P)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qos          (qos),
      .i_levels       (levels),
      .i_zero_share   (zero_share),
      .i_stop         (stop),
      .i_charge_valid (charge_valid),
      .i_charge_lines (charge_lines),
      .o_bucket_neg   (bucket_neg),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .o_adm_valid    (adm_valid),
      .o_adm_last     (adm_last),
      .i_queued_lines (queued_lines),
      .i_trk_free     (trk_free),
      .i_trk_occ      (trk_occ),
      .o_alloc_valid  (alloc_valid),
      .o_alloc        (alloc),
      .i_zero_valid   (zero_valid),
      .i_zero_line    (zero_line),
      .o_zero_grant   (zero_grant),
      .i_zero_active  (zero_active),
      .i_zero_host    (zero_host),
      .i_epoch        (epoch),
      .i_fence_pending(fence_pending),
      .o_level        (level)
  );

  // scenario settings, written by the sequencer at a falling edge
  int                 gen_mode       [H] [   P];
  int                 gen_min_lines  [H] [   P];
  int                 gen_max_lines  [H] [   P];
  int                 gen_rate       [H] [   P];
  int                 gen_epoch      [H] [   P];
  int                 gen_old_left   [H] [   P];
  int                 latency_min;
  int                 latency_max;
  int                 maint_mode     [P];
  int                 charge_percent [H];
  logic   [CAP_W-1:0] cap            [H];
  int                 stop_host;
  int                 stop_percent;
  bit                 check_boost;
  int                 weights        [H];
  longint             head_loaded    [H] [   P];
  bit                 hold_seen      [P];
  bit                 hold_set       [P] [   H];
  longint             longest_wait   [H] [   P];
  bit                 record_starts;
  int                 start_order    [P] [   $];

  // host queue model
  piece_t             queue_model    [H] [   P] [   $];
  piece_t             head_model     [H] [   P];
  bit                 head_on        [H] [   P];
  int                 admitted       [H] [   P];
  int                 next_tag       [H] [   P];
  longint             next_line      [H] [   P];

  // tracker model
  int                 free_model     [P];
  int                 occ_model      [P] [   H];
  int                 release_free   [P] [RING];
  int                 release_occ    [P] [   H] [RING];

  // maintenance model
  longint             maint_next     [P];

  // level model
  int                 level_sum_d1   [P];
  int                 level_sum_d2   [P];
  int                 level_sum_d3   [P];

  // bucket model
  int                 bucket_model   [H];
  logic   [CAP_W-1:0] cap_d1         [H];

  // measurements
  longint             lines_host     [P] [   H];
  longint             lines_maint    [P];
  longint             busy_cycles    [P];
  longint             old_lines_left;
  longint             old_done_cycle;
  longint             charged_lines  [H];
  longint             cycle;
  longint             window_cycles;
  int                 errors;
  int                 stop_timer;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%0d: %s", cycle, msg);
  endtask

  function automatic int expected_level(input int sum);
    int lv;
    lv = 0;
    if (sum >= int'(levels.level1)) lv++;
    if (sum >= int'(levels.level2)) lv++;
    if (sum >= int'(levels.level3)) lv++;
    return lv;
  endfunction

  function automatic int queued_of(input int h, input int p);
    int total;
    total = 0;
    foreach (queue_model[h][p][i]) total += int'(queue_model[h][p][i].lines);
    if (head_on[h][p]) total += int'(head_model[h][p].lines) - admitted[h][p];
    return (total > 511) ? 511 : total;
  endfunction

  function automatic piece_t make_piece(input int h, input int p);
    piece_t piece;
    int span;
    span = gen_max_lines[h][p] - gen_min_lines[h][p] + 1;
    piece.lines = LINES_W'(gen_min_lines[h][p] + int'($urandom_range(span - 1, 0)));
    piece.write = 1'($urandom_range(1, 0));
    piece.tag = TAG_W'(next_tag[h][p]);
    piece.slot = SLOT_W'($urandom_range(63, 0));
    piece.line_addr = LINE_AW'(next_line[h][p]);
    if (gen_old_left[h][p] > 0) begin
      piece.epoch = !epoch[h];
      gen_old_left[h][p]--;
      old_lines_left += longint'(piece.lines);
    end else begin
      piece.epoch = 1'(gen_epoch[h][p]);
    end
    next_tag[h][p]++;
    next_line[h][p] += 8;
    return piece;
  endfunction

  // a live head that fits the quota; used by the bubble and boost checks
  function automatic bit head_ready(input int h, input int p);
    return head_on[h][p] && !stop[h]
        && (occ_model[p][h] + int'(head_model[h][p].lines) <= int'(qos[h].quota));
  endfunction

  function automatic bit head_boosted(input int h, input int p);
    return head_ready(h, p) && fence_pending[h] && (head_model[h][p].epoch != epoch[h]);
  endfunction

  task automatic reset_models();
    for (int p = 0; p < P; p++) begin
      free_model[p]   = TRK_ENTRIES;
      maint_next[p]   = 64'h10_0000 * (p + 1);
      hold_seen[p]    = 1'b0;
      level_sum_d1[p] = 0;
      level_sum_d2[p] = 0;
      level_sum_d3[p] = 0;
      for (int r = 0; r < RING; r++) release_free[p][r] = 0;
      for (int h = 0; h < H; h++) begin
        occ_model[p][h] = 0;
        for (int r = 0; r < RING; r++) release_occ[p][h][r] = 0;
        queue_model[h][p].delete();
        head_on[h][p]   = 1'b0;
        admitted[h][p]  = 0;
        next_tag[h][p]  = 0;
        next_line[h][p] = 64'h1000 * (h + 1) + 64'h40_0000 * p;
      end
    end
    for (int h = 0; h < H; h++) begin
      bucket_model[h] = BUCKET_FULL;
      cap_d1[h] = '0;
    end
    stop_timer = 0;
  endtask

  // per-line checks of one port
  task automatic check_port(input int p);
    int h;
    int lines_granted;
    bit boundary;
    bit any_fit;
    bit any_blocked;
    bit boost_fit;

    boundary = 1'b1;
    for (int k = 0; k < H; k++) begin
      if (admitted[k][p] != 0) boundary = 1'b0;
    end

    // level two cycles after its inputs
    if (int'(level[p]) != expected_level(level_sum_d3[p])) begin
      fail($sformatf(
           "port %0d level %0d, expected %0d", p, level[p], expected_level(level_sum_d3[p])));
    end

    if (zero_grant[p] && !(alloc_valid[p] && alloc[p].maint)) begin
      fail($sformatf("port %0d zero grant without a maintenance line", p));
    end

    if (!alloc_valid[p]) begin
      for (int k = 0; k < H; k++) begin
        if (adm_valid[k][p]) fail($sformatf("port %0d admit pulse without a line", p));
        if (admitted[k][p] != 0) fail($sformatf("port %0d host %0d piece interrupted", p, k));
      end

      // no idle cycle while a head fits and no head is held back
      any_fit = 1'b0;
      any_blocked = 1'b0;
      for (int k = 0; k < H; k++) begin
        if (head_ready(k, p)) begin
          if (int'(head_model[k][p].lines) <= free_model[p]) any_fit = 1'b1;
          else any_blocked = 1'b1;
        end
      end
      if (boundary && any_fit && !any_blocked) begin
        fail($sformatf("port %0d idle while a head fits", p));
      end

      // an idle cycle beside a fitting head is a hold for one of the blocked heads
      if (boundary && any_fit && !check_boost && stop_host < 0) begin
        hold_seen[p] = 1'b1;
        for (int k = 0; k < H; k++) begin
          hold_set[p][k] = head_ready(k, p) && int'(head_model[k][p].lines) > free_model[p];
        end
      end
      return;
    end

    busy_cycles[p]++;
    if (free_model[p] <= 0) fail($sformatf("port %0d allocation without a free tracker", p));
    if (alloc[p].level != level[p])
      fail($sformatf("port %0d line level differs from port level", p));

    if (alloc[p].maint) begin
      if (!zero_grant[p]) fail($sformatf("port %0d maintenance line without a grant", p));
      if (!zero_valid[p]) fail($sformatf("port %0d maintenance line not offered", p));
      if (!alloc[p].write) fail($sformatf("port %0d maintenance line not a write", p));
      if (alloc[p].line_addr != zero_line[p]) fail($sformatf("port %0d wrong zero line", p));
      if (!boundary) fail($sformatf("port %0d maintenance inside a piece", p));
      for (int k = 0; k < H; k++) begin
        if (adm_valid[k][p]) fail($sformatf("port %0d host admit with a maintenance line", p));
      end
      lines_maint[p]++;
      maint_next[p]++;
      free_model[p]--;
      release_free[p][(cycle+longint'(latency_min))%RING]++;
      return;
    end

    if (zero_grant[p]) fail($sformatf("port %0d zero grant with a host line", p));
    h = int'(alloc[p].host);
    for (int k = 0; k < H; k++) begin
      if (adm_valid[k][p] != (k == h))
        fail($sformatf("port %0d admit pulse of host %0d wrong", p, k));
    end
    if (!head_on[h][p]) begin
      fail($sformatf("port %0d line for host %0d without a head", p, h));
      return;
    end
    if (!boundary && admitted[h][p] == 0) fail($sformatf("port %0d pieces interleaved", p));

    // piece start rules
    if (admitted[h][p] == 0 && hold_seen[p]) begin
      if (!hold_set[p][h]) fail($sformatf("port %0d host %0d passed a held head", p, h));
      hold_seen[p] = 1'b0;
    end
    if (admitted[h][p] == 0) begin
      if (record_starts) start_order[p].push_back(h);
      if (cycle - head_loaded[h][p] > longest_wait[h][p])
        longest_wait[h][p] = cycle - head_loaded[h][p];
      if (stop[h]) fail($sformatf("port %0d piece of stopped host %0d started", p, h));
      if (occ_model[p][h] + int'(head_model[h][p].lines) > int'(qos[h].quota)) begin
        fail($sformatf("port %0d host %0d over quota", p, h));
      end
      if (int'(head_model[h][p].lines) > free_model[p]) begin
        fail($sformatf("port %0d host %0d piece without trackers for all lines", p, h));
      end
      if (check_boost && !head_boosted(h, p)) begin
        boost_fit = 1'b0;
        for (int k = 0; k < H; k++) begin
          if (head_boosted(k, p) && int'(head_model[k][p].lines) <= free_model[p]) boost_fit = 1'b1;
        end
        if (boost_fit) fail($sformatf("port %0d host %0d went ahead of an old-epoch head", p, h));
      end
    end

    // line fields
    if (alloc[p].write != head_model[h][p].write || alloc[p].epoch != head_model[h][p].epoch
        || alloc[p].tag != head_model[h][p].tag) begin
      fail($sformatf("port %0d host %0d piece fields wrong", p, h));
    end
    if (alloc[p].line_addr != head_model[h][p].line_addr + LINE_AW'(admitted[h][p])) begin
      fail($sformatf("port %0d host %0d line address wrong", p, h));
    end
    if (alloc[p].slot != head_model[h][p].slot + SLOT_W'(admitted[h][p])) begin
      fail($sformatf("port %0d host %0d slot wrong", p, h));
    end
    lines_granted = admitted[h][p] + 1;
    if (adm_last[h][p] != (lines_granted == int'(head_model[h][p].lines))) begin
      fail($sformatf("port %0d host %0d last flag wrong", p, h));
    end

    lines_host[p][h]++;
    if (fence_pending[h] && head_model[h][p].epoch != epoch[h]) begin
      old_lines_left--;
      if (old_lines_left == 0) old_done_cycle = cycle;
    end
    free_model[p]--;
    occ_model[p][h]++;
    begin
      int lat;
      lat = latency_min + int'($urandom_range(latency_max - latency_min, 0));
      release_free[p][(cycle+longint'(lat))%RING]++;
      release_occ[p][h][(cycle+longint'(lat))%RING]++;
    end
    if (lines_granted == int'(head_model[h][p].lines)) begin
      admitted[h][p] = 0;
      head_on[h][p]  = 1'b0;
    end else begin
      admitted[h][p] = lines_granted;
    end
  endtask

  // host queues: drops on stop, generation, head reload
  task automatic step_hosts();
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < P; p++) begin
        if (stop[h]) begin
          queue_model[h][p].delete();
          if (admitted[h][p] == 0) head_on[h][p] = 1'b0;
        end else begin
          case (gen_mode[h][p])
            GEN_BACKLOG: begin
              while (queue_model[h][p].size() < 4) queue_model[h][p].push_back(make_piece(h, p));
            end
            GEN_RANDOM: begin
              if ($urandom_range(9999, 0) < gen_rate[h][p] && queue_model[h][p].size() < 64) begin
                queue_model[h][p].push_back(make_piece(h, p));
              end
            end
            default: ;
          endcase
        end
        if (!head_on[h][p] && queue_model[h][p].size() != 0) begin
          head_model[h][p] = queue_model[h][p].pop_front();
          head_on[h][p] = 1'b1;
          head_loaded[h][p] = cycle;
        end
      end
    end
  endtask

  task automatic step_trackers();
    int slot;
    slot = int'(cycle % RING);
    for (int p = 0; p < P; p++) begin
      free_model[p] += release_free[p][slot];
      release_free[p][slot] = 0;
      for (int h = 0; h < H; h++) begin
        occ_model[p][h] -= release_occ[p][h][slot];
        release_occ[p][h][slot] = 0;
      end
    end
  endtask

  // bucket: refill by the cap (capped at 32 lines), then charge
  task automatic step_buckets();
    for (int h = 0; h < H; h++) begin
      if ((bucket_model[h] < 0) != bucket_neg[h]) begin
        fail($sformatf("host %0d bucket sign %0d, model %0d", h, bucket_neg[h], bucket_model[h]));
      end
      if (cap_d1[h] == '0) begin
        bucket_model[h] = BUCKET_FULL;
      end else begin
        bucket_model[h] += int'(cap_d1[h]);
        if (bucket_model[h] > BUCKET_FULL) bucket_model[h] = BUCKET_FULL;
        if (charge_valid[h]) bucket_model[h] -= 256 * int'(charge_lines[h]);
      end
      if (charge_valid[h]) charged_lines[h] += longint'(charge_lines[h]);
      cap_d1[h] = qos[h].cap;
    end
  endtask

  task automatic drive();
    int sum;
    for (int p = 0; p < P; p++) begin
      sum = TRK_ENTRIES - free_model[p];
      trk_free[p] <= TRK_CNT_W'(free_model[p]);
      for (int h = 0; h < H; h++) begin
        trk_occ[p][h] <= TRK_CNT_W'(occ_model[p][h]);
        head_valid[h][p] <= head_on[h][p];
        head[h][p] <= head_model[h][p];
        queued_lines[h][p] <= QLINES_W'(queued_of(h, p));
        sum += queued_of(h, p);
      end
      level_sum_d3[p] = level_sum_d2[p];
      level_sum_d2[p] = level_sum_d1[p];
      level_sum_d1[p] = sum;
      case (maint_mode[p])
        1: zero_valid[p] <= 1'b1;
        2: zero_valid[p] <= 1'($urandom_range(3, 0) == 0);
        default: zero_valid[p] <= 1'b0;
      endcase
      zero_line[p] <= LINE_AW'(maint_next[p]);
    end
    for (int h = 0; h < H; h++) begin
      if (!bucket_neg[h] && $urandom_range(99, 0) < charge_percent[h]) begin
        charge_valid[h] <= 1'b1;
        charge_lines[h] <= LINES_W'($urandom_range(5, 1));
      end else begin
        charge_valid[h] <= 1'b0;
        charge_lines[h] <= '0;
      end
      qos[h].cap <= cap[h];
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_models();
      drive();
    end else begin
      cycle++;
      window_cycles++;
      for (int p = 0; p < P; p++) check_port(p);
      step_buckets();
      step_trackers();

      // stop pulses of one host
      if (stop_host >= 0) begin
        if (stop_timer > 0) begin
          stop_timer--;
          if (stop_timer == 0) stop[stop_host] <= 1'b0;
        end else if ($urandom_range(999, 0) < stop_percent) begin
          stop[stop_host] <= 1'b1;
          stop_timer = 20 + int'($urandom_range(60, 0));
        end
      end

      step_hosts();
      drive();
    end
    if (cycle > WATCHDOG) $fatal(1, "clm_port_arb_tb: watchdog");
  end

  // sequencer helpers
  // settings are applied while the block is held in reset
  task automatic default_settings();
    @(negedge i_clk);
    i_rst_n = 1'b0;
    for (int h = 0; h < H; h++) begin
      qos[h].weight = WEIGHT_W'(1);
      weights[h] = 1;
      qos[h].quota = QUOTA_W'(64);
      cap[h] = '0;
      charge_percent[h] = 0;
      for (int p = 0; p < P; p++) begin
        gen_mode[h][p] = GEN_BACKLOG;
        gen_min_lines[h][p] = 1;
        gen_max_lines[h][p] = 1;
        gen_rate[h][p] = 0;
        gen_epoch[h][p] = 0;
        gen_old_left[h][p] = 0;
      end
    end
    levels.level1 = THRESH_W'(32);
    levels.level2 = THRESH_W'(64);
    levels.level3 = THRESH_W'(96);
    zero_share = SHARE_W'(32);
    zero_active = 1'b0;
    zero_host = '0;
    epoch = '0;
    fence_pending = '0;
    stop = '0;
    stop_host = -1;
    stop_percent = 0;
    check_boost = 1'b0;
    record_starts = 1'b0;
    latency_min = 20;
    latency_max = 20;
    for (int p = 0; p < P; p++) maint_mode[p] = 0;
  endtask

  task automatic start_scenario();
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
  endtask

  task automatic clear_counts();
    for (int p = 0; p < P; p++) begin
      lines_maint[p] = 0;
      busy_cycles[p] = 0;
      for (int h = 0; h < H; h++) begin
        lines_host[p][h]   = 0;
        longest_wait[h][p] = 0;
      end
    end
    for (int h = 0; h < H; h++) charged_lines[h] = 0;
    window_cycles = 0;
  endtask

  task automatic run_window(input int warmup, input int length);
    repeat (warmup) @(negedge i_clk);
    clear_counts();
    repeat (length) @(negedge i_clk);
  endtask

  // share of each host at one port against weight over the hosts listed
  task automatic check_shares(input string name, input int p, input bit [H-1:0] hosts,
                              input int host_weights[H], input real tolerance);
    longint total;
    int weight_sum;
    real expected;
    real measured;
    real worst;
    total = 0;
    weight_sum = 0;
    worst = 0.0;
    for (int h = 0; h < H; h++) begin
      if (hosts[h]) begin
        total += lines_host[p][h];
        weight_sum += host_weights[h];
      end
    end
    for (int h = 0; h < H; h++) begin
      if (hosts[h]) begin
        expected = real'(host_weights[h]) / real'(weight_sum);
        measured = real'(lines_host[p][h]) / real'(total);
        if ((measured - expected) / expected > worst) worst = (measured - expected) / expected;
        if ((expected - measured) / expected > worst) worst = (expected - measured) / expected;
        if (measured < expected * (1.0 - tolerance) || measured > expected * (1.0 + tolerance)) begin
          fail($sformatf(
               "%s port %0d host %0d share %f, expected %f", name, p, h, measured, expected));
        end
      end
    end
    $display("%s port %0d: %0d lines over %0d cycles, worst share deviation %.2f%%", name, p,
             total, window_cycles, 100.0 * worst);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    window_cycles = 0;
    old_lines_left = 0;
    old_done_cycle = 0;
    // weighted shares, single lines
    default_settings();
    for (int h = 0; h < H; h++) begin
      weights[h] = 1 + (h % 4);
      qos[h].weight = WEIGHT_W'(weights[h]);
    end
    start_scenario();
    run_window(2000, 100_000);
    check_shares("weights 1..4, 1-line", 0, '1, weights, 0.02);
    check_shares("weights 1..4, 1-line", 1, '1, weights, 0.02);
    for (int p = 0; p < P; p++) begin
      if (busy_cycles[p] != window_cycles) fail($sformatf("port %0d idle cycles in backlog", p));
    end

    // one- and four-line pieces at equal weight
    default_settings();
    start_scenario();
    for (int h = 0; h < H; h++) begin
      weights[h] = 1;
      for (int p = 0; p < P; p++) begin
        gen_min_lines[h][p] = (h < HALF) ? 4 : 1;
        gen_max_lines[h][p] = (h < HALF) ? 4 : 1;
      end
    end
    run_window(2000, 100_000);
    check_shares("1- and 4-line pieces", 0, '1, weights, 0.02);
    check_shares("1- and 4-line pieces", 1, '1, weights, 0.02);

    // five-line pieces against single lines, carry-over of negative balances
    default_settings();
    start_scenario();
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < P; p++) begin
        gen_min_lines[h][p] = (h % 2 == 0) ? 5 : 1;
        gen_max_lines[h][p] = (h % 2 == 0) ? 5 : 1;
      end
    end
    run_window(2000, 100_000);
    check_shares("5-line carry-over", 0, '1, weights, 0.02);
    check_shares("5-line carry-over", 1, '1, weights, 0.02);

    // random weights and piece sizes
    default_settings();
    start_scenario();
    for (int h = 0; h < H; h++) begin
      weights[h] = 1 + int'($urandom_range(7, 0));
      qos[h].weight = WEIGHT_W'(weights[h]);
      for (int p = 0; p < P; p++) begin
        gen_min_lines[h][p] = 1;
        gen_max_lines[h][p] = 5;
      end
    end
    run_window(2000, 100_000);
    check_shares("random weights and sizes", 0, '1, weights, 0.02);
    check_shares("random weights and sizes", 1, '1, weights, 0.02);

    // a four-line head against single lines with scarce trackers; the last quarter of the
    // hosts come and go, so some of them join a round while the four-line head is held
    default_settings();
    start_scenario();
    latency_min = 300;
    latency_max = 300;
    for (int h = 0; h < H; h++) begin
      weights[h] = 1;
      for (int p = 0; p < P; p++) begin
        gen_min_lines[h][p] = (h == 0) ? 4 : 1;
        gen_max_lines[h][p] = (h == 0) ? 4 : 1;
        if (h >= H - H / 4) begin
          gen_mode[h][p] = GEN_RANDOM;
          gen_rate[h][p] = 100;
        end
      end
    end
    run_window(3000, 100_000);
    check_shares("4-line head held back for", 0, ~(~H'(0) << (H - H / 4)), weights, 0.05);
    check_shares("4-line head held back for", 1, ~(~H'(0) << (H - H / 4)), weights, 0.05);

    // quotas of five and eight; others keep the port busy
    default_settings();
    start_scenario();
    latency_min  = 300;
    latency_max  = 300;
    qos[1].quota = QUOTA_W'(5);
    qos[2].quota = QUOTA_W'(8);
    for (int p = 0; p < P; p++) begin
      gen_min_lines[1][p] = 1;
      gen_max_lines[1][p] = 5;
      gen_min_lines[2][p] = 4;
      gen_max_lines[2][p] = 4;
    end
    run_window(3000, 60_000);
    for (int p = 0; p < P; p++) begin
      real expected_rate;
      real rate;
      expected_rate = real'(TRK_ENTRIES) / real'(latency_min + 1);
      rate = real'(busy_cycles[p]) / real'(window_cycles);
      $display("quotas 5 and 8: port %0d carries %.3f lines a cycle (tracker bound %.3f)", p, rate,
               expected_rate);
      if (rate < 0.95 * expected_rate) fail($sformatf("quota: port %0d below tracker bound", p));
      for (int h = 1; h <= 2; h++) begin
        longint bound;
        bound = longint'(qos[h].quota) * (window_cycles / longint'(latency_min) + 1);
        if (lines_host[p][h] > bound)
          fail($sformatf("quota: host %0d above its bound at port %0d", h, p));
        if (lines_host[p][h] == 0) fail($sformatf("quota: host %0d starved at port %0d", h, p));
      end
    end

    // maintenance share bucket
    default_settings();
    start_scenario();
    maint_mode[0] = 1;
    run_window(2000, 100_000);
    begin
      real share;
      share = real'(lines_maint[0]) / real'(window_cycles);
      $display("zero share 32: maintenance takes %.4f of port 0 (expected 0.1250)", share);
      if (share < 0.1225 || share > 0.1275) fail("maintenance share off its bucket rate");
      if (lines_maint[1] != 0) fail("maintenance granted at a port without zero lines");
    end
    check_shares("hosts beside maintenance", 0, '1, weights, 0.02);

    // a share that does not divide 256
    default_settings();
    zero_share = SHARE_W'(51);
    start_scenario();
    maint_mode[0] = 1;
    run_window(2000, 30_000);
    begin
      real share;
      share = real'(lines_maint[0]) / real'(window_cycles);
      $display("zero share 51: maintenance takes %.4f of port 0 (expected %.4f)", share,
               51.0 / 256.0);
      if (share < 0.98 * 51.0 / 256.0 || share > 1.02 * 51.0 / 256.0)
        fail("maintenance share 51 off its bucket rate");
    end

    // maintenance also takes the releasing host's turns
    default_settings();
    start_scenario();
    maint_mode[0] = 1;
    zero_active = 1'b1;
    zero_host = HOST_W'(3);
    run_window(2000, 100_000);
    begin
      real share;
      real expected;
      expected = 0.125 + 0.875 / real'(H);
      share = real'(lines_maint[0]) / real'(window_cycles);
      $display("zero share 32 and host 3 turns: maintenance takes %.4f of port 0 (expected %.4f)",
               share, expected);
      if (share < expected * 0.98 || share > expected * 1.02) fail("maintenance turn share off");
      if (lines_host[0][3] != 0) fail("releasing host went ahead of maintenance");
    end
    check_shares("hosts beside maintenance turns", 0, ~(H'(1) << 3), weights, 0.02);
    check_shares("port without zero lines", 1, '1, weights, 0.02);

    // fence boost: old-epoch heads of one host rank behind maintenance only
    default_settings();
    maint_mode[0] = 2;
    check_boost = 1'b1;
    epoch[FENCE_HOST] = 1'b1;
    fence_pending[FENCE_HOST] = 1'b1;
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < P; p++) begin
        gen_max_lines[h][p] = 4;
        gen_epoch[h][p] = int'(epoch[h]);
      end
    end
    for (int p = 0; p < P; p++) gen_old_left[FENCE_HOST][p] = 40;
    old_lines_left = 0;
    old_done_cycle = 0;
    start_scenario();
    begin
      longint start_cycle;
      start_cycle = cycle;
      repeat (2000) @(negedge i_clk);
      $display("fence boost: 80 old-epoch pieces of host %0d done %0d cycles after the fence began",
               FENCE_HOST, old_done_cycle - start_cycle);
      if (gen_old_left[FENCE_HOST][0] != 0 || gen_old_left[FENCE_HOST][1] != 0 || old_lines_left != 0) begin
        fail("fence boost: old-epoch lines left behind");
      end
      if (old_done_cycle - start_cycle > 2 * 40 * 4 + 100) fail("fence boost: drain too slow");
    end

    // one host offers four times its share and the others a quarter above theirs, so that
    // every queue stays busy; 64-byte pieces at port 0 and 256-byte pieces at port 1
    default_settings();
    start_scenario();
    latency_min = 40;
    latency_max = 40;
    for (int h = 0; h < H; h++) begin
      gen_mode[h][0] = GEN_RANDOM;
      gen_mode[h][1] = GEN_RANDOM;
      gen_rate[h][0] = (h == 0) ? 40000 / H : 12500 / H;
      gen_rate[h][1] = (h == 0) ? 10000 / H : 3125 / H;
      gen_min_lines[h][1] = 4;
      gen_max_lines[h][1] = 4;
    end
    run_window(2000, 100_000);
    for (int p = 0; p < P; p++) begin
      real worst;
      real share;
      worst = 0.0;
      for (int h = 0; h < H; h++) begin
        share = real'(lines_host[p][h]) * real'(H) / real'(window_cycles);
        if (share - 1.0 > worst) worst = share - 1.0;
        if (1.0 - share > worst) worst = 1.0 - share;
        if (share < 0.95 || share > 1.05) begin
          fail($sformatf("4x offer: port %0d host %0d gets %.3f of its share", p, h, share));
        end
      end
      $display(
          "4x offer, %0d-line pieces: port %0d, host 0 gets %.4f of its share, worst host %.2f%% off",
          (p == 0) ? 1 : 4, p, real'(lines_host[p][0]) * real'(H) / real'(window_cycles),
          100.0 * worst);
    end

    // a host that finds work in the middle of a round joins it at once
    default_settings();
    start_scenario();
    gen_mode[LATE_HOST][0] = GEN_RANDOM;
    gen_rate[LATE_HOST][0] = 50;
    run_window(2000, 100_000);
    $display("late join: host %0d waited at most %0d cycles for a grant at port 0 (%0d lines)",
             LATE_HOST, longest_wait[LATE_HOST][0], lines_host[0][LATE_HOST]);
    if (longest_wait[LATE_HOST][0] > H)
      fail("late join: a new head waited past one pass of the pointer");
    if (lines_host[0][LATE_HOST] == 0) fail("late join: no traffic from the late host");

    // random 64-byte reads with stops of one host and a random maintenance stream
    default_settings();
    start_scenario();
    latency_min = 30;
    latency_max = 50;
    maint_mode[1] = 2;
    zero_share = SHARE_W'(16);
    stop_host = 2;
    stop_percent = 5;
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < P; p++) begin
        gen_mode[h][p] = GEN_RANDOM;
        gen_rate[h][p] = 800;
        if (h == 2) begin
          gen_min_lines[h][p] = 2;
          gen_max_lines[h][p] = 5;
          gen_rate[h][p] = 3000;
        end
      end
    end
    levels.level1 = THRESH_W'(40);
    levels.level2 = THRESH_W'(60);
    levels.level3 = THRESH_W'(90);
    run_window(2000, 100_000);
    for (int p = 0; p < P; p++) begin
      $display("random reads: port %0d carries a line on %.2f%% of cycles", p,
               100.0 * real'(busy_cycles[p]) / real'(window_cycles));
    end
    stop_host = -1;
    stop = '0;

    // token buckets against their caps
    default_settings();
    start_scenario();
    for (int h = 0; h < H; h++) begin
      cap[h] = CAP_W'((h % 4 == 0) ? 0 : (h % 4 == 1) ? 16 : (h % 4 == 2) ? 64 : 300);
      charge_percent[h] = (h < HALF) ? 100 : 10;
    end
    run_window(500, 100_000);
    for (int h = 0; h < HALF; h++) begin
      real rate;
      real expected;
      rate = real'(charged_lines[h]) / real'(window_cycles);
      expected = real'(cap[h]) / 256.0;
      $display("cap %0d/256 line: host %0d charged %.4f lines a cycle", cap[h], h, rate);
      if (cap[h] != '0 && (rate < expected * 0.98 || rate > expected * 1.02)) begin
        fail($sformatf("host %0d bucket rate %f, expected %f", h, rate, expected));
      end
      if (cap[h] == '0 && rate < 2.9) fail($sformatf("host %0d without cap was limited", h));
    end

    // round-robin turns: heads that appear together at an idle port are served from the host
    // after the one served last, however long the port stood idle
    default_settings();
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < P; p++) gen_mode[h][p] = GEN_OFF;
    end
    record_starts = 1'b1;
    start_scenario();
    begin
      int         last_served[P];
      bit [H-1:0] chosen     [P];
      int         expected   [$];
      int         first;
      for (int p = 0; p < P; p++) last_served[p] = -1;
      for (int trial = 0; trial < TURN_TRIALS; trial++) begin
        repeat (1 + int'($urandom_range(30, 0))) @(negedge i_clk);
        for (int p = 0; p < P; p++) begin
          start_order[p].delete();
          if (last_served[p] < 0) begin
            chosen[p] = H'(1) << $urandom_range(H - 1, 0);
          end else begin
            chosen[p] = H'($urandom);
            if (chosen[p] == '0) chosen[p][$urandom_range(H-1, 0)] = 1'b1;
          end
          for (int h = 0; h < H; h++) begin
            if (chosen[p][h]) queue_model[h][p].push_back(make_piece(h, p));
          end
        end
        repeat (H + 40) @(negedge i_clk);
        for (int p = 0; p < P; p++) begin
          expected.delete();
          first = (last_served[p] < 0) ? 0 : last_served[p] + 1;
          for (int i = 0; i < H; i++) begin
            if (chosen[p][(first+i)%H]) expected.push_back((first + i) % H);
          end
          if (start_order[p].size() != expected.size()) begin
            fail(
                $sformatf(
                "turns: port %0d served %0d of %0d heads", p, start_order[p].size(), expected.size()
                ));
          end else begin
            foreach (expected[i]) begin
              if (start_order[p][i] != expected[i]) begin
                fail($sformatf(
                     "turns: port %0d served host %0d where host %0d had the turn",
                     p,
                     start_order[p][i],
                     expected[i]
                     ));
                break;
              end
            end
          end
          last_served[p] = expected[$];
        end
      end
    end
    record_starts = 1'b0;

    if (errors != 0) $fatal(1, "clm_port_arb_tb: %0d errors", errors);
    $display("PASS clm_port_arb_tb");
    $finish;
  end

endmodule
