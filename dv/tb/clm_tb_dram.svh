typedef struct {
  int id;
  addr_t line;
  longint t_valid;
  longint t_addr;
  bit stale;
} clm_tb_aw_t;

typedef struct {
  line_t data;
  strb_t strb;
} clm_tb_w_t;

// a response with no transfer behind it, and the cycles in which it was first shown and taken
typedef struct {
  int id;
  line_t data;
  int resp;
  bit poison;
  longint t_shown;
  longint t_taken;
} clm_tb_stray_t;

class clm_tb_dram;
  virtual clm_tb_mem_if vif;
  int port;
  int dev_aw;
  clm_tb_rng rng;
  clm_tb_scoreboard sb;

  // contents by port-local line
  line_t mem[addr_t];

  // knobs
  int lat_min = 10;
  int lat_max = 10;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int refresh_period = 0;
  int refresh_len = 0;
  int poison_pct = 0;
  int rerr_pct = 0;
  int berr_pct = 0;
  bit berr_skip_zero = 0;
  bit w_first = 0;
  bit in_order = 0;
  bit hold_r = 0;
  bit hold_b = 0;
  int r_release = 0;
  clm_tb_mem_event r_choice;
  bit keep_reads = 0;
  longint stall_from = -1;
  longint stall_until = -1;
  longint stray_from = -1;
  bit late_through_reset = 0;
  bit poison_line[addr_t];
  bit rerr_line[addr_t];
  int berr_count[addr_t];

  // transfers in flight
  clm_tb_mem_event rd[$];
  longint rd_ready[$];
  int rd_id[$];
  clm_tb_aw_t aw_pend[$];
  clm_tb_w_t w_pend[$];
  clm_tb_mem_event wr[$];
  longint wr_ready[$];
  int wr_id[$];
  int wr_resp[$];
  int r_sel = -1;
  int b_sel = -1;
  int line_busy[addr_t];
  longint line_done[addr_t];
  bit id_busy[64];
  longint ar_valid_since = -1;
  longint aw_valid_since = -1;
  bit rst_seen;

  // stray responses waiting to be sent, and the one shown
  clm_tb_stray_t stray_r[$];
  clm_tb_stray_t stray_b[$];
  bit r_stray;
  bit b_stray;
  longint strays_sent;
  clm_tb_stray_t taken_r[$];
  clm_tb_stray_t taken_b[$];

  // per-line access order, most recent last, for the release checks
  clm_tb_mem_event history[addr_t][$];
  int history_depth = 8;

  // every read while keep_reads is set
  clm_tb_mem_event reads_log[$];

  // reads and writes by device extent, counted while dx_shift is set
  int dx_shift = -1;
  longint reads_by_dx[int];
  longint writes_by_dx[int];

  // statistics
  longint data_cycles;
  longint r_beats;
  longint w_beats;
  longint last_data = -1;
  longint max_data_gap;
  longint gap_from = -1;

  function new(int port, int dev_aw, virtual clm_tb_mem_if vif, clm_tb_scoreboard sb,
               bit [63:0] seed);
    this.port = port;
    this.dev_aw = dev_aw;
    this.vif = vif;
    this.sb = sb;
    rng = new(seed * 64'h3_0007 + 64'(port) * 64'h7F4A + 64'h99);
  endfunction

  function line_t contents(addr_t line);
    return mem.exists(line) ? mem[line] : clm_tb_line_pattern(port, line);
  endfunction

  function bit stalled(longint now);
    if (now >= stall_from && now < stall_until) return 1;
    if (refresh_period > 0 && ((now + 97 * port) % refresh_period) < refresh_len) return 1;
    return 0;
  endfunction

  function int latency();
    return rng.range(lat_min, lat_max);
  endfunction

  function int outstanding();
    return rd.size() + wr.size() + aw_pend.size() + stray_r.size() + stray_b.size();
  endfunction

  // queues an R on an id with no read outstanding, or a B on an id with no write outstanding
  function void send_stray_r(int id, line_t data, int resp, bit poison);
    clm_tb_stray_t s = '{
        id: id,
        data: data,
        resp: resp,
        poison: poison,
        t_shown: -1,
        t_taken: -1
    };
    if (clm_tb_member(id, rd_id))
      sb.fail($sformatf("port %0d: stray R on id %0d, which has a read outstanding", port, id));
    stray_r.push_back(s);
  endfunction

  function void send_stray_b(int id, int resp);
    clm_tb_stray_t s = '{id: id, data: '0, resp: resp, poison: 0, t_shown: -1, t_taken: -1};
    if (clm_tb_member(id, wr_id))
      sb.fail($sformatf("port %0d: stray B on id %0d, which has a write outstanding", port, id));
    stray_b.push_back(s);
  endfunction

  // A response without a line is logged by its side of the port. One taken on the first edge of a
  // reset counts as before it, and the reset clears the log.
  function void stray_taken(bit write, clm_tb_stray_t s, bit rst_n);
    if (sb.verbose) $display("%0d port %0d stray %s id %0d", sb.now, port, write ? "B" : "R", s.id);
    strays_sent++;
    s.t_taken = sb.now;
    if (write) taken_b.push_back(s);
    else taken_r.push_back(s);
    sb.tally(write ? "memory.stray_b" : "memory.stray_r");
    if (s.t_taken > s.t_shown) sb.tally(write ? "memory.b_held" : "memory.r_held");
    if (!rst_n) return;
    void'(sb.expect_log(
        EVT_MEM_ERROR,
        0,
        port,
        s.id,
        64'hF_FFFF_FFFF_FFFF,
        sb.now,
        sb.now + LOG_SLACK,
        sb.num_hosts + 2 * port + int'(write),
        0
    ));
  endfunction

  function void configure(int lat_min, int lat_max, int ready_pct);
    this.lat_min = lat_min;
    this.lat_max = lat_max;
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct  = ready_pct;
  endfunction

  function void count_dx(ref longint counts[int], input addr_t dev_line);
    int dx = int'(dev_line >> dx_shift);
    counts[dx] = (counts.exists(dx) ? counts[dx] : 0) + 1;
  endfunction

  function void remember(clm_tb_mem_event ev);
    if (history_depth == 0) return;
    history[ev.local_line].push_back(ev);
    if (history[ev.local_line].size() > history_depth) void'(history[ev.local_line].pop_front());
  endfunction

  function void check_issue(int id, addr_t addr, int len, int size, int burst, string kind);
    addr_t line = addr >> 6;
    if (len != 0 || size != 6 || burst != BURST_INCR || addr[5:0] != 0)
      sb.fail($sformatf(
              "port %0d: %s with len %0d size %0d burst %0d addr 0x%0h",
              port,
              kind,
              len,
              size,
              burst,
              addr
              ));
    if (id_busy[id])
      sb.fail($sformatf("port %0d: %s id %0d while that id is outstanding", port, kind, id));
    if (line_busy.exists(line) && line_busy[line] > 0)
      sb.fail($sformatf(
              "port %0d: %s of local line 0x%0h while another access to the line is outstanding",
              port,
              kind,
              line
              ));
    if (line_done.exists(line) && sb.now - line_done[line] <= 4) sb.tally("hazard.line_chained");
  endfunction

  // The controller is reset with the block: every transfer it holds is dropped unanswered, and a
  // write whose AW and W both arrived stays performed. With late_through_reset it keeps its
  // oldest read and write and answers them from the next cycle on, as strays.
  function void block_reset();
    clm_tb_stray_t late_r[$];
    clm_tb_stray_t late_b[$];
    if (aw_pend.size() + w_pend.size() > 1)
      sb.fail($sformatf(
              "port %0d: %0d AW and %0d W without their pair at the reset, at most one line may be half sent",
              port,
              aw_pend.size(),
              w_pend.size()
              ));
    if (aw_pend.size() + w_pend.size() > 0) sb.tally("reset.half_sent_write");
    if (late_through_reset && rd.size() > 0) begin
      int i = (r_sel >= 0) ? r_sel : 0;
      late_r.push_back('{id: rd_id[i], data: rd[i].data,
                       resp: rd[i].err ? RESP_SLVERR : RESP_OKAY, poison: rd[i].poison,
                       t_shown: -1, t_taken: -1});
    end
    if (late_through_reset && wr.size() > 0) begin
      int i = (b_sel >= 0) ? b_sel : 0;
      late_b.push_back('{id: wr_id[i], data: '0, resp: wr_resp[i], poison: 0, t_shown: -1,
                       t_taken: -1});
    end
    foreach (rd[i]) rd[i].stale = 1;
    foreach (wr[i]) wr[i].stale = 1;
    rd.delete();
    rd_ready.delete();
    rd_id.delete();
    wr.delete();
    wr_ready.delete();
    wr_id.delete();
    wr_resp.delete();
    aw_pend.delete();
    w_pend.delete();
    stray_r = late_r;
    stray_b = late_b;
    r_sel   = -1;
    b_sel   = -1;
    r_stray = 0;
    b_stray = 0;
    line_busy.delete();
    id_busy = '{default: 0};
    ar_valid_since = -1;
    aw_valid_since = -1;
  endfunction

  function void sample (longint now, bit rst_n);
    bit data_cycle = 0;
    // the first edge of a synchronous reset still sees the state from before it
    if (!rst_n) begin
      if (rst_seen && (vif.arvalid || vif.awvalid || vif.wvalid))
        sb.fail($sformatf("port %0d: VALID driven in reset", port));
    end

    // no response is taken after the first edge of a reset until the second cycle after it
    if (rst_seen && ((vif.rvalid && vif.rready) || (vif.bvalid && vif.bready))) begin
      string phase = "in reset";
      if (rst_n) phase = "in the first cycle after a reset";
      sb.fail($sformatf(
              "port %0d: %s handshake %s", port, (vif.rvalid && vif.rready) ? "R" : "B", phase));
    end
    if (r_stray && vif.rvalid && stray_r[0].t_shown < 0) stray_r[0].t_shown = now;
    if (b_stray && vif.bvalid && stray_b[0].t_shown < 0) stray_b[0].t_shown = now;

    if (!rst_n) begin
      ar_valid_since = -1;
      aw_valid_since = -1;
    end else begin
      if (vif.arvalid && ar_valid_since < 0) ar_valid_since = now;
      if (vif.awvalid && aw_valid_since < 0) aw_valid_since = now;
    end

    // read address
    if (vif.arvalid && vif.arready) begin
      addr_t line = vif.araddr >> 6;
      clm_tb_mem_event ev;
      bit poison = rng.chance(poison_pct) || poison_line.exists(line);
      bit err = rng.chance(rerr_pct) || rerr_line.exists(line);
      check_issue(vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, "AR");
      ev = sb.mem_read(port, line, contents(line), poison, err, ar_valid_since, !rst_n);
      if (sb.verbose) $display("%0d port %0d AR id %0d line 0x%0h", now, port, vif.arid, line);
      remember(ev);
      if (keep_reads) reads_log.push_back(ev);
      if (dx_shift >= 0 && rst_n) count_dx(reads_by_dx, ev.dev_line);
      rd.push_back(ev);
      rd_ready.push_back(now + latency());
      rd_id.push_back(vif.arid);
      id_busy[vif.arid] = 1;
      line_busy[line] = (line_busy.exists(line) ? line_busy[line] : 0) + 1;
      ar_valid_since = -1;
    end

    // write address and data, paired in order
    if (vif.awvalid && vif.awready) begin
      clm_tb_aw_t aw;
      check_issue(vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, "AW");
      aw.id = vif.awid;
      aw.line = vif.awaddr >> 6;
      aw.t_valid = aw_valid_since;
      aw.t_addr = now;
      aw.stale = !rst_n;
      if (sb.verbose) $display("%0d port %0d AW id %0d line 0x%0h", now, port, aw.id, aw.line);
      aw_pend.push_back(aw);
      id_busy[aw.id] = 1;
      line_busy[aw.line] = (line_busy.exists(aw.line) ? line_busy[aw.line] : 0) + 1;
      aw_valid_since = -1;
    end
    if (vif.wvalid && vif.wready) begin
      clm_tb_w_t w;
      if (!vif.wlast) sb.fail($sformatf("port %0d: WLAST low", port));
      w.data = vif.wdata;
      w.strb = vif.wstrb;
      w_pend.push_back(w);
      w_beats++;
      data_cycle = 1;
    end
    while (aw_pend.size() > 0 && w_pend.size() > 0) begin
      clm_tb_aw_t aw = aw_pend.pop_front();
      clm_tb_w_t w = w_pend.pop_front();
      clm_tb_mem_event ev;
      line_t mask = clm_tb_strb_mask(w.strb);
      ev = sb.mem_write(port, aw.line, w.strb, w.data, aw.t_valid, aw.t_addr, aw.stale || !rst_n);
      mem[aw.line] = (contents(aw.line) & ~mask) | (w.data & mask);
      if (dx_shift >= 0 && rst_n) count_dx(writes_by_dx, ev.dev_line);
      remember(ev);
      wr.push_back(ev);
      wr_ready.push_back(now + latency());
      wr_id.push_back(aw.id);
      if (berr_count.exists(aw.line) && berr_count[aw.line] > 0) begin
        berr_count[aw.line]--;
        wr_resp.push_back(RESP_SLVERR);
      end else if (berr_skip_zero && ev.op != null) begin
        wr_resp.push_back(RESP_OKAY);
      end else begin
        wr_resp.push_back(rng.chance(berr_pct) ? RESP_SLVERR : RESP_OKAY);
      end
    end

    // responses
    if (vif.rvalid && vif.rready && r_stray) begin
      stray_taken(0, stray_r[0], rst_n);
      void'(stray_r.pop_front());
      r_stray = 0;
    end else if (vif.rvalid && vif.rready) begin
      if (r_sel < 0) sb.fail($sformatf("port %0d: model lost its R", port));
      if (sb.verbose)
        $display(
            "%0d port %0d R id %0d line 0x%0h%s",
            now,
            port,
            rd_id[r_sel],
            rd[r_sel].local_line,
            rd[r_sel].stale ? " stale" : ""
        );
      sb.mem_read_done(rd[r_sel]);
      id_busy[rd_id[r_sel]] = 0;
      line_busy[rd[r_sel].local_line]--;
      line_done[rd[r_sel].local_line] = now;
      rd.delete(r_sel);
      rd_ready.delete(r_sel);
      rd_id.delete(r_sel);
      r_sel = -1;
      r_beats++;
      data_cycle = 1;
    end
    if (vif.bvalid && vif.bready && b_stray) begin
      stray_taken(1, stray_b[0], rst_n);
      void'(stray_b.pop_front());
      b_stray = 0;
    end else if (vif.bvalid && vif.bready) begin
      if (b_sel < 0) sb.fail($sformatf("port %0d: model lost its B", port));
      if (sb.verbose)
        $display(
            "%0d port %0d B id %0d line 0x%0h%s",
            now,
            port,
            wr_id[b_sel],
            wr[b_sel].local_line,
            wr[b_sel].stale ? " stale" : ""
        );
      sb.mem_write_done(wr[b_sel], wr_resp[b_sel]);
      id_busy[wr_id[b_sel]] = 0;
      line_busy[wr[b_sel].local_line]--;
      line_done[wr[b_sel].local_line] = now;
      wr.delete(b_sel);
      wr_ready.delete(b_sel);
      wr_id.delete(b_sel);
      wr_resp.delete(b_sel);
      b_sel = -1;
    end

    // the handshakes of the first reset edge are taken before the controller drops them
    if (!rst_n && !rst_seen) block_reset();
    rst_seen = !rst_n;

    if (data_cycle) begin
      data_cycles++;
      if (gap_from >= 0 && last_data >= gap_from && now - last_data > max_data_gap)
        max_data_gap = now - last_data;
      last_data = now;
    end
  endfunction

  function int pick(ref longint ready[$], input longint now);
    int chosen = -1;
    int count = 0;
    foreach (ready[i]) begin
      if (ready[i] > now) continue;
      if (in_order) return i;
      count++;
      if (rng.below(count) == 0) chosen = i;
    end
    return chosen;
  endfunction

  function void drive(longint now);
    bit stop = stalled(now);
    vif.arready = !stop && rng.chance(ar_ready_pct);
    vif.awready = !stop && rng.chance(aw_ready_pct) && (!w_first || w_pend.size() > 0);
    vif.wready  = !stop && rng.chance(w_ready_pct);

    // r_release lets that many R through while hold_r is set, r_choice first when it is ready
    if (r_sel < 0 && !r_stray && !stop && (!hold_r || r_release > 0)) begin
      r_sel = pick(rd_ready, now);
      foreach (rd[i]) if (rd[i] == r_choice && rd_ready[i] <= now) r_sel = i;
      if (hold_r && r_sel >= 0) r_release--;
    end
    if (r_sel < 0 && !r_stray && !stop && stray_r.size() > 0 && now >= stray_from) r_stray = 1;
    vif.rvalid = (r_sel >= 0) || r_stray;
    if (r_sel >= 0) begin
      vif.rid   = 6'(rd_id[r_sel]);
      vif.rdata = rd[r_sel].data;
      vif.rresp = rd[r_sel].err ? 2'(RESP_SLVERR) : 2'(RESP_OKAY);
      vif.rlast = 1;
      vif.ruser = rd[r_sel].poison;
    end else if (r_stray) begin
      vif.rid   = 6'(stray_r[0].id);
      vif.rdata = stray_r[0].data;
      vif.rresp = 2'(stray_r[0].resp);
      vif.rlast = 1;
      vif.ruser = stray_r[0].poison;
    end
    if (b_sel < 0 && !b_stray && !stop && !hold_b) b_sel = pick(wr_ready, now);
    if (b_sel < 0 && !b_stray && !stop && stray_b.size() > 0 && now >= stray_from) b_stray = 1;
    vif.bvalid = (b_sel >= 0) || b_stray;
    if (b_sel >= 0) begin
      vif.bid   = 6'(wr_id[b_sel]);
      vif.bresp = 2'(wr_resp[b_sel]);
    end else if (b_stray) begin
      vif.bid   = 6'(stray_b[0].id);
      vif.bresp = 2'(stray_b[0].resp);
    end
  endfunction
endclass
