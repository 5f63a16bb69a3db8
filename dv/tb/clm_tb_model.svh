typedef struct {
  bit enable;
  int unsigned base;
  int unsigned size;
  int unsigned ways;
  int unsigned gran_log;
  int unsigned pos;
  addr_t lbase;
} clm_tb_window_t;

typedef struct {
  bit valid;
  bit rw;
  bit owner;
  int unsigned dx;
} clm_tb_entry_t;

// decode outcomes
localparam int DEC_OK = 0;
localparam int DEC_DECERR = 1;
localparam int DEC_BURST = 2;
localparam int DEC_EITHER = 3;

typedef struct {
  int kind;
  int win;
  addr_t logical;
  addr_t lx;
  addr_t first_line;
  int nlines;
} clm_tb_decode_t;

// ownership states
localparam int OWN_FREE = 0;
localparam int OWN_OWNED = 1;
localparam int OWN_RELEASING = 2;

// slow operations
localparam int OPK_RELEASE = 0;
localparam int OPK_HOST_DOWN = 1;

// host states
localparam int HOST_UP = 0;
localparam int HOST_GOING_DOWN = 1;
localparam int HOST_DOWN = 2;

localparam longint TIME_MAX = 64'h3FFF_FFFF_FFFF_FFFF;

class clm_tb_op;
  int kind;
  int host;
  int lx;
  int dx;
  bit owner;
  int tag;
  bit provisional;
  longint t_cmd;
  longint t_resp;
  longint t_done = -1;
  bit implied_done;
  bit expect_zero_fail;

  // zero-fill accounting, writes counted in memory order
  int lines;
  int zero_writes;
  int zero_errors_first;
  int zero_errors_second;
  longint t_zero_first = -1;
  longint t_zero_written = -1;
  longint t_zero_last = -1;
endclass

// one value of a forward map entry and the windows in which it started and ended
class clm_tb_version;
  clm_tb_entry_t entry;
  longint start_lo;
  longint start_hi;
  longint end_lo = TIME_MAX;
  longint end_hi = TIME_MAX;
  clm_tb_op ender;
  bit provisional;
endclass

typedef struct {
  int opcode;
  bit [31:0] arg[4];
} clm_tb_cmd_t;

class clm_tb_proposal;
  longint key;
  clm_tb_version version;
  clm_tb_version prev;
  clm_tb_op op;
endclass

// load-level thresholds and the window in which they took effect
typedef struct {
  longint t_lo;
  longint t_hi;
  int level[3];
} clm_tb_levels_t;

