// executor rows timed by the stop of an idle host that keeps its link
class clm_tb_test_exec_cycles extends clm_tb_test_host_down_cycles;
  clm_tb_cmd_t cmds[$];
  clm_tb_exec_cmd entries[$];
  longint times[$];
  int tags[$];
  int expected[$];
  clm_tb_op proposals[$];

  function new(clm_tb_env env);
    super.new(env);
  endfunction

  // one command of a sequence, written without waiting for its response
  task automatic step(int opcode, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                      bit [31:0] arg3, int status);
    clm_tb_cmd_t c;
    clm_tb_exec_cmd entry;
    longint t_lo;
    int tag;
    int h = int'(arg0[3:0]);
    if (opcode == OP_HOST_UP) begin
      sb.host_stopped[h] = 0;
      sb.host_going_down[h] = 0;
      sb.host_coming_up[h] = 1;
    end
    push_only(opcode, arg0, arg1, arg2, arg3, c, tag, t_lo, entry);
    proposals.push_back((opcode == OP_HOST_DOWN) ? model.proposal_op : null);
    cmds.push_back(c);
    entries.push_back(entry);
    times.push_back(t_lo);
    tags.push_back(tag);
    expected.push_back(status);
  endtask

  // Every response is settled, so the executor's bounds hold no unread status. The first command
  // finds the executor idle, and with queued set every later one waits in the queue.
  task automatic settle_steps(string what, bit queued = 1);
    foreach (cmds[i]) begin
      clm_tb_resp_t resp;
      fm.wait_resp(tags[i], resp);
      fm.settle(cmds[i], tags[i], times[i], resp, expected[i]);
    end
    check(entries[0].exact() && entries[0].t_lo == entries[0].t_write + 1, $sformatf(
          "%s: the first command is taken in cycles %0d to %0d, written in cycle %0d",
          what,
          entries[0].t_lo,
          entries[0].t_hi,
          entries[0].t_write
          ));
    for (int i = 1; i < entries.size() && queued; i++)
      check(entries[i].t_lo > entries[i].t_write + 1, $sformatf(
            "%s: command %0d was not queued behind the one ahead", what, i));
  endtask

  function void clear_steps();
    cmds.delete();
    entries.delete();
    times.delete();
    tags.delete();
    expected.delete();
    proposals.delete();
  endfunction

  // The lower bound of T must be the sum of the rows, and the stop of host h is seen at its ready
  // outputs, which stay high up to the cycle before. The stop pins the take.
  function void check_stop(int h, clm_tb_exec_cmd down, longint rows_sum, longint take,
                           string what);
    check(down.t_lo == rows_sum, $sformatf(
          "%s: HOST_DOWN is taken from cycle %0d, the table gives %0d", what, down.t_lo, rows_sum));
    check(sb.last_ready[h] == take + DOWN_STOP_CYCLES - 1, $sformatf(
          "%s: host %0d last showed ready in cycle %0d, the table gives a stop in cycle %0d",
          what,
          h,
          sb.last_ready[h],
          take + DOWN_STOP_CYCLES
          ));
  endfunction

  // the operation of HOST_DOWN step i completed, and its host back up
  task automatic host_back(int i);
    int h = int'(cmds[i].arg[0][3:0]);
    check(proposals[i] != null, $sformatf("no operation for HOST_DOWN of host %0d", h));
    if (proposals[i] != null) wait_op(proposals[i], 5000, "HOST_DOWN of an idle host");
    fm.host_up(h);
  endtask

  function bit [31:0] wide_window(int g);
    return (1 << 16) | (6 << 8) | g;
  endfunction

  // SET_WINDOW of 133 cycles, then a release answered NOT_MAPPED, an add answered NOT_FREE,
  // HOST_UP and READ_LOG answered OK, each behind the one ahead, and HOST_DOWN last
  task automatic rows(int h, int g, int c, int dx);
    clm_tb_op op;
    longint   take;
    check(model.host_state[c] == HOST_UP, $sformatf("host %0d is not up", c));
    env.host[c].drop_link();
    command_op(OP_HOST_DOWN, c, 0, ST_OK, op);
    wait_op(op, 5000, "HOST_DOWN of an unlinked host");
    void'(env.host[h].read(0, 64'h0_F300_0000_0000));
    env.wait_host(h);
    env.cycles(20);

    clear_steps();
    step(OP_SET_WINDOW, wide_window(g), 'h260, 'h10, (12 << 8) | 3, ST_OK);
    step(OP_RELEASE_EXTENT, g, 5, 0, 0, ST_NOT_MAPPED);
    step(OP_ADD_EXTENT, (1 << 8) | g, 0, dx, 0, ST_NOT_FREE);
    step(OP_HOST_UP, c, 0, 0, 0, ST_OK);
    step(OP_READ_LOG, 0, 0, 0, 0, ST_OK);
    step(OP_HOST_DOWN, h, 0, 0, 0, ST_OK);
    settle_steps("rows");
    take = entries[0].t_lo + 133 + 8 + 12 + 4 + 4;
    check_stop(h, entries[5], take, take, "rows");
    env.host[c].restart();
    host_back(5);
  endtask

  // Eight responses fill the response fifo, and HOST_DOWN waits for the pop of the first.
  task automatic full_fifo(int h);
    bit [31:0] value;
    clm_tb_exec_cmd down;
    fm.service_on = 0;
    clear_steps();
    for (int i = 0; i < RESP_FIFO_DEPTH; i++) step(OP_SET_ZERO_SHARE, 32'(32 + i), 0, 0, 0, ST_OK);
    step(OP_HOST_DOWN, h, 0, 0, 0, ST_OK);
    down = entries[RESP_FIFO_DEPTH];
    fm.read_ok(REG_STATUS, value);
    check(value[11:8] == RESP_FIFO_DEPTH, $sformatf("STATUS 0x%0h: response fifo not full", value));
    env.cycles(60);
    check(sb.last_ready[h] >= env.now - 1, $sformatf(
          "host %0d stopped while its HOST_DOWN waited on the full response fifo", h));

    fm.service_on = 1;
    settle_steps("full fifo", 0);
    check(down.exact() && down.t_pop_ahead > down.t_write, $sformatf(
          "full fifo: HOST_DOWN taken in cycles %0d to %0d, first pop in cycle %0d",
          down.t_lo,
          down.t_hi,
          down.t_pop_ahead
          ));
    check_stop(h, down, down.t_pop_ahead + 1, down.t_pop_ahead + 1, "full fifo");
    host_back(RESP_FIFO_DEPTH);
  endtask

  // HOST_DOWN of host c finishes while the executor is busy, so its finished operation is taken
  // ahead of a later command. The later HOST_DOWN of h is taken 3 cycles after its lower bound.
  task automatic behind_finished(int h, int g, int c, int dx);
    longint take;
    env.cycles(20);
    clear_steps();
    step(OP_SET_WINDOW, wide_window(g), 'h260, 'h10, (12 << 8) | 3, ST_OK);
    step(OP_HOST_DOWN, c, 0, 0, 0, ST_OK);
    step(OP_RELEASE_EXTENT, g, 5, 0, 0, ST_NOT_MAPPED);
    step(OP_ADD_EXTENT, (1 << 8) | g, 0, dx, 0, ST_NOT_FREE);
    step(OP_HOST_DOWN, h, 0, 0, 0, ST_OK);
    settle_steps("behind a finished operation");
    take = entries[0].t_lo + 133 + 4 + 8 + 12;
    check_stop(h, entries[4], take, take + 3, "behind a finished operation");
    check(entries[4].t_hi == take + 3, $sformatf(
          "behind a finished operation: HOST_DOWN is taken by cycle %0d at the latest, the table gives %0d",
          entries[4].t_hi,
          take + 3
          ));
    host_back(1);
    host_back(4);
  endtask

  task automatic body();
    int h = host_five();
    int g = (h == 1) ? 2 : 6;
    int c = (h == 1) ? 3 : 7;
    int dx = 20;
    env.start();
    foreach (env.dram[p]) env.dram[p].configure(10, 30, 100);
    fm.enable_interrupts((1 << INT_RESP) | (1 << INT_COMP));
    window(h, 0, 'h100, 1);
    env.map(h, 0, dx, 1);
    for (int w = 0; w < 6; w++) window(g, w, 'h200 + 'h10 * w, 'h10, 3, 12, 0);
    write_read(h, env.addr_of(h, 0, 64'h40), 1);

    rows(h, g, c, dx);
    write_read(h, env.addr_of(h, 0, 64'h80), 2);
    full_fifo(h);
    write_read(h, env.addr_of(h, 0, 64'hC0), 3);
    behind_finished(h, g, c, dx);
    write_read(h, env.addr_of(h, 0, 64'h100), 4);
  endtask
endclass

function automatic clm_tb_test clm_tb_create_exec_test(string name, clm_tb_env env);
  case (name)
    "exec_cycles": begin
      clm_tb_test_exec_cycles t = new(env);
      return t;
    end
    default: return clm_tb_create_reset_test(name, env);
  endcase
endfunction
