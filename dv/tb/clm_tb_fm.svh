typedef class clm_tb_env;

typedef struct {
  int status;
  int tag;
  int opcode;
  bit [31:0] data[4];
  longint t;
  longint t_shown;
} clm_tb_resp_t;

class clm_tb_fm;
  virtual clm_tb_apb_if vif;
  clm_tb_env env;
  clm_tb_model model;
  clm_tb_scoreboard sb;

  bit busy;
  bit service_on;
  int tag_next;
  int last_resp_tag = -1;
  bit [31:0] int_enable;
  int last_status = -1;
  clm_tb_resp_t resp_q[$];
  longint comp_count;

  // cycles of the last access: setup phase, first access phase, and the one that completed it
  longint t_setup;
  longint t_access;
  longint t_done;

  function new(clm_tb_env env, virtual clm_tb_apb_if vif, clm_tb_model model, clm_tb_scoreboard sb);
    this.env = env;
    this.vif = vif;
    this.model = model;
    this.sb = sb;
  endfunction

  function void idle_bus();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
  endfunction

  task automatic lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  function void unlock();
    busy = 0;
  endfunction

  // one access, setup and access phase; the caller holds the lock
  task automatic access (bit write, int addr, bit [31:0] wdata, output bit [31:0] rdata,
                         output bit slverr);
    @(negedge vif.clk);
    transfer(write, addr, wdata, rdata, slverr);
  endtask

  // An access whose setup phase starts at this falling edge. The access phase is held until an
  // edge samples PREADY high, and the cycles of its phases are kept for the tests.
  task automatic transfer(bit write, int addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit slverr);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = 12'(addr);
    vif.pwdata = wdata;
    t_setup = env.now + 1;
    @(negedge vif.clk);
    vif.penable = 1;
    t_access = env.now + 1;
    @(posedge vif.clk);
    while (vif.pready !== 1) @(posedge vif.clk);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    t_done = env.now;
    if (t_done > t_access) sb.tally("apb.held");
    idle_bus();
  endtask

  task automatic write(int addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    lock();
    access (1, addr, data, unused, slverr);
    unlock();
  endtask

  task automatic read(int addr, output bit [31:0] data, output bit slverr);
    lock();
    access (0, addr, 0, data, slverr);
    if (addr == REG_STATUS && !slverr) sb.status_read(data);
    unlock();
  endtask

  task automatic write_ok(int addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) sb.fail($sformatf("APB write of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic read_ok(int addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) sb.fail($sformatf("APB read of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic enable_interrupts(bit [31:0] mask);
    int_enable = mask;
    write_ok(REG_INT_ENABLE, mask);
  endtask

  // interrupt service: responses and completion records
  task automatic service();
    forever begin
      @(posedge vif.clk);
      if (!service_on || vif.rst_n !== 1 || vif.irq !== 1 || busy) continue;
      lock();
      handle_interrupt();
      unlock();
    end
  endtask

  task automatic handle_interrupt();
    bit [31:0] status, word, unused;
    bit slverr;
    bit irq_now;
    irq_now = vif.irq;
    access (0, REG_INT_STATUS, 0, status, slverr);
    if (slverr) sb.fail("INT_STATUS read answered PSLVERR");
    if (((status & int_enable) != 0) != vif.irq && ((status & int_enable) != 0) != irq_now)
      sb.fail($sformatf(
              "o_irq %0d disagrees with INT_STATUS 0x%0h and INT_ENABLE 0x%0h",
              vif.irq,
              status,
              int_enable
              ));
    if (status[INT_RESP] && int_enable[INT_RESP]) begin
      clm_tb_resp_t resp;
      access (0, REG_RESP, 0, word, slverr);
      resp.t_shown = env.now;
      if (!word[0]) sb.fail("INT_STATUS.RESP set with RESP.VALID clear");
      resp.status = int'(word[7:4]);
      resp.tag = int'(word[15:8]);
      resp.opcode = int'(word[23:16]);
      for (int i = 0; i < 4; i++) access (0, REG_RESP_DATA0 + 4 * i, 0, resp.data[i], slverr);
      access (1, REG_RESP_POP, 1, unused, slverr);
      sb.response_popped(resp.status, resp.t_shown);
      resp.t = env.now;
      if (last_resp_tag >= 0 && resp.tag != (last_resp_tag + 1) % 256)
        sb.fail(
            $sformatf(
            "response tag %0d after %0d: responses out of command order", resp.tag, last_resp_tag));
      last_resp_tag = resp.tag;
      resp_q.push_back(resp);
    end
    if (status[INT_COMP] && int_enable[INT_COMP]) begin
      bit [31:0] comp, data;
      longint t_shown;
      access (0, REG_COMP, 0, comp, slverr);
      t_shown = env.now;
      access (0, REG_COMP_DATA, 0, data, slverr);
      access (1, REG_COMP_POP, 1, unused, slverr);
      if (!comp[0]) sb.fail("INT_STATUS.COMP set with COMP.VALID clear");
      sb.completion_read(int'(comp[15:8]), int'(comp[23:16]), t_shown);
      env.completion(int'(comp[7:4]), int'(comp[15:8]), int'(comp[23:16]), int'(comp[27:24]),
                     int'(data[13:0]), int'(data[26:16]), t_shown);
      comp_count++;
    end
    if (status[INT_LOST] && int_enable[INT_LOST])
      access (1, REG_INT_STATUS, 1 << INT_LOST, unused, slverr);
    if (status[INT_CMD_OVF] && int_enable[INT_CMD_OVF])
      access (1, REG_INT_STATUS, 1 << INT_CMD_OVF, unused, slverr);
  endtask

  // pushes a command, returns its tag; PSLVERR reports a full queue
  task automatic push(clm_tb_cmd_t cmd, output int tag, output bit slverr);
    bit [31:0] unused;
    int h = int'(cmd.arg[0][3:0]);
    bit opens = cmd.opcode == OP_HOST_DOWN && h < model.num_hosts && model.host_state[h] == HOST_UP;
    // a HOST_DOWN for a host that is up opens its window at the CMD write
    if (opens) sb.clear_down_window(h);
    tag = tag_next;
    tag_next = (tag_next + 1) % 256;
    lock();
    // READ_LOG takes no argument
    if (cmd.opcode != OP_READ_LOG)
      for (int i = 0; i < 4; i++) access (1, REG_ARG0 + 4 * i, cmd.arg[i], unused, slverr);
    access (1, REG_CMD, {16'b0, 8'(tag), 8'(cmd.opcode)}, unused, slverr);
    if (!slverr) sb.command_taken(cmd, tag, env.now, opens);
    unlock();
  endtask

  task automatic wait_resp(int tag, output clm_tb_resp_t resp);
    forever begin
      foreach (resp_q[i]) begin
        if (resp_q[i].tag == tag) begin
          resp = resp_q[i];
          resp_q.delete(i);
          return;
        end
      end
      @(posedge vif.clk);
    end
  endtask

  // checks a response against the model and applies the command to it
  function void settle(clm_tb_cmd_t cmd, int tag, longint t_lo, clm_tb_resp_t resp, int expected);
    int allowed[$];
    clm_tb_op op;
    int h = int'(cmd.arg[0][3:0]);
    if (resp.opcode != (cmd.opcode & 'hFF))
      sb.fail(
          $sformatf(
          "response of tag %0d names opcode 0x%0h, command was 0x%0h", tag, resp.opcode, cmd.opcode
          ));
    model.expect_status(cmd, allowed, tag);
    if (cmd.opcode == OP_READ_LOG) begin
      allowed = {ST_OK, ST_LOG_EMPTY};
    end
    if (!clm_tb_member(resp.status, allowed))
      sb.fail($sformatf(
              "command 0x%02h args %p: status %s, the model allows %p",
              cmd.opcode,
              cmd.arg,
              clm_tb_status_name(
                  resp.status
              ),
              allowed
              ));
    if (expected >= 0 && resp.status != expected)
      sb.fail($sformatf(
              "command 0x%02h args %p: status %s, the test expects %s",
              cmd.opcode,
              cmd.arg,
              clm_tb_status_name(
                  resp.status
              ),
              clm_tb_status_name(
                  expected
              )
              ));
    if (cmd.opcode != OP_READ_LOG && (resp.data[0] | resp.data[1] | resp.data[2] | resp.data[3]) != 0)
      sb.fail($sformatf("RESP_DATA not zero for opcode 0x%0h", cmd.opcode));
    sb.tally($sformatf("command.0x%02h.%s", cmd.opcode & 'hFF, clm_tb_status_name(resp.status)));
    if (cmd.opcode inside {OP_RELEASE_EXTENT, OP_HOST_DOWN} && h < MAX_HOSTS && sb.outstanding[h] > 0 &&
        resp.status == ST_OK)
      sb.tally((cmd.opcode == OP_HOST_DOWN) ? "host_down.with_traffic" : "release.with_traffic");
    op = model.apply(cmd, resp.status, tag, t_lo, resp.t);
    if (cmd.opcode == OP_HOST_UP && h < MAX_HOSTS) sb.host_coming_up[h] = 0;
    if (resp.status != ST_OK) begin
      if (cmd.opcode == OP_HOST_UP && h < model.num_hosts && model.host_state[h] != HOST_UP) begin
        sb.host_stopped[h] = 1;
        sb.host_going_down[h] = 1;
      end
      if (cmd.opcode == OP_HOST_DOWN && h < model.num_hosts && model.host_state[h] == HOST_UP)
        sb.host_down_refused(h);
      return;
    end
    case (cmd.opcode)
      OP_HOST_DOWN: sb.host_down_started(h, resp.t_shown);
      OP_READ_LOG: sb.log_entry(resp.data);
      default: ;
    endcase
  endfunction

  task automatic command(clm_tb_cmd_t cmd, output int status, input int expected = -1);
    int tag;
    bit slverr;
    longint t_lo = env.now;
    clm_tb_resp_t resp;
    int h = int'(cmd.arg[0][3:0]);
    // a restarted port may show ready before the response is read
    if (cmd.opcode == OP_HOST_UP && h < MAX_HOSTS) begin
      sb.host_stopped[h] = 0;
      sb.host_going_down[h] = 0;
      sb.host_coming_up[h] = 1;
    end
    if (cmd.opcode == OP_HOST_DOWN && h < MAX_HOSTS) sb.host_going_down[h] = 1;
    model.propose(cmd, t_lo, tag_next);
    push(cmd, tag, slverr);
    if (slverr) sb.fail($sformatf("command 0x%02h refused with PSLVERR", cmd.opcode));
    wait_resp(tag, resp);
    settle(cmd, tag, t_lo, resp, expected);
    status = resp.status;
    last_status = status;
  endtask

  task automatic cmd(int opcode, bit [31:0] arg0 = 0, bit [31:0] arg1 = 0, bit [31:0] arg2 = 0,
                     bit [31:0] arg3 = 0, int expected = ST_OK);
    clm_tb_cmd_t c;
    int status;
    c.opcode = opcode;
    c.arg = '{arg0, arg1, arg2, arg3};
    command(c, status, expected);
  endtask

  // commands in the fabric manager's terms

  task automatic set_extent_size(int log_size, int expected = ST_OK);
    cmd(OP_SET_EXTENT_SIZE, log_size, 0, 0, 0, expected);
  endtask

  task automatic set_channel(int p, int g, bit fold, int expected = ST_OK);
    cmd(OP_SET_CHANNEL, (fold << 8) | (g << 4) | p, 0, 0, 0, expected);
  endtask

  task automatic set_window(int host, int w, bit enable, longint base, longint size, int ways,
                            int gran_log, int pos, int expected = ST_OK);
    cmd(OP_SET_WINDOW, (enable << 16) | (w << 8) | host, 32'(base), 32'(size),
        (pos << 16) | (gran_log << 8) | ways, expected);
  endtask

  task automatic add_extent(int host, int lx, int dx, bit rw, int expected = ST_OK);
    cmd(OP_ADD_EXTENT, (rw << 8) | host, lx, dx, 0, expected);
  endtask

  task automatic share_extent(int host, int lx, int dx, bit rw, int expected = ST_OK);
    cmd(OP_SHARE_EXTENT, (rw << 8) | host, lx, dx, 0, expected);
  endtask

  task automatic release_extent(int host, int lx, int expected = ST_OK);
    cmd(OP_RELEASE_EXTENT, host, lx, 0, 0, expected);
  endtask

  task automatic set_qos(int host, int weight, int cap, int quota, int expected = ST_OK);
    cmd(OP_SET_QOS, host, weight, cap, quota, expected);
  endtask

  task automatic set_zero_share(int share, int expected = ST_OK);
    cmd(OP_SET_ZERO_SHARE, share, 0, 0, 0, expected);
  endtask

  task automatic set_load_levels(int l1, int l2, int l3, int expected = ST_OK);
    cmd(OP_SET_LOAD_LEVELS, l1, l2, l3, 0, expected);
  endtask

  task automatic host_down(int host, int expected = ST_OK);
    cmd(OP_HOST_DOWN, host, 0, 0, 0, expected);
  endtask

  task automatic host_up(int host, int expected = ST_OK);
    cmd(OP_HOST_UP, host, 0, 0, 0, expected);
  endtask

  // returns 1 with an entry, 0 when the log is empty
  task automatic read_log(output bit got);
    clm_tb_cmd_t c;
    int status;
    c.opcode = OP_READ_LOG;
    c.arg = '{0, 0, 0, 0};
    command(c, status, -1);
    got = (status == ST_OK);
  endtask

  // waits until no operation is left in the model
  task automatic wait_ops(longint limit);
    longint t_end = env.now + limit;
    while (model.ops.size() > 0) begin
      if (env.now > t_end) begin
        string text = "operations not completed:";
        foreach (model.ops[i])
        text = {
          text,
          $sformatf(
              " (kind %0d host %0d lx %0d dx 0x%0h tag %0d)",
              model.ops[i].kind,
              model.ops[i].host,
              model.ops[i].lx,
              model.ops[i].dx,
              model.ops[i].tag
          )
        };
        sb.fail(text);
      end
      @(posedge vif.clk);
    end
  endtask
endclass