class clm_tb_model;
  int num_hosts;
  int num_ports;
  int dev_aw;
  int fmap_entries;
  int own_entries;

  // configuration
  int ext_log;
  int chan_p;
  int chan_g;
  bit chan_fold;
  clm_tb_window_t win[MAX_HOSTS][WINDOWS];
  int weight[MAX_HOSTS];
  int cap[MAX_HOSTS];
  int quota[MAX_HOSTS];
  int zero_share;
  int level[3];
  clm_tb_levels_t level_history[$];

  // maps
  clm_tb_version fmap[longint][$];
  int own_state[int];
  int own_owner[int];
  bit [MAX_HOSTS-1:0] own_sharers[int];
  longint dx_holders[int][$];
  int host_state[MAX_HOSTS];
  clm_tb_op ops[$];
  clm_tb_op fills[$];
  clm_tb_version initial_version;

  function new(int num_hosts, int num_ports, int dev_aw, int fmap_entries, int own_entries);
    this.num_hosts = num_hosts;
    this.num_ports = num_ports;
    this.dev_aw = dev_aw;
    this.fmap_entries = fmap_entries;
    this.own_entries = own_entries;
    initial_version = new();
    initial_version.start_lo = 0;
    initial_version.start_hi = 0;
    reset();
  endfunction

  function void reset();
    ext_log = 16;
    chan_p = clm_tb_log2(num_ports);
    chan_g = 8;
    chan_fold = 0;
    for (int h = 0; h < MAX_HOSTS; h++) begin
      for (int w = 0; w < WINDOWS; w++) win[h][w] = '{default: 0};
      weight[h] = 1;
      cap[h] = 0;
      quota[h] = 64;
      host_state[h] = HOST_UP;
    end
    zero_share = 32;
    level = '{32, 64, 96};
    level_history.delete();
    level_history.push_back('{t_lo: 0, t_hi: 0, level: level});
    fmap.delete();
    own_state.delete();
    own_owner.delete();
    own_sharers.delete();
    dx_holders.delete();
    ops.delete();
    fills.delete();
    proposals.delete();
    proposal_op = null;
  endfunction

  // channel interleave

  function int chan_port(addr_t dev);
    addr_t mask = (64'd1 << chan_p) - 1;
    addr_t select = (dev >> chan_g) & mask;
    if (chan_fold) select ^= (dev >> (chan_g + chan_p)) & mask;
    return int'(select);
  endfunction

  function addr_t chan_local(addr_t dev);
    return ((dev >> (chan_g + chan_p)) << chan_g) | (dev & ((64'd1 << chan_g) - 1));
  endfunction

  function addr_t chan_device(int port, addr_t local_addr);
    addr_t mask = (64'd1 << chan_p) - 1;
    addr_t high = local_addr >> chan_g;
    addr_t select = addr_t'(port);
    if (chan_fold) select ^= high & mask;
    return (high << (chan_g + chan_p)) | (select << chan_g) | (local_addr & ((64'd1 << chan_g) - 1));
  endfunction

  // windows and shares

  function void ways_split(int unsigned ways, output int unsigned m, output int unsigned k);
    m = (ways % 3 == 0) ? 3 : 1;
    k = clm_tb_log2(ways / m);
  endfunction

  function addr_t share(clm_tb_window_t w);
    addr_t size_bytes = addr_t'(w.size) << 28;
    addr_t gran = 64'd1 << w.gran_log;
    addr_t stripe = addr_t'(w.ways) * gran;
    addr_t full = size_bytes / stripe;
    addr_t rest = size_bytes % stripe;
    addr_t extra = 0;
    if (rest > addr_t'(w.pos) * gran) extra = rest - addr_t'(w.pos) * gran;
    if (extra > gran) extra = gran;
    if (w.ways == 1) return size_bytes;
    return full * gran + extra;
  endfunction

  function void update_bases(int h);
    addr_t sum = 0;
    addr_t extent = 64'd1 << ext_log;
    for (int w = 0; w < WINDOWS; w++) begin
      if (!win[h][w].enable) continue;
      win[h][w].lbase = sum;
      sum += (share(win[h][w]) + extent - 1) & ~(extent - 1);
    end
  endfunction

  function int window_hit(int h, addr_t addr);
    addr_t unit = addr >> 28;
    for (int w = 0; w < WINDOWS; w++) begin
      if (win[h][w].enable && unit >= addr_t'(win[h][w].base) &&
          unit < addr_t'(win[h][w].base) + addr_t'(win[h][w].size))
        return w;
    end
    return -1;
  endfunction

  // host address of a logical address through window w, -1 when the window does not cover it
  function addr_t host_addr(int h, int w, addr_t logical);
    clm_tb_window_t window = win[h][w];
    addr_t offset;
    addr_t gran = 64'd1 << window.gran_log;
    int unsigned m, k;
    if (!window.enable || logical < window.lbase || logical >= window.lbase + share(window))
      return '1;
    offset = logical - window.lbase;
    if (window.ways == 1) return (addr_t'(window.base) << 28) + offset;
    ways_split(window.ways, m, k);
    begin
      addr_t chunk = offset >> window.gran_log;
      addr_t high = chunk * m + (window.pos >> k);
      addr_t column = (high << k) | addr_t'(window.pos & ((1 << k) - 1));
      return (addr_t'(window.base) << 28) + (column << window.gran_log) + (offset & (gran - 1));
    end
  endfunction

  // first and last byte of a burst, zero when the burst is illegal
  function bit burst_bytes(addr_t addr, int len, int size, int burst, output addr_t first,
                           output addr_t last);
    addr_t bytes = addr_t'(len + 1) << size;
    first = 0;
    last  = 0;
    if (burst != BURST_INCR && burst != BURST_WRAP) return 0;
    if (size > 6 || bytes > 256) return 0;
    if (burst == BURST_WRAP) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 0;
      if ((addr & ((64'd1 << size) - 1)) != 0) return 0;
      first = addr & ~(bytes - 1);
      last  = first + bytes - 1;
      return 1;
    end
    first = addr;
    last  = (addr & ~((64'd1 << size) - 1)) + bytes - 1;
    return (first >> 12) == (last >> 12);
  endfunction

  function clm_tb_decode_t decode(int h, addr_t addr, int len, int size, int burst);
    clm_tb_decode_t result;
    addr_t first, last, offset_first, offset_last, local_offset;
    bit burst_ok;
    int w;
    result   = '{default: 0};
    burst_ok = burst_bytes(addr, len, size, burst, first, last);
    if (!burst_ok) begin
      first = addr;
      last  = (size <= 6) ? (addr & ~((64'd1 << size) - 1)) + (addr_t'(len + 1) << size) - 1 : addr;
    end
    w = window_hit(h, addr);
    result.kind = DEC_OK;
    if (w < 0) begin
      result.kind = DEC_DECERR;
    end else begin
      result.win = w;
      result.first_line = first & ~addr_t'(63);
      result.nlines = int'((last >> 6) - (first >> 6) + 1);
      offset_first = result.first_line - (addr_t'(win[h][w].base) << 28);
      offset_last = last - (addr_t'(win[h][w].base) << 28);
      if (win[h][w].ways == 1) begin
        local_offset = offset_first;
      end else begin
        int unsigned m, k;
        addr_t chunk = offset_first >> win[h][w].gran_log;
        addr_t position;
        ways_split(win[h][w].ways, m, k);
        position = ((((chunk >> k) % m) << k) | (chunk & ((64'd1 << k) - 1)));
        if ((offset_last >> win[h][w].gran_log) != chunk || position != addr_t'(win[h][w].pos))
          result.kind = DEC_DECERR;
        local_offset = (((chunk >> k) / m) << win[h][w].gran_log) |
            (offset_first & ((64'd1 << win[h][w].gran_log) - 1));
      end
    end

    // which of a burst error and a decode error wins is not specified, so both are allowed
    if (!burst_ok) begin
      result.kind = (result.kind == DEC_DECERR) ? DEC_EITHER : DEC_BURST;
      return result;
    end
    if (result.kind != DEC_OK) return result;
    result.logical = win[h][w].lbase + local_offset;
    result.lx = result.logical >> ext_log;
    return result;
  endfunction

  // device line of line i of a request through entry dx
  function addr_t dev_line(int unsigned dx, addr_t logical, int i);
    addr_t extent_mask = (64'd1 << ext_log) - 1;
    return (((addr_t'(dx) << ext_log) | (logical & extent_mask)) >> 6) + addr_t'(i);
  endfunction

  function int dx_limit();
    longint limit = longint'(64'd1 << (dev_aw - ext_log));
    return (limit < own_entries) ? int'(limit) : own_entries;
  endfunction

  // forward map history

  function longint key(int h, int lx);
    return longint'(h) * 65536 + longint'(lx);
  endfunction

  function clm_tb_entry_t entry(int h, int lx);
    longint k = key(h, lx);
    if (!fmap.exists(k)) return '{default: 0};
    for (int i = fmap[k].size() - 1; i >= 0; i--)
    if (!fmap[k][i].provisional) return fmap[k][i].entry;
    return '{default: 0};
  endfunction

  // a map entry that was never written starts with an invalid version from cycle 0
  function void start_history(longint k);
    clm_tb_version first;
    if (fmap.exists(k) && fmap[k].size() > 0) return;
    first = new();
    first.start_lo = 0;
    first.start_hi = 0;
    fmap[k].push_back(first);
  endfunction

  function void add_holder(int dx, longint k);
    foreach (dx_holders[dx][i]) if (dx_holders[dx][i] == k) return;
    dx_holders[dx].push_back(k);
  endfunction

  function void set_entry(int h, int lx, clm_tb_entry_t value, longint t_lo, longint t_hi,
                          clm_tb_op ender);
    longint k = key(h, lx);
    clm_tb_version version;
    start_history(k);
    fmap[k][$].end_lo = t_lo;
    fmap[k][$].end_hi = t_hi;
    fmap[k][$].ender = ender;
    version = new();
    version.entry = value;
    version.start_lo = t_lo;
    version.start_hi = t_hi;
    fmap[k].push_back(version);
    if (value.valid) add_holder(int'(value.dx), k);
  endfunction

  // the forward map change and the operation that a command in flight may make, by its tag
  clm_tb_proposal proposals[int];

  // operation of the latest proposal, for a test that follows it
  clm_tb_op proposal_op;

  function void propose(clm_tb_cmd_t cmd, longint t_lo, int tag);
    int h = int'(cmd.arg[0][3:0]);
    int lx = int'(cmd.arg[1][10:0]);
    int dx = int'(cmd.arg[2][13:0]);
    clm_tb_proposal p;
    clm_tb_entry_t value;
    proposal_op = null;

    // a proposal left under the same tag was never answered, as its command was refused
    settle_proposal(0, TIME_MAX, tag, TIME_MAX);
    p = new();
    if (cmd.opcode == OP_HOST_DOWN && h < num_hosts && host_state[h] == HOST_UP) begin
      p.op = new();
      p.op.kind = OPK_HOST_DOWN;
      p.op.host = h;
      p.op.lx = -1;
      p.op.dx = -1;
      p.op.tag = tag;
      p.op.t_cmd = t_lo;
      p.op.provisional = 1;
      ops.push_back(p.op);
      proposals[tag] = p;
      proposal_op = p.op;
      return;
    end
    if (!(cmd.opcode inside {OP_ADD_EXTENT, OP_SHARE_EXTENT, OP_RELEASE_EXTENT})) return;
    if (h >= num_hosts || lx >= fmap_entries) return;
    p.key = key(h, lx);
    if (cmd.opcode == OP_RELEASE_EXTENT) begin
      clm_tb_entry_t current = entry(h, lx);
      if (!current.valid) return;
      value = '{default: 0};
      p.op = new();
      p.op.kind = OPK_RELEASE;
      p.op.host = h;
      p.op.lx = lx;
      p.op.dx = int'(current.dx);
      p.op.owner = current.owner;
      p.op.t_cmd = t_lo;
      p.op.tag = tag;
      p.op.lines = int'((64'd1 << ext_log) / LINE_BYTES);
      p.op.provisional = 1;
      ops.push_back(p.op);
      if (p.op.owner) fills.push_back(p.op);
    end else begin
      if (entry(h, lx).valid) return;
      value = '{valid: 1, rw: cmd.arg[0][8], owner: cmd.opcode == OP_ADD_EXTENT, dx: dx};
    end
    start_history(p.key);
    p.prev = fmap[p.key][$];
    p.prev.end_lo = t_lo;
    p.prev.end_hi = TIME_MAX;
    p.prev.ender = p.op;
    p.version = new();
    p.version.entry = value;
    p.version.start_lo = t_lo;
    p.version.start_hi = TIME_MAX;
    p.version.provisional = 1;
    fmap[p.key].push_back(p.version);
    if (value.valid) add_holder(int'(value.dx), p.key);
    proposals[tag] = p;
    proposal_op = p.op;
  endfunction

  function bit has_version(int tag);
    return proposals.exists(tag) && proposals[tag].version != null;
  endfunction

  function clm_tb_op proposed_op(int tag);
    return proposals.exists(tag) ? proposals[tag].op : null;
  endfunction

  // The proposal of the given tag took effect by t_hi, or never did. A version dropped from the
  // middle of a history gives its end to the version ahead of it.
  function void settle_proposal(bit taken, longint t_hi, int tag, longint t_resp);
    clm_tb_proposal p;
    if (!proposals.exists(tag)) return;
    p = proposals[tag];
    proposals.delete(tag);
    if (taken) begin
      if (p.version != null) begin
        p.version.provisional = 0;
        p.version.start_hi = t_hi;
        p.prev.end_hi = t_hi;
      end
      // a completion may already have been read
      if (p.op != null) begin
        p.op.provisional = 0;
        p.op.t_resp = t_resp;
        if (p.op.t_done < 0) begin
          if (p.op.kind == OPK_RELEASE && p.op.owner) own_state[p.op.dx] = OWN_RELEASING;
          if (p.op.kind == OPK_HOST_DOWN) host_state[p.op.host] = HOST_GOING_DOWN;
        end
      end
      return;
    end
    if (p.version != null) drop_version(p.key, p.version);
    if (p.op != null) begin
      remove_op(p.op);
      foreach (fills[i]) begin
        if (fills[i] == p.op) begin
          fills.delete(i);
          break;
        end
      end
    end
  endfunction

  function void drop_version(longint k, clm_tb_version version);
    foreach (fmap[k][i]) begin
      if (fmap[k][i] != version) continue;
      if (i > 0) begin
        clm_tb_version ahead = fmap[k][i-1];
        ahead.end_lo = version.end_lo;
        ahead.end_hi = version.end_hi;
        ahead.ender  = version.ender;
        foreach (proposals[t]) if (proposals[t].prev == version) proposals[t].prev = ahead;
      end
      fmap[k].delete(i);
      return;
    end
  endfunction

  // versions a lookup between t_acc and t_end may have seen
  function void possible(int h, longint lx, longint t_acc, longint t_end,
                         ref clm_tb_version out[$]);
    longint k;
    out.delete();
    if (lx >= fmap_entries) return;
    k = key(h, int'(lx));
    if (!fmap.exists(k) || fmap[k].size() == 0) begin
      out.push_back(initial_version);
      return;
    end
    foreach (fmap[k][i]) begin
      if (fmap[k][i].end_hi < t_acc) continue;
      if (fmap[k][i].start_lo > t_end) continue;
      out.push_back(fmap[k][i]);
    end
  endfunction

  // ownership

  function int own_view(int dx, bit finished, output int owner, output bit [MAX_HOSTS-1:0] sharers);
    int state = own_state.exists(dx) ? own_state[dx] : OWN_FREE;
    owner   = own_owner.exists(dx) ? own_owner[dx] : -1;
    sharers = own_sharers.exists(dx) ? own_sharers[dx] : '0;
    if (finished) begin
      foreach (ops[i]) begin
        if (ops[i].kind != OPK_RELEASE || ops[i].dx != dx || ops[i].implied_done || ops[i].provisional)
          continue;
        if (ops[i].owner) state = ops[i].expect_zero_fail ? OWN_RELEASING : OWN_FREE;
        else sharers[ops[i].host] = 0;
      end
    end
    return state;
  endfunction

  function bit host_pending(int h, bit finished);
    if (finished) return 0;
    foreach (ops[i]) if (ops[i].host == h && !ops[i].implied_done && !ops[i].provisional) return 1;
    return 0;
  endfunction

  function bit dx_pending(int dx, bit finished);
    if (finished) return 0;
    foreach (ops[i])
    if (ops[i].kind == OPK_RELEASE && ops[i].dx == dx && !ops[i].implied_done && !ops[i].provisional)
      return 1;
    return 0;
  endfunction

  function int engine_count(bit finished);
    int count = 0;
    if (finished) return 0;
    foreach (ops[i])
    if (ops[i].kind == OPK_RELEASE && !ops[i].implied_done && !ops[i].provisional) count++;
    return count;
  endfunction

  function bit pool_empty(bit finished);
    int owner;
    bit [MAX_HOSTS-1:0] sharers;
    foreach (own_state[dx]) if (own_view(dx, finished, owner, sharers) != OWN_FREE) return 0;
    return 1;
  endfunction

  function bit host_maps(int h);
    foreach (fmap[k]) if (k / 65536 == h && entry(h, int'(k % 65536)).valid) return 1;
    return 0;
  endfunction

  function bit ways_legal(int unsigned ways);
    return ways inside {1, 2, 3, 4, 6, 8, 12, 16};
  endfunction

  // status of a command, with uncertain operations taken as pending or as finished
  function int eval(clm_tb_cmd_t cmd, bit finished);
    int h = int'(cmd.arg[0][3:0]);
    int lx = int'(cmd.arg[1][10:0]);
    int dx = int'(cmd.arg[2][13:0]);
    int owner;
    bit [MAX_HOSTS-1:0] sharers;
    int state;
    case (cmd.opcode)
      OP_SET_EXTENT_SIZE: begin
        int value = int'(cmd.arg[0][4:0]);
        if (value < 16 || value > 30) return ST_BAD_ARG;
        if (!pool_empty(finished)) return ST_NOT_EMPTY;
        for (int i = 0; i < num_hosts; i++)
        for (int w = 0; w < WINDOWS; w++) if (win[i][w].enable) return ST_NOT_EMPTY;
        return ST_OK;
      end
      OP_SET_CHANNEL: begin
        int p = int'(cmd.arg[0][1:0]);
        int g = int'(cmd.arg[0][7:4]);
        if ((1 << p) > num_ports || g < 8 || g > 12) return ST_BAD_ARG;
        if (!pool_empty(finished)) return ST_NOT_EMPTY;
        return ST_OK;
      end
      OP_SET_WINDOW: begin
        if (h >= num_hosts) return ST_BAD_ARG;
        if (cmd.arg[0][16]) begin
          longint base = longint'(cmd.arg[1][23:0]);
          longint size = longint'(cmd.arg[2][23:0]);
          int ways = int'(cmd.arg[3][4:0]);
          int gran = int'(cmd.arg[3][11:8]);
          int pos = int'(cmd.arg[3][19:16]);
          if (size == 0 || base + size > (64'd1 << 24) || !ways_legal(
                  ways
              ) || gran < 8 || gran > 14 || pos >= ways)
            return ST_BAD_ARG;
        end
        if (host_maps(h)) return ST_NOT_EMPTY;
        return ST_OK;
      end
      OP_ADD_EXTENT, OP_SHARE_EXTENT: begin
        if (h >= num_hosts || lx >= fmap_entries || dx >= dx_limit()) return ST_BAD_ARG;
        if (host_pending(h, finished) || dx_pending(dx, finished)) return ST_BUSY;
        if (entry(h, lx).valid) return ST_ALREADY;
        state = own_view(dx, finished, owner, sharers);
        if (cmd.opcode == OP_ADD_EXTENT) begin
          if (state != OWN_FREE) return ST_NOT_FREE;
          return ST_OK;
        end
        if (state != OWN_OWNED) return ST_NOT_OWNED;
        if (owner == h || sharers[h]) return ST_ALREADY;
        return ST_OK;
      end
      OP_RELEASE_EXTENT: begin
        clm_tb_entry_t value;
        if (h >= num_hosts || lx >= fmap_entries) return ST_BAD_ARG;
        if (host_pending(h, finished)) return ST_BUSY;
        value = entry(h, lx);
        if (!value.valid) return ST_NOT_MAPPED;
        if (dx_pending(int'(value.dx), finished)) return ST_BUSY;
        state = own_view(int'(value.dx), finished, owner, sharers);
        if (value.owner && sharers != 0) return ST_HAS_SHARERS;
        if (engine_count(finished) >= ENGINE_QUEUE_DEPTH) return ST_BUSY;
        return ST_OK;
      end
      OP_SET_QOS: begin
        int quota_value = int'(cmd.arg[3][6:0]);
        if (h >= num_hosts || cmd.arg[1][7:0] == 0 || quota_value < 5 || quota_value > 64)
          return ST_BAD_ARG;
        return ST_OK;
      end
      OP_SET_ZERO_SHARE: begin
        int value = int'(cmd.arg[0][8:0]);
        if (value < 1 || value > 256) return ST_BAD_ARG;
        return ST_OK;
      end
      OP_SET_LOAD_LEVELS: begin
        if (!(cmd.arg[0][9:0] <= cmd.arg[1][9:0] && cmd.arg[1][9:0] <= cmd.arg[2][9:0]))
          return ST_BAD_ARG;
        return ST_OK;
      end
      OP_HOST_DOWN: begin
        if (h >= num_hosts) return ST_BAD_ARG;
        if (host_state[h] != HOST_UP) return ST_ALREADY;
        return ST_OK;
      end
      OP_HOST_UP: begin
        if (h >= num_hosts) return ST_BAD_ARG;
        if ((host_state[h] == HOST_GOING_DOWN && !finished) || host_pending(h, finished))
          return ST_BUSY;
        if (host_state[h] == HOST_UP) return ST_ALREADY;
        return ST_OK;
      end
      OP_READ_LOG: return -1;
      default: return ST_BAD_OPCODE;
    endcase
  endfunction

  // statuses the block may return for the command of the given tag
  function void expect_status(clm_tb_cmd_t cmd, ref int allowed[$], input int tag = -1);
    int pending = eval(cmd, 0);
    int finished = eval(cmd, 1);
    int h = int'(cmd.arg[0][3:0]);
    clm_tb_op op = proposed_op(tag);
    allowed.delete();

    // A completion record is pushed only for an operation that started, so once the record of
    // this command has been read its response can only be OK. The model has applied the
    // completion by then, and would otherwise see the host down or the release finished.
    if (op != null && op.t_done >= 0) begin
      allowed.push_back(ST_OK);
      return;
    end
    allowed.push_back(pending);
    if (finished != pending) allowed.push_back(finished);
    // the general busy rule names every command that names a host, the command table does not
    if ((cmd.opcode == OP_SET_WINDOW || cmd.opcode == OP_SET_QOS) && h < num_hosts && host_pending(
            h, 0
        ) && pending != ST_BAD_ARG)
      allowed.push_back(ST_BUSY);
  endfunction

  function void finish_op(clm_tb_op op, int status);
    if (op.kind == OPK_RELEASE) begin
      if (op.owner) begin
        own_state[op.dx] = (status == ST_ZERO_FAIL) ? OWN_RELEASING : OWN_FREE;
        if (status != ST_ZERO_FAIL) own_owner.delete(op.dx);
      end else if (own_sharers.exists(op.dx)) begin
        own_sharers[op.dx][op.host] = 0;
      end
    end else begin
      host_state[op.host] = HOST_DOWN;
    end
  endfunction

  // effect of a command once its status is known; returns the operation it started, if any
  function clm_tb_op apply(clm_tb_cmd_t cmd, int status, int tag, longint t_lo, longint t_hi);
    int h = int'(cmd.arg[0][3:0]);
    int lx = int'(cmd.arg[1][10:0]);
    int dx = int'(cmd.arg[2][13:0]);
    clm_tb_op op;
    clm_tb_entry_t value;

    // a status only possible once an operation finished shows that it has
    if (status == eval(cmd, 1) && status != eval(cmd, 0)) begin
      for (int i = ops.size() - 1; i >= 0; i--) begin
        bit related = (ops[i].host == h);
        if (ops[i].kind == OPK_RELEASE) begin
          if (cmd.opcode inside {OP_ADD_EXTENT, OP_SHARE_EXTENT} && ops[i].dx == dx) related = 1;
          if (cmd.opcode inside {OP_SET_EXTENT_SIZE, OP_SET_CHANNEL} && ops[i].owner) related = 1;
          if (cmd.opcode == OP_RELEASE_EXTENT && entry(
                  h, lx
              ).valid && ops[i].dx == int'(entry(
                  h, lx
              ).dx))
            related = 1;
        end
        if (related && !ops[i].implied_done && !ops[i].provisional) begin
          ops[i].implied_done = 1;
          finish_op(ops[i], ops[i].expect_zero_fail ? ST_ZERO_FAIL : ST_OK);
        end
      end
    end
    if (status != ST_OK) begin
      settle_proposal(0, t_hi, tag, t_hi);
      return null;
    end

    case (cmd.opcode)
      OP_SET_EXTENT_SIZE: ext_log = int'(cmd.arg[0][4:0]);
      OP_SET_CHANNEL: begin
        chan_p = int'(cmd.arg[0][1:0]);
        chan_g = int'(cmd.arg[0][7:4]);
        chan_fold = cmd.arg[0][8];
      end
      OP_SET_WINDOW: begin
        int w = int'(cmd.arg[0][10:8]);
        win[h][w].enable = cmd.arg[0][16];
        if (cmd.arg[0][16]) begin
          win[h][w].base = cmd.arg[1][23:0];
          win[h][w].size = cmd.arg[2][23:0];
          win[h][w].ways = cmd.arg[3][4:0];
          win[h][w].gran_log = cmd.arg[3][11:8];
          win[h][w].pos = cmd.arg[3][19:16];
        end
        update_bases(h);
      end
      OP_ADD_EXTENT: begin
        own_state[dx] = OWN_OWNED;
        own_owner[dx] = h;
        own_sharers[dx] = '0;
        value = '{valid: 1, rw: cmd.arg[0][8], owner: 1, dx: dx};
        if (has_version(tag)) settle_proposal(1, t_hi, tag, t_hi);
        else set_entry(h, lx, value, t_lo, t_hi, null);
      end
      OP_SHARE_EXTENT: begin
        own_sharers[dx][h] = 1;
        value = '{valid: 1, rw: cmd.arg[0][8], owner: 0, dx: dx};
        if (has_version(tag)) settle_proposal(1, t_hi, tag, t_hi);
        else set_entry(h, lx, value, t_lo, t_hi, null);
      end
      OP_RELEASE_EXTENT: begin
        op = proposed_op(tag);
        if (has_version(tag) && op != null) begin
          settle_proposal(1, t_hi, tag, t_hi);
          return op;
        end
        value = entry(h, lx);
        op = new();
        op.kind = OPK_RELEASE;
        op.host = h;
        op.lx = lx;
        op.dx = int'(value.dx);
        op.owner = value.owner;
        op.tag = tag;
        op.t_cmd = t_lo;
        op.t_resp = t_hi;
        op.lines = int'((64'd1 << ext_log) / LINE_BYTES);
        set_entry(h, lx, '{default: 0}, t_lo, t_hi, op);
        if (op.owner) begin
          own_state[op.dx] = OWN_RELEASING;
          fills.push_back(op);
        end
        ops.push_back(op);
      end
      OP_SET_QOS: begin
        weight[h] = int'(cmd.arg[1][7:0]);
        cap[h] = int'(cmd.arg[2][15:0]);
        quota[h] = int'(cmd.arg[3][6:0]);
      end
      OP_SET_ZERO_SHARE: zero_share = int'(cmd.arg[0][8:0]);
      OP_SET_LOAD_LEVELS: begin
        level = '{int'(cmd.arg[0][9:0]), int'(cmd.arg[1][9:0]), int'(cmd.arg[2][9:0])};
        level_history.push_back('{t_lo: t_lo, t_hi: t_hi, level: level});
      end
      OP_HOST_DOWN: begin
        op = proposed_op(tag);
        if (op != null) begin
          settle_proposal(1, t_hi, tag, t_hi);
          return op;
        end
        op = new();
        op.kind = OPK_HOST_DOWN;
        op.host = h;
        op.lx = -1;
        op.dx = -1;
        op.tag = tag;
        op.t_cmd = t_lo;
        op.t_resp = t_hi;
        host_state[h] = HOST_GOING_DOWN;
        ops.push_back(op);
      end
      OP_HOST_UP: host_state[h] = HOST_UP;
      default: ;
    endcase
    return op;
  endfunction

  function clm_tb_op find_op(int tag);
    foreach (ops[i]) if (ops[i].tag == tag) return ops[i];
    return null;
  endfunction

  function void remove_op(clm_tb_op op);
    foreach (ops[i]) begin
      if (ops[i] == op) begin
        ops.delete(i);
        return;
      end
    end
  endfunction
endclass
