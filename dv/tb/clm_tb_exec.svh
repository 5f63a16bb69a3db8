// a cycle bound that is not known yet
localparam longint NEVER = 64'h0FFF_FFFF_FFFF_FFFF;

// executor cycles of a finished operation, at most (a sharer release)
localparam int FINISH_CYCLES_MAX = 6;

// windows counted by SET_WINDOW
localparam int EXEC_WINDOWS = 7;

function automatic longint clm_tb_later(longint t, longint cycles);
  return (t >= NEVER) ? NEVER : t + cycles;
endfunction

function automatic longint clm_tb_max(longint a, longint b);
  return (a > b) ? a : b;
endfunction

function automatic longint clm_tb_min(longint a, longint b);
  return (a < b) ? a : b;
endfunction

class clm_tb_exec_cmd;
  int opcode;
  int host;
  int tag;
  bit [31:0] arg[4];
  longint index;
  longint t_write;
  int status = -1;
  int cycles_lo;
  int cycles_hi;
  longint t_lo = NEVER;
  longint t_hi = NEVER;
  longint t_comp = -1;
  longint t_pop_ahead = -1;

  // its finished operation is counted in the free_hi of the last pop
  bit in_free_hi;

  function bit exact();
    return t_lo == t_hi && t_hi < NEVER;
  endfunction

  function bit may_finish();
    return opcode inside {OP_HOST_DOWN, OP_RELEASE_EXTENT} && status inside {-1, ST_OK};
  endfunction

  function int finish_cycles();
    return (opcode == OP_HOST_DOWN) ? 3 : FINISH_CYCLES_MAX;
  endfunction

  // its finished operation had left the executor by cycle t
  function bit finished_by(longint t);
    return t_comp >= 0 && t_comp + FINISH_CYCLES_MAX <= t;
  endfunction

  // first cycle in which the executor can take the next command, at the earliest and the latest
  function longint next_lo();
    return clm_tb_later(t_lo, cycles_lo);
  endfunction

  function longint next_hi();
    return clm_tb_later(t_hi, cycles_hi);
  endfunction

  // window of a SET_WINDOW and its ways after the update, 0 when disabled
  function int window();
    return int'(arg[0][10:8]);
  endfunction

  function int window_ways();
    return arg[0][16] ? int'(arg[3][4:0]) : 0;
  endfunction
endclass

// cycles a window adds to SET_WINDOW, by its ways
function automatic int clm_tb_window_cost(int ways);
  if (ways inside {1, 2, 4, 8, 16}) return 4;
  if (ways inside {3, 6, 12}) return 16;
  return 0;
endfunction

