// an APB write whose setup phase is in the second cycle of a nine-cycle block reset: a write of
// INT_ENABLE, or with command set a READ_LOG written to CMD
class clm_tb_test_reset_apb extends clm_tb_reset_base;
  bit command;

  function new(clm_tb_env env, bit command = 0);
    super.new(env);
    this.command = command;
  endfunction

  task automatic body();
    clm_tb_cmd_t  c;
    clm_tb_resp_t resp;
    bit [31:0] value, unused;
    bit slverr;
    bit done = 0;
    bit answered = 0;
    int tag;
    longint t_setup, t_access, t_done, t_end;
    string name = command ? "CMD" : "INT_ENABLE";
    string placed;
    env.watchdog = 100000;
    env.start();
    c.opcode = OP_READ_LOG;
    c.arg = '{0, 0, 0, 0};
    tag = fm.tag_next;

    // setup phase in the second cycle of the reset, release eight falling edges later
    env.assert_reset();
    fork
      begin
        if (command) begin
          model.propose(c, env.now, tag);
          fm.tag_next = (tag + 1) % 256;
          fm.access(1, REG_CMD, {16'b0, 8'(tag), 8'(OP_READ_LOG)}, unused, slverr);
          if (!slverr) sb.command_taken(c, tag, fm.t_done, 0);
        end else begin
          fm.access(1, REG_INT_ENABLE, 'h1F, unused, slverr);
        end
        t_setup = fm.t_setup;
        t_access = fm.t_access;
        t_done = fm.t_done;
        done = 1;
      end
    join_none
    repeat (8) @(negedge env.apb.clk);
    env.release_reset(1);
    wait (done);
    fm.unlock();
    placed = $sformatf(
        "%s write set up at cycle %0d, access phase from %0d, completed at %0d, reset from %0d to %0d",
        name,
        t_setup,
        t_access,
        t_done,
        env.t_assert,
        env.t_release - 1
    );
    $display("%s: %s", env.test_name, placed);
    check(
        t_setup == env.t_assert + 1 && t_access == env.t_assert + 2 &&
              env.t_release == env.t_assert + 9,
        {"the write is not where the test places it: ", placed});
    check(!slverr, {"PSLVERR on the ", placed});

    if (!command) begin
      fm.read_ok(REG_INT_ENABLE, value);
      check(value == 'h1F, $sformatf(
            "INT_ENABLE reads 0x%02h after the write of 0x1F, so the write was lost (%s)",
            value,
            placed
            ));
    end

    // a command written in reset waits for initialization and is answered like any other
    env.init();
    if (command) begin
      t_end = env.now + 4000;
      while (!answered) begin
        foreach (fm.resp_q[i]) if (fm.resp_q[i].tag == tag) answered = 1;
        if (!answered && env.now > t_end)
          sb.fail($sformatf("no response to the READ_LOG of tag %0d (%s)", tag, placed));
        if (!answered) @(posedge env.apb.clk);
      end
      fm.wait_resp(tag, resp);
      fm.settle(c, tag, t_done, resp, ST_LOG_EMPTY);
    end
    check(t_done == env.t_release + 1, {
          "the write was not held until PREADY rose in the second cycle after the reset: ", placed
          });

    // the block serves every port afterwards
    map_hosts(1, 0);
    for (int p = 0; p < env.num_ports; p++) write_read(0, addr_on_port(0, 0, p, 1), 1);
  endtask
endclass

// R and B of transfers issued before a block reset in mid-traffic, shown by DRAM controllers that
// are not reset with the block from the second cycle of the reset on
class clm_tb_test_reset_late_response extends clm_tb_reset_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    longint t_end;
    bit ready;
    env.watchdog = 300000;
    env.start();
    map_hosts(2, 0);
    foreach (env.dram[p]) env.dram[p].configure(5, 40, 90);
    start_traffic(0);
    env.cycles(300);

    // responses held at memory until every port holds two reads and two writes
    foreach (env.dram[p]) begin
      env.dram[p].hold_r = 1;
      env.dram[p].hold_b = 1;
    end
    t_end = env.now + 5000;
    do begin
      @(posedge env.apb.clk);
      ready = 1;
      foreach (env.dram[p]) if (env.dram[p].rd.size() < 2 || env.dram[p].wr.size() < 2) ready = 0;
      if (!ready && env.now > t_end)
        sb.fail("the memory ports never all held two reads and two writes");
    end while (!ready);
    foreach (env.dram[p]) env.dram[p].late_through_reset = 1;

    env.reset_block(9, 0);
    foreach (env.dram[p]) begin
      env.dram[p].late_through_reset = 0;
      env.dram[p].hold_r = 0;
      env.dram[p].hold_b = 0;
    end
    wait_strays(2 * env.num_ports);
    check_taken(env.t_assert + 1, env.t_assert + 1, env.t_release + 1);
    foreach (env.dram[p]) begin
      want_port.push_back(p);
      want_id.push_back(env.dram[p].taken_r[$].id);
      want_port.push_back(p);
      want_id.push_back(env.dram[p].taken_b[$].id);
    end

    env.init();
    stop_traffic();
    env.wait_idle();
    read_entries(2 * env.num_ports, 1);
    after_reset(1000, 1);
  endtask
endclass

// an APB write and a stray R and B at every port, each with its first ready cycle in the first
// cycle after a block reset
class clm_tb_test_reset_first_held extends clm_tb_reset_base;
  function new(clm_tb_env env);
    super.new(env);
  endfunction

  task automatic body();
    int used[$];
    bit [31:0] value, unused;
    bit slverr;
    bit done = 0;
    longint t_setup, t_access, t_done;
    string placed;
    env.watchdog = 100000;
    env.start();

    // eight cycles of reset, with the strays shown from the falling edge of the release
    env.assert_reset();
    @(negedge env.apb.clk);
    foreach (env.dram[p]) begin
      used.delete();
      env.dram[p].stray_from = env.t_assert + 7;
      env.dram[p].send_stray_r(free_id(used), env.rng.line(), RESP_OKAY, 0);
      env.dram[p].send_stray_b(free_id(used), RESP_OKAY);
      want_port.push_back(p);
      want_id.push_back(used[0]);
      want_port.push_back(p);
      want_id.push_back(used[1]);
    end
    fork
      begin
        repeat (5) @(negedge env.apb.clk);
        fm.access(1, REG_INT_ENABLE, 'h15, unused, slverr);
        t_setup = fm.t_setup;
        t_access = fm.t_access;
        t_done = fm.t_done;
        done = 1;
      end
    join_none
    repeat (6) @(negedge env.apb.clk);
    env.release_reset(1);
    wait (done);
    fm.unlock();
    foreach (env.dram[p]) env.dram[p].stray_from = -1;
    placed = $sformatf(
        "INT_ENABLE write set up at cycle %0d, access phase from %0d, completed at %0d, reset from %0d to %0d",
        t_setup,
        t_access,
        t_done,
        env.t_assert,
        env.t_release - 1
    );
    $display("%s: %s", env.test_name, placed);
    check(
        t_setup == env.t_release - 1 && t_access == env.t_release &&
              env.t_release == env.t_assert + 8,
        {"the write is not where the test places it: ", placed});
    check(t_done == env.t_release + 1 && !slverr, {
          "the write was not held one cycle, to the second cycle after the reset: ", placed});
    fm.read_ok(REG_INT_ENABLE, value);
    check(value == 'h15, $sformatf(
          "INT_ENABLE reads 0x%02h after the write of 0x15 (%s)", value, placed));
    wait_strays(2 * env.num_ports);
    check_taken(env.t_release, env.t_release, env.t_release + 1);

    env.init();
    read_entries(2 * env.num_ports);
    map_hosts(1, 0);
    for (int p = 0; p < env.num_ports; p++) write_read(0, addr_on_port(0, 0, p, 1), 1);
  endtask
endclass

function automatic clm_tb_test clm_tb_create_reset_test(string name, clm_tb_env env);
  case (name)
    "reset_apb_write": begin
      clm_tb_test_reset_apb t = new(env);
      return t;
    end
    "reset_apb_cmd": begin
      clm_tb_test_reset_apb t = new(env, 1);
      return t;
    end
    "reset_late_response": begin
      clm_tb_test_reset_late_response t = new(env);
      return t;
    end
    "reset_first_held": begin
      clm_tb_test_reset_first_held t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
