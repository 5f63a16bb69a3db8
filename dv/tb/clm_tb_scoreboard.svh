typedef class clm_tb_mem_event;

class clm_tb_req;
  int host;
  longint seq;
  bit write;
  int id;
  addr_t addr;
  int len;
  int size;
  int burst;
  bit lock;

  // beats and the lines they touch
  addr_t beat_addr[$];
  int beat_line[$];
  line_t beat_data[$];
  strb_t beat_strb[$];
  addr_t first_line;
  int nlines;
  strb_t line_strb[$];
  line_t line_data[$];

  longint t_issue = -1;
  longint t_acc = -1;
  longint t_resp = -1;
  longint t_first_rvalid = -1;
  clm_tb_decode_t dec;

  // write lines seen at memory
  bit line_hit[$];
  longint line_hit_time[$];
  addr_t line_hit_dev[$];

  // read beats seen at the host
  line_t rdata[$];
  int rresp[$];
  int ruser[$];
  int bresp = -1;

  // ports each line still counts toward in the load-level bound
  bit [MAX_PORTS-1:0] level_ports[$];

  bit maybe_dropped;
  bit done;
  int outcome;
  int logged = -1;
  clm_tb_mem_event mem_events[$];

  // lines of a burst from its first to its last byte, per the beat rules of axi
  function void build();
    addr_t bytes = addr_t'(1) << size;
    addr_t container = bytes * addr_t'(len + 1);
    addr_t aligned = addr & ~(bytes - 1);
    addr_t lower = addr & ~(container - 1);
    addr_t first = addr, last = addr;
    beat_addr.delete();
    beat_line.delete();
    for (int b = 0; b <= len; b++) begin
      addr_t a;
      if (burst == BURST_FIXED || burst == 3) a = addr;
      else if (burst == BURST_WRAP) a = lower + (((addr - lower) + addr_t'(b) * bytes) % container);
      else a = (b == 0) ? addr : aligned + addr_t'(b) * bytes;
      beat_addr.push_back(a);
      if (a < first) first = a;
      if ((a | (bytes - 1)) > last) last = a | (bytes - 1);
    end
    if (burst == BURST_WRAP && size <= 6) begin
      first = lower;
      last  = lower + container - 1;
    end
    first_line = first & ~addr_t'(63);
    nlines = int'((last >> 6) - (first >> 6) + 1);
    if (nlines > 8 || nlines < 1) nlines = 1;
    foreach (beat_addr[b]) beat_line.push_back(int'((beat_addr[b] >> 6) - (first_line >> 6)) % 8);
    line_hit = {};
    line_hit_time = {};
    line_hit_dev = {};
    line_strb = {};
    line_data = {};
    for (int i = 0; i < nlines; i++) begin
      line_hit.push_back(0);
      line_hit_time.push_back(-1);
      line_hit_dev.push_back(0);
      line_strb.push_back('0);
      line_data.push_back('0);
    end
  endfunction

  // merged strobes and data of each line of a write
  function void merge();
    for (int i = 0; i < nlines; i++) begin
      line_strb[i] = '0;
      line_data[i] = '0;
    end
    for (int b = 0; b <= len && b < beat_strb.size(); b++) begin
      int i = beat_line[b];
      if (i >= nlines) continue;
      line_data[i] = (line_data[i] & ~clm_tb_strb_mask(beat_strb[b])) |
          (beat_data[b] & clm_tb_strb_mask(beat_strb[b]));
      line_strb[i] |= beat_strb[b];
    end
  endfunction

  // byte lanes a beat may use within its line
  function strb_t beat_lanes(int b);
    addr_t bytes = addr_t'(1) << size;
    addr_t a = beat_addr[b];
    addr_t start = a & 63;
    addr_t stop = ((a & ~(bytes - 1)) & 63) + bytes;
    strb_t lanes = '0;
    if (size > 6) return '1;
    for (addr_t i = start; i < stop && i < 64; i++) lanes[i] = 1;
    return lanes;
  endfunction

  function string describe();
    return $sformatf(
        "host %0d %s id %0d addr 0x%0h len %0d size %0d burst %0d (seq %0d, accepted %0d)",
        host,
        write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst,
        seq,
        t_acc
    );
  endfunction
endclass

class clm_tb_log_exp;
  int kind;
  int host;
  int port;
  int id;
  addr_t addr;
  longint t_lo;
  longint t_hi;
  int source;
  bit optional;
  bit matched;

  function string describe();
    return $sformatf(
        "type %0d host %0d port %0d id %0d addr 0x%0h cycles %0d..%0d",
        kind,
        host,
        port,
        id,
        addr,
        t_lo,
        t_hi
    );
  endfunction
endclass

class clm_tb_mem_event;
  int port;
  addr_t local_line;
  addr_t dev_line;
  bit write;
  line_t data;
  strb_t strb;
  bit poison;
  bit err;
  int resp;
  int ver;
  longint t_valid = -1;
  longint t_addr = -1;
  longint t_data = -1;
  longint t_done = -1;
  bit stale;
  bit claimed;
  clm_tb_req req;
  int line = -1;
  clm_tb_op op;
  int pass;
  clm_tb_log_exp log;
endclass

// a read dropped by HOST_DOWN; each of its pieces owns one memory read per line, or none
class clm_tb_drop_read;
  clm_tb_req req;
  clm_tb_version versions[$];
  longint t_complete;
  longint t_stop;
endclass

// outcomes of a request
localparam int OUT_NONE = 0;
localparam int OUT_MEMORY = 1;
localparam int OUT_ISOLATION = 2;
localparam int OUT_DECODE = 3;
localparam int OUT_DROPPED = 4;

// memory-side log events fall within this many cycles of the response at memory
localparam int LOG_SLACK = 64;

// cycles a write line stays in the upper load-level count after its B reached memory and host
localparam int LEVEL_FREE_SLACK = 4;

// a piece whose first line was admitted before the stop ends by the third cycle after it
localparam int ADMIT_TAIL = 3;

// cycles from the executor taking a command to a HOST_DOWN's stop and to new SET_QOS settings
localparam int DOWN_STOP_CYCLES = 2;
localparam int QOS_APPLY_CYCLES = 4;

// a line count by cycle, one value per cycle in which it changed
class clm_tb_count_trace;
  longint t[$];
  int value[$];
  int current;
  longint due[$];

  function void reset(longint now);
    t.delete();
    value.delete();
    due.delete();
    current = 0;
    t.push_back(now);
    value.push_back(0);
  endfunction

  function void record(longint now);
    if (t.size() > 0 && t[$] == now) begin
      value[$] = current;
    end else begin
      t.push_back(now);
      value.push_back(current);
    end
  endfunction

  // decrements scheduled for later cycles, taken in time order
  function void catch_up(longint now);
    while (due.size() > 0 && due[0] <= now) begin
      current--;
      record(due.pop_front());
    end
  endfunction

  function void add(longint now, int delta);
    catch_up(now);
    current += delta;
    record(now);
  endfunction

  function void remove_at(longint now, longint when);
    int i;
    catch_up(now);
    i = due.size();
    while (i > 0 && due[i-1] > when) i--;
    due.insert(i, when);
  endfunction

  // lowest and highest value over cycles first to last
  function void range(longint now, longint first, longint last, output int low, output int high);
    int lower = 0, upper, start = 0;
    catch_up(now);
    upper = t.size() - 1;
    while (lower <= upper) begin
      int middle = (lower + upper) / 2;
      if (t[middle] <= first) begin
        start = middle;
        lower = middle + 1;
      end else begin
        upper = middle - 1;
      end
    end
    low  = value[start];
    high = value[start];
    for (int i = start + 1; i < t.size() && t[i] <= last; i++) begin
      if (value[i] < low) low = value[i];
      if (value[i] > high) high = value[i];
    end
  endfunction
endclass

class clm_tb_scoreboard;
  clm_tb_model model;
  int num_hosts;
  int num_ports;
  longint now;
  longint t_reset_release;
  bit verbose;

  // host side
  clm_tb_req rd_q[longint][$];
  clm_tb_req wr_q[longint][$];
  clm_tb_req r_cur[MAX_HOSTS];
  clm_tb_req pending[longint][$];
  longint seq_next[MAX_HOSTS];
  int outstanding[MAX_HOSTS];
  bit host_stopped[MAX_HOSTS];
  bit host_going_down[MAX_HOSTS];
  bit host_coming_up[MAX_HOSTS];

  // ready rule: on from initialization, off for a host once a cap may have been set, and on
  // again from the fourth cycle after the executor takes a SET_QOS with a cap of 0
  bit ready_rule;
  bit ever_capped[MAX_HOSTS];
  clm_tb_exec_cmd uncap_cmd[MAX_HOSTS];
  longint uncap_seen[MAX_HOSTS];
  string uncap_what[MAX_HOSTS];

  // executor timing of the mailbox commands, and the last command written
  clm_tb_exec exec;
  clm_tb_exec_cmd last_cmd;

  // HOST_DOWN window: its command, the first cycle its response or completion was shown, a stop
  // seen at the port, and the last R, B, ready and R or B valid of the host
  clm_tb_exec_cmd down_cmd[MAX_HOSTS];
  longint t_down_shown[MAX_HOSTS];
  longint t_stop_seen[MAX_HOSTS];
  longint last_r[MAX_HOSTS];
  longint last_b[MAX_HOSTS];
  longint last_ready[MAX_HOSTS];
  longint last_valid[MAX_HOSTS];
  int expect_level = -1;

  // load-level bounds per memory port: lines between their address handshake and their response
  // at the DRAM model, which surely hold a tracker entry, and lines from their host handshake
  // until they surely left the count
  bit level_check;
  clm_tb_count_trace at_memory[MAX_PORTS];
  clm_tb_count_trace held[MAX_PORTS];
  longint issued[MAX_PORTS];

  // memory side
  clm_tb_mem_event unclaimed[addr_t][$];
  clm_tb_drop_read drop_reads[$];
  int drop_lines_on[addr_t];
  clm_tb_mem_event host_claims[addr_t][$];
  clm_tb_mem_event host_writes[addr_t][$];

  // Claimed reads kept per device line for the matching of reads dropped by HOST_DOWN. A long
  // run without HOST_DOWN sets 0, because every kept read holds its request.
  int claim_depth = 16;

  // A request and its memory accesses refer to each other, so the simulator frees neither. A
  // long run sets this to let a finished read drop its accesses, which no check reads later
  // unless the test does.
  bit unlink_reads;
  string drop_notes[addr_t][$];
  int version[addr_t];
  longint bver_time[addr_t][$];
  int bver_value[addr_t][$];
  longint last_wseq[longint];
  longint rd_order_seq[longint][$];
  int rd_order_ver[longint][$];

  // log
  clm_tb_log_exp log_exp[$];
  longint last_log_ts;
  int last_log_source;
  int log_matched;
  int log_read;
  int log_same_cycle;

  // functional cover points, counted
  longint cover_count[string];

  // statistics
  longint reads_done[MAX_HOSTS];
  longint writes_done[MAX_HOSTS];
  longint lines_read[MAX_HOSTS];
  longint lines_written[MAX_HOSTS];
  longint errors_seen;
  longint poison_seen;
  longint mem_reads;
  longint mem_writes;
  longint zero_writes;

  function new(clm_tb_model model, int num_hosts, int num_ports);
    this.model = model;
    this.num_hosts = num_hosts;
    this.num_ports = num_ports;
    last_log_ts = -1;
    last_log_source = -1;
    exec = new();
    exec.reset(0);
    clear_down_window();
    for (int p = 0; p < MAX_PORTS; p++) begin
      at_memory[p] = new();
      held[p] = new();
      at_memory[p].reset(0);
      held[p].reset(0);
    end
  endfunction

  function void fail(string message);
    clm_tb_fail($sformatf("cycle %0d: %s", now, message));
  endfunction

  function void tally(string name);
    cover_count[name] = cover_count.exists(name) ? cover_count[name] + 1 : 1;
  endfunction

  function void cover_request(clm_tb_req req);
    clm_tb_entry_t e;
    string kind = req.write ? "write" : "read";
    case (req.dec.kind)
      DEC_OK: tally({kind, ".decoded"});
      DEC_DECERR: tally({kind, ".decerr"});
      default: tally({kind, ".burst_error"});
    endcase
    if (req.burst == BURST_WRAP) tally("burst.wrap");
    if (req.size < 6) tally("burst.narrow");
    if ((req.addr & ((64'd1 << req.size) - 1)) != 0) tally("burst.unaligned");
    if (req.lock) tally("burst.exclusive");
    if (req.dec.kind != DEC_OK) return;
    tally($sformatf("burst.lines%0d", req.nlines));
    tally($sformatf(
          "interleave.ways%0d.gran%0d",
          model.win[req.host][req.dec.win].ways,
          model.win[req.host][req.dec.win].gran_log
          ));
    if (req.dec.lx >= model.fmap_entries) return;
    e = model.entry(req.host, int'(req.dec.lx));
    if (!e.valid) return;
    for (int i = 1; i < req.nlines; i++) begin
      addr_t d0 = model.dev_line(e.dx, req.dec.logical, i - 1) << 6;
      addr_t d1 = model.dev_line(e.dx, req.dec.logical, i) << 6;
      if ((d1 >> model.chan_g) == (d0 >> model.chan_g)) continue;
      if (model.chan_port(d0) != model.chan_port(d1)) tally("channel.split");
      else if (model.chan_p > 0) tally("channel.fold_one_piece");
    end
  endfunction

  function longint host_line_key(int h, addr_t dev);
    return (longint'(h) << 44) | longint'(dev);
  endfunction

  // key of rd_q and wr_q
  function longint host_id_key(int h, int id);
    return longint'(h) * 256 + id;
  endfunction

  // Requests of host h in rd_q or wr_q that have not been answered. The keys are walked from the
  // first, because next() of Verilator 5.052 returns 0 for a key that is not in the array.
  function int open_count(int h, ref clm_tb_req queues[longint][$]);
    int count = 0;
    foreach (queues[k]) begin
      if (k >= host_id_key(h + 1, 0)) break;
      if (k >= host_id_key(h, 0)) count += queues[k].size();
    end
    return count;
  endfunction

  function clm_tb_log_exp expect_log(int kind, int h, int port, int id, addr_t addr, longint t_lo,
                                     longint t_hi, int source, bit optional);
    clm_tb_log_exp e = new();
    e.kind = kind;
    e.host = h;
    e.port = port;
    e.id = id;
    e.addr = addr;
    e.t_lo = t_lo;
    e.t_hi = t_hi;
    e.source = source;
    e.optional = optional;
    log_exp.push_back(e);
    return e;
  endfunction

  // block reset: everything in flight is lost
  function void reset(longint t_release);
    rd_q.delete();
    wr_q.delete();
    pending.delete();
    foreach (unclaimed[d]) foreach (unclaimed[d][i]) unclaimed[d][i].stale = 1;
    unclaimed.delete();
    drop_reads.delete();
    drop_lines_on.delete();
    host_claims.delete();
    host_writes.delete();
    drop_notes.delete();
    for (int h = 0; h < MAX_HOSTS; h++) begin
      r_cur[h] = null;
      outstanding[h] = 0;
      host_stopped[h] = 0;
      host_going_down[h] = 0;
      host_coming_up[h] = 0;
      ever_capped[h] = 0;
      uncap_cmd[h] = null;
    end
    ready_rule = 0;
    exec.reset(t_release);
    clear_down_window();
    log_exp.delete();
    last_log_ts = -1;
    last_log_source = -1;
    t_reset_release = t_release;
    for (int p = 0; p < MAX_PORTS; p++) begin
      at_memory[p].reset(t_release);
      held[p].reset(t_release);
    end
  endfunction

  // load levels

  function int level_of(int count, int thresholds[3]);
    int result = 0;
    foreach (thresholds[k]) if (count >= thresholds[k]) result++;
    return result;
  endfunction

  function bit fill_between(longint first, longint last);
    foreach (model.fills[i]) begin
      clm_tb_op op = model.fills[i];
      if (op.t_cmd <= last && (op.t_done < 0 || op.t_done + LEVEL_FREE_SLACK >= first)) return 1;
    end
    return 0;
  endfunction

  // Levels a line of the port may carry when admitted between cycles first and last. The count
  // is bounded below by the lines outstanding at the DRAM model and above by the lines held since
  // their host handshake, plus every tracker entry while a zero-fill may run, because the
  // testbench cannot see when the engine takes an entry. Any threshold set that may have been in
  // force in the window is allowed.
  function void level_bounds(int port, longint first, longint last, output int low, output int high,
                             output int fewest, output int most);
    int unused;
    at_memory[port].range(now, first, last, fewest, unused);
    held[port].range(now, first, last, unused, most);
    if (fill_between(first, last)) most += TRACKERS;
    low  = 3;
    high = 0;
    foreach (model.level_history[i]) begin
      clm_tb_levels_t set = model.level_history[i];
      longint end_hi = (i + 1 < model.level_history.size()) ?
          model.level_history[i+1].t_hi : TIME_MAX;
      int set_low, set_high;
      if (set.t_lo > last || end_hi < first) continue;
      set_low  = level_of(fewest, set.level);
      set_high = level_of(most, set.level);
      if (set_low < low) low = set_low;
      if (set_high > high) high = set_high;
    end
  endfunction

  // The level of a line is sampled at its admission, which the testbench cannot see. The bounds
  // span the cycles from the host handshake to the first cycle of VALID at the memory port.
  // Admission comes at least seven cycles after the handshake, so a count that the block samples
  // up to seven cycles before the admission is still inside the span.
  function void check_level(clm_tb_req req, int user, string field);
    int low = 0, high = 0;
    string text = "";
    if (!level_check) return;
    foreach (req.mem_events[e]) begin
      clm_tb_mem_event ev = req.mem_events[e];
      longint last = (ev.t_valid >= 0) ? ev.t_valid : ev.t_addr;
      int line_low, line_high, fewest, most;
      level_bounds(ev.port, req.t_acc, last, line_low, line_high, fewest, most);
      if (line_low > low) low = line_low;
      if (line_high > high) high = line_high;
      text = {
        text,
        $sformatf(
            "\n  port %0d line 0x%0h, cycles %0d..%0d: at least %0d lines at memory, at most %0d held, levels %0d..%0d",
            ev.port,
            ev.local_line,
            req.t_acc,
            last,
            fewest,
            most,
            line_low,
            line_high
        )
      };
    end
    tally($sformatf("level.%0d", user));
    if (low == high) tally("level.bound_exact");
    if (user < low || user > high)
      fail($sformatf(
           "%s: %s %0d, the load levels allow %0d to %0d (thresholds %p)%s",
           req.describe(),
           field,
           user,
           low,
           high,
           model.level,
           text
           ));
  endfunction

  // lines count toward the ports of every entry the lookup may see
  function void level_hold(clm_tb_req req);
    clm_tb_version versions[$];
    req.level_ports = {};
    for (int i = 0; i < req.nlines; i++) req.level_ports.push_back('0);
    if (req.dec.kind != DEC_OK || req.dec.lx >= model.fmap_entries) return;
    model.possible(req.host, req.dec.lx, now, TIME_MAX, versions);
    foreach (versions[v]) begin
      if (!version_allows(versions[v], req.write)) continue;
      for (int i = 0; i < req.nlines; i++) begin
        int p = model.chan_port(model.dev_line(versions[v].entry.dx, req.dec.logical, i) << 6);
        if (req.level_ports[i][p]) continue;
        req.level_ports[i][p] = 1;
        held[p].add(now, 1);
      end
    end
  endfunction

  function void level_free(clm_tb_req req, int i, bit later);
    if (i < 0 || i >= req.level_ports.size()) return;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (!req.level_ports[i][p]) continue;
      if (later) held[p].remove_at(now, now + LEVEL_FREE_SLACK);
      else held[p].add(now, -1);
    end
    req.level_ports[i] = '0;
  endfunction

  // A read line leaves the count when its data reaches the host port, which is before its beat
  // at the host. A write line leaves it once its B has reached the memory port and the host.
  function void level_settle(clm_tb_req req);
    for (int i = 0; i < req.level_ports.size(); i++) begin
      bit waiting = 0;
      foreach (req.mem_events[e])
      if (req.mem_events[e].line == i && req.mem_events[e].t_done < 0) waiting = 1;
      if (!waiting) level_free(req, i, req.write);
    end
  endfunction

  // requests

  function void accept(clm_tb_req req);
    longint k = host_id_key(req.host, req.id);
    req.t_acc = now;
    req.seq   = seq_next[req.host]++;
    req.dec   = model.decode(req.host, req.addr, req.len, req.size, req.burst);
    if (req.dec.kind == DEC_OK && req.dec.nlines != req.nlines)
      fail($sformatf("testbench line count mismatch for %s", req.describe()));
    if (req.write) wr_q[k].push_back(req);
    else rd_q[k].push_back(req);
    outstanding[req.host]++;
    level_hold(req);
    cover_request(req);
    if (req.dec.kind == DEC_OK && req.dec.lx < model.fmap_entries)
      pending[model.key(req.host, int'(req.dec.lx))].push_back(req);
    if (verbose)
      $display("%0d accept %s dec %0d lx %0d", now, req.describe(), req.dec.kind, req.dec.lx);
  endfunction

  function void unpend(clm_tb_req req);
    longint k;
    if (req.dec.kind != DEC_OK || req.dec.lx >= model.fmap_entries) return;
    k = model.key(req.host, int'(req.dec.lx));
    if (!pending.exists(k)) return;
    foreach (pending[k][i]) begin
      if (pending[k][i] == req) begin
        pending[k].delete(i);
        return;
      end
    end
  endfunction

  // versions of a request that allow the access
  function bit version_allows(clm_tb_version v, bit write);
    return v.entry.valid && (!write || v.entry.rw);
  endfunction

  // an access of version v at time t is legal unless the release that ended v completed or zero-filled
  function string version_late(clm_tb_version v, int dx, longint t);
    if (v.ender == null) return "";
    if (v.ender.t_done >= 0 && t > v.ender.t_done)
      return $sformatf(
          "access after release of host %0d lx %0d completed at %0d",
          v.ender.host,
          v.ender.lx,
          v.ender.t_done
      );
    if (v.ender.owner && v.ender.t_zero_first >= 0 && t > v.ender.t_zero_first && v.ender.dx == dx)
      return $sformatf(
          "access of the old holding after zero-fill of dx 0x%0h began at %0d",
          v.ender.dx,
          v.ender.t_zero_first
      );
    return "";
  endfunction

  function int required_version(addr_t dev, longint t_issue);
    int required = 0;
    if (!bver_time.exists(dev)) return 0;
    foreach (bver_time[dev][i])
    if (bver_time[dev][i] <= t_issue && bver_value[dev][i] > required)
      required = bver_value[dev][i];
    return required;
  endfunction

  // read data and responses

  // first cycle in which a read waiting for its first beat shows RVALID
  function void r_shown(int h, int rid);
    longint k = host_id_key(h, rid);
    if (r_cur[h] != null || !rd_q.exists(k) || rd_q[k].size() == 0) return;
    if (rd_q[k][0].t_first_rvalid < 0) rd_q[k][0].t_first_rvalid = now;
  endfunction

  function void r_beat(int h, int rid, line_t data, int resp, bit last, int user);
    clm_tb_req req;
    longint k = host_id_key(h, rid);
    if (r_cur[h] == null) begin
      if (!rd_q.exists(k) || rd_q[k].size() == 0)
        fail($sformatf("host %0d: R with id %0d and no read outstanding", h, rid));
      r_cur[h] = rd_q[k][0];
    end
    req = r_cur[h];
    if (req.id != rid)
      fail($sformatf(
           "host %0d: R beats of id %0d interleaved into the burst of %s", h, rid, req.describe()));
    req.rdata.push_back(data);
    req.rresp.push_back(resp);
    req.ruser.push_back(user);
    if (req.rdata.size() <= req.beat_line.size())
      level_free(req, req.beat_line[req.rdata.size()-1], 0);
    if (last != (req.rdata.size() == req.len + 1))
      fail($sformatf(
           "host %0d: RLAST %0d on beat %0d of %s", h, last, req.rdata.size() - 1, req.describe()));
    if (!last) return;
    r_cur[h] = null;
    void'(rd_q[k].pop_front());
    resolve_read(req);
  endfunction

  function bit beats_all(clm_tb_req req, int resp, bit zero_data);
    foreach (req.rresp[b]) begin
      if (req.rresp[b] != resp) return 0;
      if (zero_data && req.rdata[b] != '0) return 0;
      if (req.ruser[b] != 0) return 0;
    end
    return 1;
  endfunction

  function void expect_host_log(clm_tb_req req, int kind, bit optional);
    // the entry may have been read from the log before the response came
    if (req.logged >= 0) begin
      if (req.logged != kind)
        fail($sformatf(
             "%s logged as type %0d before its response, answered as type %0d",
             req.describe(),
             req.logged,
             kind
             ));
      return;
    end
    void'(expect_log(
        kind,
        req.host,
        0,
        req.id,
        req.addr & ((64'd1 << HOST_ADDR_BITS) - 1),
        req.t_acc,
        (req.t_resp >= 0) ? req.t_resp : now,
        req.host,
        optional
    ));
  endfunction

  function void finish_req(clm_tb_req req, int outcome);
    req.t_resp = now;
    req.done = 1;
    req.outcome = outcome;
    outstanding[req.host]--;
    unpend(req);
    level_settle(req);
    if (!req.write) settle_all_drops();
    if (outcome == OUT_DECODE || outcome == OUT_ISOLATION) errors_seen++;
    if (outcome == OUT_ISOLATION) tally(req.write ? "write.isolation" : "read.isolation");
    if (unlink_reads && !req.write) req.mem_events.delete();
  endfunction

  // claims one memory read per line through version v, or returns 0
  function bit try_claim(clm_tb_req req, clm_tb_version v, ref clm_tb_mem_event claims[$]);
    claims.delete();
    for (int i = 0; i < req.nlines; i++) begin
      addr_t dev = model.dev_line(v.entry.dx, req.dec.logical, i);
      int line_resp = -1;
      line_t line_data = '0;
      clm_tb_mem_event found = null;
      bit seen = 0;
      foreach (req.rresp[b]) begin
        if (req.beat_line[b] != i) continue;
        if (!seen) begin
          line_resp = req.rresp[b];
          line_data = req.rdata[b];
          seen = 1;
        end else if (req.rresp[b] != line_resp || (line_resp == RESP_OKAY && req.rdata[b] != line_data)) begin
          return 0;
        end
      end
      if (!seen) continue;
      if (line_resp != RESP_OKAY && line_resp != RESP_SLVERR) return 0;
      if (!unclaimed.exists(dev)) return 0;
      foreach (unclaimed[dev][e]) begin
        clm_tb_mem_event ev = unclaimed[dev][e];
        if (ev.t_addr <= req.t_acc || ev.t_done < 0 || ev.t_done >= now) continue;
        if (line_resp == RESP_OKAY && (ev.poison || ev.err || ev.data != line_data)) continue;
        if (line_resp == RESP_SLVERR && !(ev.poison || ev.err)) continue;
        found = ev;
        break;
      end
      if (found == null) return 0;
      claims.push_back(found);
    end
    return 1;
  endfunction

  function void claim(clm_tb_mem_event ev, clm_tb_req req);
    foreach (unclaimed[ev.dev_line][e]) begin
      if (unclaimed[ev.dev_line][e] == ev) begin
        unclaimed[ev.dev_line].delete(e);
        break;
      end
    end
    ev.claimed = 1;
    ev.req = req;
    req.mem_events.push_back(ev);
    if (ev.log != null && ev.log.host < 0) ev.log.host = req.host;
  endfunction

  function void resolve_read(clm_tb_req req);
    clm_tb_version versions[$];
    clm_tb_mem_event claims[$];
    bit isolation_possible = 0;
    req.t_resp = now;
    reads_done[req.host]++;
    if (req.maybe_dropped && host_stopped[req.host])
      fail($sformatf("R after HOST_DOWN for %s", req.describe()));

    // decode errors
    if (req.dec.kind != DEC_OK) begin
      bit ok = 0;
      if (req.dec.kind inside {DEC_DECERR, DEC_EITHER}) ok |= beats_all(req, RESP_DECERR, 1);
      if (req.dec.kind inside {DEC_BURST, DEC_EITHER}) ok |= beats_all(req, RESP_SLVERR, 1);
      if (!ok)
        fail($sformatf(
             "expected a decode error with zero data for %s, got resp %p", req.describe(), req.rresp
             ));
      expect_host_log(req, EVT_DECODE, 0);
      finish_req(req, OUT_DECODE);
      return;
    end
    if (req.dec.lx >= model.fmap_entries) begin
      if (!beats_all(req, RESP_SLVERR, 1))
        fail($sformatf(
             "expected SLVERR with zero data (lx %0d beyond the map) for %s, got %p",
             req.dec.lx,
             req.describe(),
             req.rresp
             ));
      expect_host_log(req, EVT_ISOLATION, 0);
      finish_req(req, OUT_ISOLATION);
      return;
    end

    // through the map
    model.possible(req.host, req.dec.lx, req.t_acc, now, versions);
    foreach (versions[v]) begin
      if (!version_allows(versions[v], 0)) begin
        isolation_possible = 1;
        continue;
      end
      if (try_claim(req, versions[v], claims)) begin
        foreach (claims[c]) begin
          int required = required_version(claims[c].dev_line, req.t_issue);
          longint order_key = host_line_key(req.host, claims[c].dev_line);
          string late = version_late(versions[v], int'(versions[v].entry.dx), claims[c].t_addr);
          if (late != "") fail($sformatf("%s: %s", req.describe(), late));
          if (claims[c].ver < required)
            fail($sformatf(
                 "%s read version %0d of device line 0x%0h, a write of version %0d had its B before the read was issued",
                 req.describe(),
                 claims[c].ver,
                 claims[c].dev_line,
                 required
                 ));
          foreach (rd_order_seq[order_key][o]) begin
            if ((rd_order_seq[order_key][o] < req.seq && rd_order_ver[order_key][o] > claims[c].ver) ||
                (rd_order_seq[order_key][o] > req.seq && rd_order_ver[order_key][o] < claims[c].ver))
              fail($sformatf(
                   "%s: reads of one host to device line 0x%0h out of AR order",
                   req.describe(),
                   claims[c].dev_line
                   ));
          end
          rd_order_seq[order_key].push_back(req.seq);
          rd_order_ver[order_key].push_back(claims[c].ver);
          if (rd_order_seq[order_key].size() > 16) begin
            void'(rd_order_seq[order_key].pop_front());
            void'(rd_order_ver[order_key].pop_front());
          end
          claim(claims[c], req);
          if (claim_depth > 0) begin
            host_claims[claims[c].dev_line].push_back(claims[c]);
            if (host_claims[claims[c].dev_line].size() > claim_depth)
              void'(host_claims[claims[c].dev_line].pop_front());
          end
          if (claims[c].poison) tally("read.poison");
          if (claims[c].err) tally("read.memory_error");
          if (claims[c].poison || claims[c].err) poison_seen++;
        end
        foreach (req.ruser[b]) begin
          if (b == 0 || req.ruser[b] != req.ruser[0]) check_level(req, req.ruser[b], "RUSER");
        end
        if (expect_level >= 0) begin
          foreach (req.ruser[b])
          if (req.ruser[b] != expect_level)
            fail(
                $sformatf(
                "%s: RUSER %0d, expected load level %0d", req.describe(), req.ruser[b], expect_level
                ));
        end
        if (req.logged >= 0)
          fail($sformatf(
               "%s was logged as type %0d and answered from memory", req.describe(), req.logged));
        lines_read[req.host] += req.nlines;
        finish_req(req, OUT_MEMORY);
        return;
      end
    end
    if (isolation_possible && beats_all(req, RESP_SLVERR, 1)) begin
      expect_host_log(req, EVT_ISOLATION, 0);
      finish_req(req, OUT_ISOLATION);
      return;
    end
    begin
      string text = $sformatf(
          "read response matches no allowed outcome: %s, lx %0d, logical 0x%0h, resp %p",
          req.describe(),
          req.dec.lx,
          req.dec.logical,
          req.rresp
      );
      foreach (versions[v])
      text = {
        text,
        $sformatf(
            "\n  version valid %0d rw %0d dx 0x%0h from %0d..%0d to %0d..%0d",
            versions[v].entry.valid,
            versions[v].entry.rw,
            versions[v].entry.dx,
            versions[v].start_lo,
            versions[v].start_hi,
            versions[v].end_lo,
            versions[v].end_hi
        )
      };
      for (int i = 0; i < req.nlines; i++) begin
        foreach (versions[v]) begin
          addr_t dev;
          if (!versions[v].entry.valid) continue;
          dev = model.dev_line(versions[v].entry.dx, req.dec.logical, i);
          text = {
            text,
            $sformatf(
                "\n  line %0d device line 0x%0h: %0d unclaimed memory reads",
                i,
                dev,
                unclaimed.exists(
                    dev
                ) ? unclaimed[dev].size() : 0
            )
          };
        end
      end
      foreach (req.rdata[b])
      text = {
        text, $sformatf("\n  beat %0d resp %0d data %0h", b, req.rresp[b], req.rdata[b][63:0])
      };
      fail(text);
    end
  endfunction

  function void b_resp(int h, int bid, int resp, int user);
    clm_tb_req req;
    clm_tb_version versions[$];
    longint k = host_id_key(h, bid);
    bit isolation_possible = 0;
    bit any_hit = 0;
    if (!wr_q.exists(k) || wr_q[k].size() == 0)
      fail($sformatf("host %0d: B with id %0d and no write outstanding", h, bid));
    req = wr_q[k].pop_front();
    req.t_resp = now;
    req.bresp = resp;
    writes_done[h]++;
    if (req.maybe_dropped && host_stopped[h])
      fail($sformatf("B after HOST_DOWN for %s", req.describe()));
    foreach (req.line_hit[i]) any_hit |= req.line_hit[i];

    if (req.dec.kind != DEC_OK) begin
      bit ok = ((req.dec.kind inside {DEC_DECERR, DEC_EITHER}) && resp == RESP_DECERR) ||
          ((req.dec.kind inside {DEC_BURST, DEC_EITHER}) && resp == RESP_SLVERR);
      if (!ok || user != 0)
        fail($sformatf(
             "expected a decode error for %s, got BRESP %0d BUSER %0d", req.describe(), resp, user
             ));
      expect_host_log(req, EVT_DECODE, 0);
      finish_req(req, OUT_DECODE);
      return;
    end
    if (req.dec.lx >= model.fmap_entries) begin
      if (resp != RESP_SLVERR || user != 0)
        fail($sformatf(
             "expected SLVERR (lx %0d beyond the map) for %s, got %0d",
             req.dec.lx,
             req.describe(),
             resp
             ));
      expect_host_log(req, EVT_ISOLATION, 0);
      finish_req(req, OUT_ISOLATION);
      return;
    end

    model.possible(h, req.dec.lx, req.t_acc, now, versions);
    if (resp == RESP_OKAY) begin
      foreach (versions[v]) begin
        bit all = 1;
        if (!version_allows(versions[v], 1)) continue;
        for (int i = 0; i < req.nlines; i++) begin
          if (!req.line_hit[i] || req.line_hit_time[i] >= now ||
              req.line_hit_dev[i] != model.dev_line(
                  versions[v].entry.dx, req.dec.logical, i
              ))
            all = 0;
        end
        if (all) begin
          for (int i = 0; i < req.nlines; i++) begin
            addr_t dev = req.line_hit_dev[i];
            bver_time[dev].push_back(now);
            bver_value[dev].push_back(version[dev]);
            if (bver_time[dev].size() > 8) begin
              void'(bver_time[dev].pop_front());
              void'(bver_value[dev].pop_front());
            end
          end
          check_level(req, user, "BUSER");
          if (expect_level >= 0 && user != expect_level)
            fail($sformatf(
                 "%s: BUSER %0d, expected load level %0d", req.describe(), user, expect_level));
          if (req.logged >= 0)
            fail($sformatf("%s was logged as type %0d and answered OKAY", req.describe(), req.logged
                 ));
          lines_written[h] += req.nlines;
          finish_req(req, OUT_MEMORY);
          return;
        end
      end
      begin
        string text = $sformatf(
            "B OKAY for %s before every line was accepted at memory through an allowed entry",
            req.describe()
        );
        for (int i = 0; i < req.nlines; i++)
        text = {
          text,
          $sformatf(
              "\n  line %0d hit %0d at %0d device line 0x%0h",
              i,
              req.line_hit[i],
              req.line_hit_time[i],
              req.line_hit_dev[i]
          )
        };
        foreach (versions[v])
        text = {
          text,
          $sformatf(
              "\n  version valid %0d rw %0d dx 0x%0h -> line0 0x%0h",
              versions[v].entry.valid,
              versions[v].entry.rw,
              versions[v].entry.dx,
              model.dev_line(
                  versions[v].entry.dx, req.dec.logical, 0
              )
          )
        };
        fail(text);
      end
    end
    foreach (versions[v]) if (!version_allows(versions[v], 1)) isolation_possible = 1;
    if (resp == RESP_SLVERR && isolation_possible && !any_hit && user == 0) begin
      expect_host_log(req, EVT_ISOLATION, 0);
      finish_req(req, OUT_ISOLATION);
      return;
    end
    fail($sformatf(
         "write response %0d (BUSER %0d) matches no allowed outcome for %s (isolation possible %0d, lines at memory %0d)",
         resp,
         user,
         req.describe(),
         isolation_possible,
         any_hit
         ));
  endfunction

  // memory events

  // a release ends a holding at its completion, so t_late may name an earlier memory read
  function int read_candidates(addr_t dev, longint t, clm_tb_req skip, longint t_late = -1,
                               int skip_host = -1);
    int dx = int'(dev >> (model.ext_log - 6));
    int count = 0;
    clm_tb_version versions[$];
    if (!model.dx_holders.exists(dx)) return 0;
    foreach (model.dx_holders[dx][k]) begin
      longint key = model.dx_holders[dx][k];
      if (!pending.exists(key)) continue;
      foreach (pending[key][r]) begin
        clm_tb_req req = pending[key][r];
        bit hit = 0;
        if (req.write || req.done || req == skip || req.host == skip_host || req.t_acc >= t)
          continue;
        model.possible(req.host, req.dec.lx, req.t_acc, t, versions);
        foreach (versions[v]) begin
          if (!version_allows(versions[v], 0) || versions[v].entry.dx != dx) continue;
          if (version_late(versions[v], dx, (t_late >= 0) ? t_late : t) != "") continue;
          for (int i = 0; i < req.nlines; i++)
          if (model.dev_line(versions[v].entry.dx, req.dec.logical, i) == dev) hit = 1;
        end
        if (hit) count++;
      end
    end
    return count;
  endfunction

  // a line issued at its memory port
  function void port_issued(clm_tb_mem_event ev);
    addr_t dev_addr = ev.dev_line << 6;
    at_memory[ev.port].add(now, 1);
    issued[ev.port]++;
    if (model.chan_port(dev_addr) != ev.port || (model.chan_local(dev_addr) >> 6) != ev.local_line)
      fail($sformatf(
           "port %0d: local line 0x%0h is not in the range of the channel interleave",
           ev.port,
           ev.local_line
           ));
  endfunction

  function clm_tb_mem_event mem_read(int port, addr_t local_line, line_t data, bit poison, bit err,
                                     longint t_valid, bit stale);
    clm_tb_mem_event ev = new();
    ev.port = port;
    ev.local_line = local_line;
    ev.dev_line = model.chan_device(port, local_line << 6) >> 6;
    ev.data = data;
    ev.poison = poison;
    ev.err = err;
    ev.t_valid = t_valid;
    ev.t_addr = now;
    ev.stale = stale;
    ev.ver = version.exists(ev.dev_line) ? version[ev.dev_line] : 0;
    mem_reads++;
    if (stale) return ev;
    port_issued(ev);
    unclaimed[ev.dev_line].push_back(ev);
    begin
      longint t_first = now;
      int candidates;
      foreach (unclaimed[ev.dev_line][i])
      if (unclaimed[ev.dev_line][i].t_addr < t_first) t_first = unclaimed[ev.dev_line][i].t_addr;
      candidates = read_candidates(ev.dev_line, now, null, t_first);
      if (candidates + drop_count(ev.dev_line) < unclaimed[ev.dev_line].size())
        fail($sformatf(
             "port %0d read of local line 0x%0h (device line 0x%0h, dx 0x%0h): %0d unclaimed reads and only %0d host reads holding the extent and %0d dropped read lines",
             port,
             local_line,
             ev.dev_line,
             ev.dev_line >> (model.ext_log - 6),
             unclaimed[ev.dev_line].size(),
             candidates,
             drop_count(
                 ev.dev_line
             )
             ));
    end
    return ev;
  endfunction

  function void mem_read_done(clm_tb_mem_event ev);
    ev.t_done = now;
    if (ev.stale) return;
    at_memory[ev.port].add(now, -1);
    if (ev.poison || ev.err)
      ev.log = expect_log(
          ev.poison ? EVT_POISON : EVT_MEM_ERROR,
          ev.req != null ? ev.req.host : -1,
          ev.port,
          -1,
          ev.local_line << 6,
          now,
          now + LOG_SLACK,
          num_hosts + 2 * ev.port,
          0
      );
  endfunction

  function clm_tb_op zero_fill_op(int dx, longint t);
    foreach (model.ops[i]) begin
      clm_tb_op op = model.ops[i];
      if (op.kind == OPK_RELEASE && op.owner && op.dx == dx && op.t_cmd <= t && op.t_done < 0)
        return op;
    end
    return null;
  endfunction

  function clm_tb_mem_event mem_write(int port, addr_t local_line, strb_t strb, line_t data,
                                      longint t_valid, longint t_addr, bit stale);
    clm_tb_mem_event ev = new();
    int dx;
    clm_tb_version versions[$];
    ev.port = port;
    ev.write = 1;
    ev.local_line = local_line;
    ev.dev_line = model.chan_device(port, local_line << 6) >> 6;
    ev.data = data;
    ev.strb = strb;
    ev.t_valid = t_valid;
    ev.t_addr = t_addr;
    ev.t_data = now;
    ev.stale = stale;
    mem_writes++;
    version[ev.dev_line] = (version.exists(ev.dev_line) ? version[ev.dev_line] : 0) + 1;
    ev.ver = version[ev.dev_line];
    if (stale) return ev;
    port_issued(ev);
    dx = int'(ev.dev_line >> (model.ext_log - 6));

    // zero-fill
    if (strb == '1 && (data & clm_tb_strb_mask(strb)) == '0) begin
      clm_tb_op op = zero_fill_op(dx, now);
      if (op != null) begin
        op.zero_writes++;
        if (op.t_zero_first < 0) op.t_zero_first = now;
        op.t_zero_written = now;
        ev.op = op;
        ev.pass = (op.zero_writes <= op.lines) ? 1 : 2;
        zero_writes++;
        return ev;
      end
    end

    // host writes
    if (model.dx_holders.exists(dx)) begin
      foreach (model.dx_holders[dx][k]) begin
        longint key = model.dx_holders[dx][k];
        if (!pending.exists(key)) continue;
        foreach (pending[key][r]) begin
          clm_tb_req req = pending[key][r];
          if (!req.write || req.done || req.t_acc >= now) continue;
          model.possible(req.host, req.dec.lx, req.t_acc, now, versions);
          foreach (versions[v]) begin
            if (!version_allows(versions[v], 1) || versions[v].entry.dx != dx) continue;
            for (int i = 0; i < req.nlines; i++) begin
              string  late;
              longint order_key;
              if (req.line_hit[i]) continue;
              if (model.dev_line(versions[v].entry.dx, req.dec.logical, i) != ev.dev_line) continue;
              if (req.line_strb[i] != strb) continue;
              if (((req.line_data[i] ^ data) & clm_tb_strb_mask(strb)) != '0) continue;
              late = version_late(versions[v], dx, now);
              if (late != "") fail($sformatf("%s: %s", req.describe(), late));
              order_key = host_line_key(req.host, ev.dev_line);
              if (last_wseq.exists(order_key) && last_wseq[order_key] > req.seq)
                fail($sformatf(
                     "%s reached device line 0x%0h after a later write of the same host",
                     req.describe(),
                     ev.dev_line
                     ));
              last_wseq[order_key] = req.seq;
              req.line_hit[i] = 1;
              req.line_hit_time[i] = now;
              req.line_hit_dev[i] = ev.dev_line;
              ev.req = req;
              ev.line = i;
              req.mem_events.push_back(ev);
              host_writes[ev.dev_line].push_back(ev);
              if (host_writes[ev.dev_line].size() > 16) void'(host_writes[ev.dev_line].pop_front());
              return ev;
            end
          end
        end
      end
    end
    fail($sformatf(
         "port %0d write of local line 0x%0h (device line 0x%0h, dx 0x%0h, strobes %h) matches no write of a host holding the extent with RW, nor a zero-fill",
         port,
         local_line,
         ev.dev_line,
         dx,
         strb
         ));
    return ev;
  endfunction

  function void mem_write_done(clm_tb_mem_event ev, int resp);
    ev.t_done = now;
    ev.resp   = resp;
    if (ev.stale) return;
    at_memory[ev.port].add(now, -1);
    if (ev.op != null) ev.op.t_zero_last = now;
    if (ev.req != null && ev.req.done) level_free(ev.req, ev.line, 1);
    if (ev.op != null && resp != RESP_OKAY) begin
      if (ev.pass == 1) ev.op.zero_errors_first++;
      else ev.op.zero_errors_second++;
    end
    if (resp != RESP_OKAY) tally(ev.op != null ? "zero_fill.error" : "write.memory_error");
    if (resp != RESP_OKAY)
      ev.log = expect_log(
          EVT_MEM_ERROR,
          (ev.req != null) ? ev.req.host : -1,
          ev.port,
          -1,
          ev.local_line << 6,
          now,
          now + LOG_SLACK,
          num_hosts + 2 * ev.port + 1,
          0
      );
  endfunction

  // host-down and completions

  function void clear_down_window(int only = -1);
    for (int h = 0; h < MAX_HOSTS; h++) begin
      if (only >= 0 && h != only) continue;
      down_cmd[h] = null;
      t_down_shown[h] = -1;
      t_stop_seen[h] = -1;
      if (only >= 0) continue;
      last_r[h] = -1;
      last_b[h] = -1;
      last_ready[h] = -1;
      last_valid[h] = -1;
    end
  endfunction

  // first and last cycle in which the port of host h can stop, NEVER while unknown
  function longint stop_lo(int h);
    return (down_cmd[h] == null) ? NEVER : clm_tb_later(down_cmd[h].t_lo, DOWN_STOP_CYCLES);
  endfunction

  function longint stop_hi(int h);
    return (down_cmd[h] == null) ? NEVER : clm_tb_later(down_cmd[h].t_hi, DOWN_STOP_CYCLES);
  endfunction

  function bit may_stop(int h);
    return host_going_down[h] && now >= stop_lo(h);
  endfunction

  // the port of a host going down is stopped from the last cycle its stop can come in
  function void stop_due(int h);
    if (!host_going_down[h] || host_stopped[h] || now < stop_hi(h)) return;
    host_stopped[h] = 1;
    tally(down_cmd[h].exact() ? "host_down.stop_exact" : "host_down.stop_bounded");
  endfunction

  // a command was taken into the queue in cycle t_write; opens is set for a HOST_DOWN of a host
  // that is up
  function void command_taken(clm_tb_cmd_t cmd, int tag, longint t_write, bit opens);
    clm_tb_exec_cmd c = exec.push(cmd, tag, t_write, opens ? ST_OK : -1);
    int h = c.host;
    last_cmd = c;
    if (opens) down_cmd[h] = c;
    if (c.opcode == OP_SET_QOS && h < MAX_HOSTS) begin
      uncap_cmd[h]  = null;
      uncap_seen[h] = -1;
      if (cmd.arg[2][15:0] != 0) ever_capped[h] = 1;
      else if (ever_capped[h]) uncap_cmd[h] = c;
    end
    exec_changed();
  endfunction

  // the oldest response was read in cycle t_shown and popped now
  function void response_popped(int status, longint t_shown);
    string error;
    clm_tb_exec_cmd c = exec.pop(status, t_shown, now, error);
    if (error != "") fail(error);
    if (c != null && c.opcode == OP_HOST_DOWN && c.host < MAX_HOSTS && c == down_cmd[c.host]) begin
      bit waited = c.exact() && c.t_lo > c.t_write + 1;
      if (c.exact()) tally("host_down.exact");
      if (waited && (c.t_pop_ahead < 0 || c.t_lo > c.t_pop_ahead + 1))
        tally("host_down.queued_exact");
      if (waited && c.t_lo == c.t_pop_ahead + 1) tally("host_down.after_full_fifo");
    end
    if (c != null && c.opcode == OP_SET_QOS && c.host < MAX_HOSTS && c == uncap_cmd[c.host]) begin
      if (status == ST_OK) begin
        if (uncap_seen[c.host] >= 0)
          fail($sformatf(
               "host %0d: %s at cycle %0d, after a cap of 0 took effect at cycle %0d",
               c.host,
               uncap_what[c.host],
               uncap_seen[c.host],
               clm_tb_later(
                   c.t_hi, QOS_APPLY_CYCLES
               )
               ));
        ever_capped[c.host] = 0;
        tally("qos.cap_zero_ready");
      end
      uncap_cmd[c.host] = null;
    end
    exec_changed();
  endfunction

  // a completion record read in cycle t
  function void completion_read(int tag, int opcode, longint t);
    exec.completion(tag, opcode, t);
    exec_changed();
  endfunction

  // Tighter bounds on a stop are checked against what the port did before they were known: no
  // sign of a stop before the first cycle it can come in, and no ready or valid from the last.
  function void exec_changed();
    for (int h = 0; h < num_hosts; h++) begin
      string  what[4] = '{"ready", "R", "B", "RVALID or BVALID"};
      longint last[4] = '{last_ready[h], last_r[h], last_b[h], last_valid[h]};
      if (!host_going_down[h] || down_cmd[h] == null) continue;
      if (t_stop_seen[h] >= 0 && t_stop_seen[h] < stop_lo(h))
        fail($sformatf(
             "host %0d: the port stopped at cycle %0d, its HOST_DOWN stops it from cycle %0d",
             h,
             t_stop_seen[h],
             stop_lo(
                 h
             )
             ));
      foreach (last[i])
      if (last[i] >= stop_hi(h))
        fail($sformatf(
             "host %0d: %s at cycle %0d, its HOST_DOWN stops the port from cycle %0d",
             h,
             what[i],
             last[i],
             stop_hi(
                 h
             )
             ));
    end
  endfunction

  // STATUS read in the current cycle, its response level against the executor's cycles
  function void status_read(bit [31:0] value);
    int lo;
    int hi;
    int level = int'(value[11:8]);
    exec.response_level(now, lo, hi);
    if (level < lo || level > hi)
      fail($sformatf(
           "STATUS 0x%0h: %0d responses in the fifo, the executor's cycles give %0d to %0d",
           value,
           level,
           lo,
           hi
           ));
    if (lo == hi && exec.queue.size() > 0) tally("command.level_exact");
  endfunction

  // An input register with at most one request that has not been answered has room, so its
  // ready must be high unless the host is capped, down or coming up. Low ready in the window of
  // a HOST_DOWN is its stop.
  function void ready_check(int h, bit arready, bit awready);
    int reads = 0;
    int writes = 0;
    bit uncapping = 0;
    string what;
    if (!ready_rule || host_stopped[h] || host_coming_up[h]) return;
    if (ever_capped[h]) begin
      if (uncap_cmd[h] == null || now < clm_tb_later(uncap_cmd[h].t_hi, QOS_APPLY_CYCLES)) return;
      uncapping = 1;
    end
    if (!arready) reads = open_count(h, rd_q);
    if (!awready) writes = open_count(h, wr_q);
    if (!arready && reads <= 1) what = $sformatf("ARREADY low with %0d reads open", reads);
    else if (!awready && writes <= 1) what = $sformatf("AWREADY low with %0d writes open", writes);
    else return;
    if (may_stop(h)) begin
      port_stopped(h, what);
      tally("host_down.stop_seen_ready");
    end else if (uncapping) begin
      // the SET_QOS may still be refused, so the sign is kept until its status is read
      if (uncap_seen[h] < 0) begin
        uncap_seen[h] = now;
        uncap_what[h] = what;
      end
    end else begin
      fail($sformatf("host %0d: %s, so its input register has room", h, what));
    end
  endfunction

  // a held R or B withdrawn, or a burst cut short: the port has stopped and nothing may follow
  function void port_stopped(int h, string what);
    if (verbose) $display("%0d host %0d stopped: %s", now, h, what);
    t_stop_seen[h]  = now;
    host_stopped[h] = 1;
    tally("host_down.stop_seen");
  endfunction

  // The response or completion of HOST_DOWN was shown at cycle t_shown, so the port had stopped
  // by then. Whatever the port did after that cycle is checked here, because it came before the
  // testbench read the record.
  function void host_down_started(int h, longint t_shown);
    string  what[3] = '{"R", "B", "ready high"};
    longint last[3] = '{last_r[h], last_b[h], last_ready[h]};
    foreach (last[i])
    if (last[i] > t_shown)
      fail($sformatf(
           "host %0d: %s at cycle %0d, after HOST_DOWN had started (shown at cycle %0d)",
           h,
           what[i],
           last[i],
           t_shown
           ));
    if (t_down_shown[h] < 0 || t_shown < t_down_shown[h]) t_down_shown[h] = t_shown;
    host_stopped[h] = 1;
    foreach (rd_q[k]) foreach (rd_q[k][i]) if (rd_q[k][i].host == h) rd_q[k][i].maybe_dropped = 1;
    foreach (wr_q[k]) foreach (wr_q[k][i]) if (wr_q[k][i].host == h) wr_q[k][i].maybe_dropped = 1;
  endfunction

  // a HOST_DOWN refused while the host was up must leave its port running
  function void host_down_refused(int h);
    if (t_stop_seen[h] >= 0)
      fail($sformatf(
           "host %0d: the port stopped at cycle %0d, and its HOST_DOWN was refused",
           h,
           t_stop_seen[h]
           ));
    host_going_down[h] = 0;
    host_stopped[h] = 0;
    clear_down_window(h);
  endfunction

  // distinct device lines that line i of a dropped read may use
  function void drop_line_devs(clm_tb_drop_read drop, int i, ref addr_t devs[$]);
    devs.delete();
    foreach (drop.versions[v]) begin
      addr_t dev = model.dev_line(drop.versions[v].entry.dx, drop.req.dec.logical, i);
      bit known = 0;
      foreach (devs[d]) if (devs[d] == dev) known = 1;
      if (!known) devs.push_back(dev);
    end
  endfunction

  function void drop_index(clm_tb_drop_read drop, int delta);
    addr_t devs[$];
    for (int i = 0; i < drop.req.nlines; i++) begin
      drop_line_devs(drop, i, devs);
      foreach (devs[d]) begin
        drop_lines_on[devs[d]] = (drop_lines_on.exists(devs[d]) ? drop_lines_on[devs[d]] : 0) +
            delta;
        if (drop_lines_on[devs[d]] <= 0) drop_lines_on.delete(devs[d]);
      end
    end
  endfunction

  function void drop_req(clm_tb_req req, longint t_complete,
                         ref clm_tb_mem_event outstanding_events[$]);
    clm_tb_version versions[$];
    longint t_stop = (t_down_shown[req.host] >= 0) ? t_down_shown[req.host] : now;
    if (t_stop_seen[req.host] >= 0 && t_stop_seen[req.host] < t_stop)
      t_stop = t_stop_seen[req.host];
    if (stop_hi(req.host) < t_stop) t_stop = stop_hi(req.host);
    if (!req.maybe_dropped)
      fail($sformatf("%s was accepted after HOST_DOWN and never answered", req.describe()));
    if (req.dec.kind != DEC_OK) expect_host_log(req, EVT_DECODE, 1);
    else if (req.dec.lx >= model.fmap_entries) expect_host_log(req, EVT_ISOLATION, 1);
    else begin
      model.possible(req.host, req.dec.lx, req.t_acc, now, versions);
      foreach (versions[v]) begin
        if (!version_allows(versions[v], req.write)) begin
          expect_host_log(req, EVT_ISOLATION, 1);
          break;
        end
      end
      if (!req.write) begin
        clm_tb_drop_read drop = new();
        drop.req = req;
        drop.t_complete = t_complete;
        drop.t_stop = t_stop;

        // a line reaches memory only through a lookup made before the port stopped
        model.possible(req.host, req.dec.lx, req.t_acc, t_stop, versions);
        foreach (versions[v])
        if (version_allows(versions[v], 0)) drop.versions.push_back(versions[v]);

        // every admitted line of the host completed at memory before the completion
        for (int i = 0; i < req.nlines; i++) begin
          addr_t devs[$];
          drop_line_devs(drop, i, devs);
          foreach (devs[d]) begin
            addr_t dev = devs[d];
            if (!unclaimed.exists(dev)) continue;
            foreach (unclaimed[dev][e]) begin
              clm_tb_mem_event ev = unclaimed[dev][e];
              if (ev.t_addr <= req.t_acc || ev.t_done >= 0) continue;
              if (read_candidates(dev, now, req, -1, req.host) == 0)
                outstanding_events.push_back(ev);
            end
          end
        end
        if (drop.versions.size() > 0) begin
          drop_reads.push_back(drop);
          drop_index(drop, 1);
        end
      end else begin
        foreach (req.line_hit[i]) if (req.line_hit[i]) lines_written[req.host]++;
      end
    end
    req.done = 1;
    req.outcome = OUT_DROPPED;
    tally("host_down.request_dropped");
    outstanding[req.host]--;
    unpend(req);
    level_settle(req);
  endfunction

  // dropped read lines that may still own a memory read of a device line
  function int drop_count(addr_t dev);
    return drop_lines_on.exists(dev) ? drop_lines_on[dev] : 0;
  endfunction

  // A pending read may still claim a memory read of the device line, so a dropped read on it
  // waits. The answer is kept for one settling pass.
  function bit dev_contended(addr_t dev, ref bit known[addr_t]);
    longint t_last = -1;
    if (known.exists(dev)) return known[dev];
    known[dev] = 0;
    if (!unclaimed.exists(dev) || unclaimed[dev].size() == 0) return 0;
    foreach (unclaimed[dev][e])
    if (unclaimed[dev][e].t_addr > t_last) t_last = unclaimed[dev][e].t_addr;
    known[dev] = (read_candidates(dev, t_last, null) > 0);
    return known[dev];
  endfunction

  // Accesses to a line reach memory in admission order. A dropped read was admitted, if at all,
  // before its host's later reads of the line and before every request taken at a host port
  // after the stop, whose lines are admitted later still.
  function bit drop_follows(clm_tb_drop_read drop, clm_tb_req other);
    if (other.host == drop.req.host && !other.write && other.seq > drop.req.seq) return 1;
    return other.t_acc > drop.t_stop + ADMIT_TAIL;
  endfunction

  // memory accesses of host requests to a device line, reads ahead of writes
  function void line_accesses(addr_t dev, ref clm_tb_mem_event accesses[$]);
    accesses.delete();
    if (host_claims.exists(dev)) accesses = host_claims[dev];
    if (host_writes.exists(dev)) accesses = {accesses, host_writes[dev]};
  endfunction

  // The first access to the device line, issued by cycle t_last, of a request that the dropped
  // read comes before. Access ev is left out. A stale write was dropped by a block reset.
  function clm_tb_mem_event later_access(clm_tb_drop_read drop, addr_t dev, longint t_last,
                                         clm_tb_mem_event ev);
    clm_tb_mem_event accesses[$];
    line_accesses(dev, accesses);
    foreach (accesses[a]) begin
      clm_tb_mem_event other = accesses[a];
      if (other == ev || other.req == null || other.stale) continue;
      if (drop_follows(drop, other.req) && other.t_addr <= t_last) return other;
    end
    return null;
  endfunction

  // why memory read ev cannot be the dropped read's, or "" when it can
  function string drop_order(clm_tb_drop_read drop, clm_tb_mem_event ev);
    clm_tb_mem_event other = later_access(drop, ev.dev_line, ev.t_addr, ev);
    string kind = "read";
    if (other == null) return "";
    // a ternary of the two literals is sized to "write" and would print " read"
    if (other.write) kind = "write";
    return $sformatf("after the %s at %0d of %s", kind, other.t_addr, other.req.describe());
  endfunction

  // The earliest memory read of a device line that a dropped read could have issued through entry
  // v: after its AR handshake, complete at memory by the completion of HOST_DOWN, not after the
  // release that ended v, and in admission order.
  function clm_tb_mem_event drop_event(clm_tb_drop_read drop, clm_tb_version v, addr_t dev,
                                       output string refused);
    refused = "";
    if (!unclaimed.exists(dev)) return null;
    foreach (unclaimed[dev][e]) begin
      clm_tb_mem_event ev = unclaimed[dev][e];
      string order;
      if (ev.t_addr <= drop.req.t_acc || ev.t_done < 0 || ev.t_done > drop.t_complete) continue;
      if (version_late(v, int'(v.entry.dx), ev.t_addr) != "") continue;
      order = drop_order(drop, ev);
      if (order != "") begin
        if (refused == "") refused = $sformatf("read at %0d refused, %s", ev.t_addr, order);
        continue;
      end
      return ev;
    end
    return null;
  endfunction

  // A host read with equal data may have claimed the memory read that a dropped line needs. It is
  // given up when the host read could have taken an unclaimed read of the same version instead.
  function clm_tb_mem_event reclaim(clm_tb_drop_read drop, clm_tb_version v, addr_t dev,
                                    output clm_tb_mem_event spare);
    spare = null;
    if (!host_claims.exists(dev) || !unclaimed.exists(dev)) return null;
    foreach (host_claims[dev][c]) begin
      clm_tb_mem_event taken = host_claims[dev][c];
      clm_tb_req other = taken.req;
      if (other == null || !other.done || other.outcome != OUT_MEMORY) continue;
      if (taken.poison || taken.err) continue;
      if (taken.t_addr <= drop.req.t_acc || taken.t_done > drop.t_complete) continue;
      if (version_late(v, int'(v.entry.dx), taken.t_addr) != "") continue;
      if (drop_order(drop, taken) != "") continue;
      foreach (unclaimed[dev][u]) begin
        clm_tb_mem_event candidate = unclaimed[dev][u];
        if (candidate.poison || candidate.err || candidate.ver != taken.ver) continue;
        if (candidate.t_addr <= other.t_acc || candidate.t_done < 0) continue;
        if (candidate.t_done >= other.t_resp) continue;
        if (drop_follows(drop, other) && candidate.t_addr <= taken.t_addr) continue;
        spare = candidate;
        return taken;
      end
    end
    return null;
  endfunction

  function void give_up(clm_tb_mem_event taken, clm_tb_mem_event spare);
    clm_tb_req other = taken.req;
    foreach (other.mem_events[e]) if (other.mem_events[e] == taken) other.mem_events[e] = spare;
    foreach (host_claims[taken.dev_line][c])
    if (host_claims[taken.dev_line][c] == taken) host_claims[taken.dev_line][c] = spare;
    foreach (unclaimed[spare.dev_line][u]) begin
      if (unclaimed[spare.dev_line][u] == spare) begin
        unclaimed[spare.dev_line].delete(u);
        break;
      end
    end
    spare.claimed = 1;
    spare.req = other;
    taken.req = null;
    tally("host_down.read_reclaimed");
  endfunction

  // A piece is admitted whole, so a dropped read takes one memory read on every line of a piece
  // or none. Of the entries its lookup may have read, the one that places the most lines is used.
  function void settle_drop(clm_tb_drop_read drop);
    clm_tb_req req = drop.req;
    clm_tb_mem_event best[$];
    clm_tb_mem_event best_spare[$];
    int best_lines = 0;
    string note = $sformatf("dropped %s, completion read at %0d:", req.describe(), drop.t_complete);
    foreach (drop.versions[v]) begin
      clm_tb_mem_event found[$];
      clm_tb_mem_event spare[$];
      int port[$];
      bit [MAX_PORTS-1:0] short = '0;
      int lines = 0;
      note = {note, $sformatf(" dx 0x%0h", drop.versions[v].entry.dx)};
      for (int i = 0; i < req.nlines; i++) begin
        addr_t dev = model.dev_line(drop.versions[v].entry.dx, req.dec.logical, i);
        clm_tb_mem_event extra = null;
        string refused;
        clm_tb_mem_event ev = drop_event(drop, drop.versions[v], dev, refused);
        if (ev == null) ev = reclaim(drop, drop.versions[v], dev, extra);
        found.push_back(ev);
        spare.push_back(extra);
        port.push_back(model.chan_port(dev << 6));
        if (found[i] == null) short[port[i]] = 1;
        note = {
          note,
          $sformatf(
              " (line %0d device line 0x%0h port %0d: %s)",
              i,
              dev,
              port[i],
              (ev == null) ? ((refused != "") ? refused : "no read") : $sformatf(
                  "read at %0d%s", ev.t_addr, (extra != null) ? " held by a host read" : ""
              )
          )
        };
      end
      for (int i = 0; i < req.nlines; i++) begin
        if (short[port[i]]) found[i] = null;
        else lines++;
      end
      if (lines > best_lines) begin
        best_lines = lines;
        best = found;
        best_spare = spare;
      end
    end
    for (int i = 0; i < req.nlines; i++) begin
      addr_t devs[$];
      drop_line_devs(drop, i, devs);
      foreach (devs[d]) begin
        if (drop_notes[devs[d]].size() >= 4) void'(drop_notes[devs[d]].pop_front());
        drop_notes[devs[d]].push_back(note);
      end
    end
    foreach (best[i]) begin
      if (best[i] == null) continue;
      if (best_spare[i] != null) give_up(best[i], best_spare[i]);
      if (best[i].log != null) best[i].log.optional = 1;
      if (later_access(drop, best[i].dev_line, TIME_MAX, null) != null)
        tally("host_down.read_ordered");
      claim(best[i], req);
      tally("host_down.read_absorbed");
    end
    if (best_lines == 0) tally("host_down.read_never_admitted");
  endfunction

  function bit drop_before(clm_tb_drop_read a, clm_tb_drop_read b);
    if (a.t_complete != b.t_complete) return a.t_complete < b.t_complete;
    if (a.req.host != b.req.host) return a.req.host < b.req.host;
    return a.req.seq < b.req.seq;
  endfunction

  // Dropped reads settle once no pending read can claim a memory read of their device lines, and
  // those that share a device line with a waiting one wait too. They settle in completion order
  // and, within a host, in AR order, so the reads of one host to a line go in admission order.
  function void settle_all_drops();
    bit contended[addr_t];
    bit blocked[addr_t];
    bit ready[$];
    clm_tb_drop_read settle[$];
    clm_tb_drop_read waiting[$];
    addr_t touched[$];
    if (drop_reads.size() == 0) return;
    foreach (drop_reads[r]) begin
      bit free = 1;
      for (int i = 0; i < drop_reads[r].req.nlines && free; i++) begin
        addr_t devs[$];
        drop_line_devs(drop_reads[r], i, devs);
        foreach (devs[d]) if (dev_contended(devs[d], contended)) free = 0;
      end
      ready.push_back(free);
      if (free) continue;
      for (int i = 0; i < drop_reads[r].req.nlines; i++) begin
        addr_t devs[$];
        drop_line_devs(drop_reads[r], i, devs);
        foreach (devs[d]) blocked[devs[d]] = 1;
      end
    end
    foreach (drop_reads[r]) begin
      bit free = ready[r];
      for (int i = 0; i < drop_reads[r].req.nlines && free; i++) begin
        addr_t devs[$];
        drop_line_devs(drop_reads[r], i, devs);
        foreach (devs[d]) if (blocked.exists(devs[d])) free = 0;
      end
      if (free) settle.push_back(drop_reads[r]);
      else waiting.push_back(drop_reads[r]);
    end
    if (settle.size() == 0) return;
    drop_reads = waiting;
    for (int r = 1; r < settle.size(); r++) begin
      clm_tb_drop_read drop = settle[r];
      int j = r;
      while (j > 0 && drop_before(
          drop, settle[j-1]
      )) begin
        settle[j] = settle[j-1];
        j--;
      end
      settle[j] = drop;
    end
    foreach (settle[r]) begin
      drop_index(settle[r], -1);
      for (int i = 0; i < settle[r].req.nlines; i++) begin
        addr_t devs[$];
        drop_line_devs(settle[r], i, devs);
        foreach (devs[d]) touched.push_back(devs[d]);
      end
    end
    foreach (settle[r]) settle_drop(settle[r]);
    foreach (touched[d]) orphan_check(touched[d]);
  endfunction

  // a completed memory read that no pending read and no dropped read can claim came from nowhere
  function void orphan_check(addr_t dev);
    if (drop_count(dev) > 0 || !unclaimed.exists(dev)) return;
    foreach (unclaimed[dev][e]) begin
      clm_tb_mem_event ev = unclaimed[dev][e];
      string text;
      if (ev.t_done < 0 || read_candidates(dev, ev.t_addr, null) > 0) continue;
      text = $sformatf(
          "port %0d read of local line 0x%0h (device line 0x%0h) at cycle %0d: no host read can claim it, and no dropped read could have issued it",
          ev.port,
          ev.local_line,
          dev,
          ev.t_addr
      );
      if (drop_notes.exists(dev))
        foreach (drop_notes[dev][n]) text = {text, "\n  ", drop_notes[dev][n]};
      fail(text);
    end
  endfunction

  function void drop_host_requests(int h, longint t_complete, ref clm_tb_req queues[longint][$],
                                   ref clm_tb_mem_event left[$]);
    foreach (queues[k]) begin
      for (int i = queues[k].size() - 1; i >= 0; i--) begin
        if (queues[k][i].host != h) continue;
        drop_req(queues[k][i], t_complete, left);
        queues[k].delete(i);
      end
    end
  endfunction

  // returns the memory events of host h still outstanding at memory, which is a failure
  function void host_down_done(int h, longint t_complete, ref clm_tb_mem_event left[$]);
    left.delete();
    drop_host_requests(h, t_complete, rd_q, left);
    drop_host_requests(h, t_complete, wr_q, left);
    r_cur[h] = null;
    settle_all_drops();
  endfunction

  // log entries

  function void log_entry(bit [31:0] word[4]);
    int kind = int'(word[0][1:0]);
    int h = int'(word[0][7:4]);
    int port = int'(word[0][10:8]);
    int id = int'(word[0][23:16]);
    addr_t addr = {12'b0, word[2][19:0], word[1]};
    longint ts = longint'(word[3]);
    longint t_event = ts + t_reset_release;
    int source;
    clm_tb_log_exp best = null;
    log_read++;
    foreach (log_exp[i]) begin
      clm_tb_log_exp e = log_exp[i];
      if (e.matched || e.kind != kind || e.addr != addr) continue;
      if (kind inside {EVT_DECODE, EVT_ISOLATION}) begin
        if (e.host != h || e.id != id || port != 0) continue;
      end else begin
        if (e.port != port || (e.host >= 0 && e.host != h)) continue;
      end
      if (t_event < e.t_lo - 2 || t_event > e.t_hi + 2) continue;
      if (best == null || e.t_lo < best.t_lo) best = e;
    end
    if (best == null && kind inside {EVT_DECODE, EVT_ISOLATION})
      best = early_host_event(kind, h, id, addr, t_event);
    if (best == null) begin
      string text = $sformatf(
          "log entry type %0d host %0d port %0d id %0d addr 0x%0h timestamp %0d (cycle %0d) matches no expected event",
          kind,
          h,
          port,
          id,
          addr,
          ts,
          t_event
      );
      foreach (log_exp[i])
      if (!log_exp[i].matched) text = {text, "\n  expected ", log_exp[i].describe()};
      fail(text);
    end
    best.matched = 1;
    log_matched++;
    source = (kind inside {EVT_DECODE, EVT_ISOLATION}) ? h : best.source;
    if (ts < last_log_ts || (ts == last_log_ts && source <= last_log_source))
      fail($sformatf(
           "log entry %s (timestamp %0d, source %0d) out of order after timestamp %0d source %0d",
           best.describe(),
           ts,
           source,
           last_log_ts,
           last_log_source
           ));
    if (ts == last_log_ts) begin
      log_same_cycle++;
      tally("log.same_cycle");
    end
    tally($sformatf("log.type%0d", kind));
    last_log_ts = ts;
    last_log_source = source;
  endfunction

  // a host event logged before its request was answered
  function clm_tb_log_exp early_host_event(int kind, int h, int id, addr_t addr, longint t_event);
    longint k = host_id_key(h, id);
    clm_tb_req reqs[$];
    if (rd_q.exists(k)) foreach (rd_q[k][i]) reqs.push_back(rd_q[k][i]);
    if (wr_q.exists(k)) foreach (wr_q[k][i]) reqs.push_back(wr_q[k][i]);
    foreach (reqs[i]) begin
      clm_tb_req req = reqs[i];
      clm_tb_version versions[$];
      bit possible = 0;
      if (req.done || req.logged >= 0 || (req.addr & ((64'd1 << HOST_ADDR_BITS) - 1)) != addr)
        continue;
      if (t_event < req.t_acc - 2 || t_event > now + 2) continue;
      if (kind == EVT_DECODE) begin
        possible = (req.dec.kind != DEC_OK);
      end else if (req.dec.kind == DEC_OK) begin
        if (req.dec.lx >= model.fmap_entries) begin
          possible = 1;
        end else begin
          model.possible(req.host, req.dec.lx, req.t_acc, now, versions);
          foreach (versions[v]) if (!version_allows(versions[v], req.write)) possible = 1;
        end
      end
      if (!possible) continue;
      req.logged = kind;
      return expect_log(kind, h, 0, id, addr, req.t_acc, now, h, 0);
    end
    return null;
  endfunction

  // every log event accounted for once the log is drained: matched or counted lost
  function void log_account(longint lost);
    int required = 0, optional = 0, matched = 0;
    foreach (log_exp[i]) begin
      if (log_exp[i].optional) optional++;
      else required++;
      if (log_exp[i].matched) matched++;
    end
    if (lost > 0) tally("log.lost");
    if (matched + lost < required || matched + lost > required + optional) begin
      string text = $sformatf(
          "log accounting: %0d entries matched, %0d lost, %0d events expected and %0d optional",
          matched,
          lost,
          required,
          optional
      );
      foreach (log_exp[i])
      if (!log_exp[i].matched && !log_exp[i].optional)
        text = {text, "\n  missing ", log_exp[i].describe()};
      fail(text);
    end
  endfunction

  function int outstanding_total();
    int total = 0;
    for (int h = 0; h < num_hosts; h++) total += outstanding[h];
    return total;
  endfunction

  // nothing left in flight and no memory read without its host read
  function void report_cover();
    foreach (cover_count[name]) $display("cover %s %0d", name, cover_count[name]);
  endfunction

  function void final_check();
    settle_all_drops();
    foreach (drop_reads[r]) fail($sformatf("dropped %s still waits", drop_reads[r].req.describe()));
    foreach (rd_q[k])
    foreach (rd_q[k][i]) fail($sformatf("no response for %s", rd_q[k][i].describe()));
    foreach (wr_q[k])
    foreach (wr_q[k][i]) fail($sformatf("no response for %s", wr_q[k][i].describe()));
    foreach (unclaimed[d])
    foreach (unclaimed[d][i])
    if (!unclaimed[d][i].stale)
      fail($sformatf(
           "memory read of device line 0x%0h at port %0d (cycle %0d) reached no host",
           d,
           unclaimed[d][i].port,
           unclaimed[d][i].t_addr
           ));
  endfunction
endclass