// The cycle in which the executor takes each command, bounded from both sides. The lower bound
// takes no finished operation. The upper bound takes every operation that may have finished ahead
// of the command, because the testbench sees a finished operation only when its completion record
// is read, and a command whose status is not read yet takes the cycles of every status it may get.
class clm_tb_exec;
  clm_tb_exec_cmd queue[$];
  clm_tb_exec_cmd started[$];
  longint pops[longint];
  longint count;
  longint popped;
  longint free_lo;
  longint free_hi;
  longint init_lo;
  longint init_hi;
  int ways[MAX_HOSTS][EXEC_WINDOWS];

  function void reset(longint t_release);
    queue.delete();
    started.delete();
    pops.delete();
    count   = 0;
    popped  = 0;
    free_lo = t_release;
    free_hi = t_release;
    init_lo = t_release;
    init_hi = NEVER;
    foreach (ways[h, w]) ways[h][w] = 0;
  endfunction

  function void init_seen(longint t);
    init_hi = t;
    update();
  endfunction

  // SET_WINDOW with OK, counted after its update. A SET_WINDOW ahead whose status is not read
  // yet may or may not change its window, so each window is counted at its dearest ways.
  function int window_cycles(clm_tb_exec_cmd c);
    int cycles = 21;
    for (int w = 0; w < EXEC_WINDOWS; w++) begin
      int cost = clm_tb_window_cost(ways[c.host][w]);
      if (w == c.window()) cost = clm_tb_window_cost(c.window_ways());
      else
        foreach (queue[j])
        if (queue[j].index < c.index && queue[j].opcode == OP_SET_WINDOW &&
            queue[j].host == c.host && queue[j].window() == w)
          cost = int'(clm_tb_max(cost, clm_tb_window_cost(queue[j].window_ways())));
      cycles += cost;
    end
    return cycles;
  endfunction

  // the only update of the window state, when a SET_WINDOW is answered OK
  function void window_set(clm_tb_exec_cmd c);
    if (c.opcode == OP_SET_WINDOW && c.status == ST_OK && c.window() < EXEC_WINDOWS)
      ways[c.host][c.window()] = c.window_ways();
  endfunction

  // cycles from taking the command to the next take, by status (-1 before it is read)
  function void table_cycles(clm_tb_exec_cmd c);
    int lo = 3;
    int hi = 3;
    case (c.opcode)
      OP_READ_LOG, OP_HOST_DOWN, OP_HOST_UP: begin
        if (c.status == ST_OK) lo = 4;
        if (c.status inside {-1, ST_OK}) hi = 4;
      end
      // only a release is BUSY after the first checks, and only a share is ALREADY from the
      // ownership entry
      OP_ADD_EXTENT, OP_SHARE_EXTENT, OP_RELEASE_EXTENT: begin
        case (c.status)
          ST_BAD_ARG: ;
          ST_BUSY: if (c.opcode == OP_RELEASE_EXTENT) hi = 12;
          ST_NOT_MAPPED: begin
            lo = 8;
            hi = 8;
          end
          ST_ALREADY: begin
            lo = 8;
            hi = (c.opcode == OP_SHARE_EXTENT) ? 12 : 8;
          end
          ST_NOT_FREE, ST_NOT_OWNED, ST_HAS_SHARERS: begin
            lo = 12;
            hi = 12;
          end
          ST_OK: begin
            lo = 13;
            hi = 13;
          end
          default: hi = 13;
        endcase
      end
      OP_SET_WINDOW: begin
        if (c.status inside {-1, ST_OK}) hi = window_cycles(c);
        if (c.status == ST_OK) lo = hi;
      end
      default: ;
    endcase
    c.cycles_lo = lo;
    c.cycles_hi = hi;
  endfunction

  // Finished operations that may be taken ahead of command i. One whose record was read six
  // cycles or more before cycle t had left the executor by then.
  function int finish_slack(int i, longint t);
    int slack = 0;
    foreach (started[s]) if (!started[s].finished_by(t)) slack += started[s].finish_cycles();
    for (int j = 0; j < i; j++)
    if (queue[j].may_finish() && !queue[j].finished_by(t)) slack += queue[j].finish_cycles();
    return slack;
  endfunction

  // A pop in cycle P leaves room from cycle P + 1, as the CMD write of cycle A reaches the
  // executor in cycle A + 1. Of two upper bounds the smaller is taken, and a command keeps the
  // smallest it has had. One adds at each command the finished operations that may still be taken
  // ahead of it. The other adds them once to the takes without them, as work put in ahead delays
  // each later take by at most its cycles. It starts from free_hi less the operations that free_hi
  // counts and that may still be taken, so that each of them is added once.
  function void update();
    longint lo = free_lo;
    longint hi = free_hi;
    longint plain = free_hi;
    foreach (started[s])
    if (plain < NEVER && started[s].in_free_hi && !started[s].finished_by(free_lo))
      plain -= started[s].finish_cycles();
    foreach (queue[i]) begin
      clm_tb_exec_cmd c = queue[i];
      longint ready = clm_tb_max(c.t_write + 1, init_hi);
      longint base_lo = clm_tb_max(clm_tb_max(c.t_write + 1, lo), init_lo);
      longint base_hi;
      longint base_plain;
      longint ahead = c.index - RESP_FIFO_DEPTH;
      if (ahead >= 0 && !pops.exists(ahead)) begin
        base_lo = NEVER;
        ready   = NEVER;
      end else if (ahead >= 0) begin
        c.t_pop_ahead = pops[ahead];
        base_lo = clm_tb_max(base_lo, pops[ahead] + 1);
        ready = clm_tb_max(ready, pops[ahead] + 1);
      end
      base_hi = clm_tb_max(ready, hi);
      base_plain = clm_tb_max(ready, plain);
      table_cycles(c);
      c.t_lo = base_lo;
      c.t_hi = clm_tb_min(c.t_hi, clm_tb_later(base_hi, finish_slack(i, base_lo)));
      c.t_hi = clm_tb_min(c.t_hi, clm_tb_later(base_plain, finish_slack(i, free_lo)));
      if (c.t_lo > c.t_hi)
        clm_tb_fail($sformatf(
                    "executor bounds of opcode 0x%02h tag %0d cross, cycles %0d to %0d",
                    c.opcode,
                    c.tag,
                    c.t_lo,
                    c.t_hi
                    ));
      lo = c.next_lo();
      hi = c.next_hi();
      plain = clm_tb_later(base_plain, c.cycles_hi);
    end
  endfunction

  // a HOST_DOWN of a host that is up can only be answered OK, so it is timed as OK from the start
  function clm_tb_exec_cmd push(clm_tb_cmd_t cmd, int tag, longint t_write, int status);
    clm_tb_exec_cmd c = new();
    c.opcode = cmd.opcode & 'hFF;
    c.host = int'(cmd.arg[0][3:0]);
    c.tag = tag;
    c.arg = cmd.arg;
    c.index = count++;
    c.t_write = t_write;
    c.status = status;
    queue.push_back(c);
    update();
    return c;
  endfunction

  // the oldest response, read in cycle t_shown and popped in cycle t_pop
  function clm_tb_exec_cmd pop(int status, longint t_shown, longint t_pop, output string error);
    clm_tb_exec_cmd c;
    error = "";
    if (queue.size() == 0) begin
      error = "a response was popped with no command written";
      return null;
    end
    c = queue.pop_front();
    c.status = status;
    table_cycles(c);
    window_set(c);
    if (c.next_lo() > t_shown)
      error = $sformatf(
          "response of opcode 0x%02h tag %0d read in cycle %0d, before cycle %0d when it can be in the fifo",
          c.opcode,
          c.tag,
          t_shown,
          c.next_lo()
      );
    free_lo = c.next_lo();
    free_hi = c.next_hi();

    // a response read too early is reported as such, not as crossed bounds of the next command
    if (error == "" && free_hi > t_shown) free_hi = t_shown;

    // The upper bound of the command counts each operation started ahead of it that had not left
    // by its earliest take, whether that operation was taken before the command or is taken after
    // it. A free_hi cut to the read cycle counts none of them.
    foreach (started[s])
    started[s].in_free_hi = free_hi == c.next_hi() && !started[s].finished_by(c.t_lo);
    pops[popped] = t_pop;
    pops.delete(popped - 2 * RESP_FIFO_DEPTH);
    popped++;
    if (c.may_finish()) started.push_back(c);
    for (int s = started.size() - 1; s >= 0; s--)
    if (started[s].finished_by(free_lo)) started.delete(s);
    update();
    return c;
  endfunction

  // A completion record read in cycle t. The executor takes a finished operation only once the
  // command that started it has left, so the record cannot be read before that command's next take.
  function void completion(int tag, int opcode, longint t);
    clm_tb_exec_cmd candidates[$] = {started, queue};
    foreach (candidates[i]) begin
      if (candidates[i].tag != tag || candidates[i].opcode != opcode || candidates[i].t_comp >= 0)
        continue;
      if (candidates[i].next_lo() > t)
        clm_tb_fail($sformatf(
                    "cycle %0d: completion record of opcode 0x%02h tag %0d read before cycle %0d when its command can leave the executor",
                    t,
                    opcode,
                    tag,
                    candidates[i].next_lo()
                    ));
      candidates[i].t_comp = t;
      break;
    end
    update();
  endfunction

  // responses in the fifo in cycle t, at least and at most
  function void response_level(longint t, output int lo, output int hi);
    lo = 0;
    hi = 0;
    foreach (queue[i]) begin
      if (queue[i].t_write >= t) break;
      if (queue[i].next_hi() <= t) lo++;
      if (queue[i].next_lo() <= t) hi++;
    end
  endfunction
endclass
