module clm_pull_net_bench
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 4,
    parameter int NUM_PORTS = 2,
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int QUEUE_MAX = 6;

  logic                               rst_n;
  logic   [NUM_PORTS-1:0]             pull_valid;
  logic   [NUM_PORTS-1:0][HOST_W-1:0] pull_host;
  logic   [NUM_PORTS-1:0][SLOT_W-1:0] pull_slot;
  logic   [NUM_PORTS-1:0]             pull_next_valid;
  logic   [NUM_PORTS-1:0][HOST_W-1:0] pull_next_host;
  logic   [NUM_PORTS-1:0][SLOT_W-1:0] pull_next_slot;
  logic   [NUM_PORTS-1:0]             pull_ready;
  logic   [NUM_HOSTS-1:0]             host_pull_valid;
  logic   [NUM_HOSTS-1:0][SLOT_W-1:0] host_pull_slot;
  wline_t [NUM_HOSTS-1:0]             host_pull_data;
  logic   [NUM_PORTS-1:0]             data_valid;
  wline_t [NUM_PORTS-1:0]             data;

  clm_pull_net #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_pull_valid     (pull_valid),
      .i_pull_host      (pull_host),
      .i_pull_slot      (pull_slot),
      .i_pull_next_valid(pull_next_valid),
      .i_pull_next_host (pull_next_host),
      .i_pull_next_slot (pull_next_slot),
      .o_pull_ready     (pull_ready),
      .o_host_pull_valid(host_pull_valid),
      .o_host_pull_slot (host_pull_slot),
      .i_host_pull_data (host_pull_data),
      .o_data_valid     (data_valid),
      .o_data           (data)
  );

  // one write of a memory port's launch queue, a zero-fill write pulls nothing
  typedef struct {
    int host;
    int slot;
    bit maint;
  } write_t;

  write_t queue        [NUM_PORTS] [$];
  write_t sent         [NUM_PORTS] [$];
  longint sent_cycle   [NUM_PORTS] [$];

  // stimulus settings
  int     new_pct;
  int     maint_pct;
  int     hold_pct;
  int     host_mode;

  longint now;
  longint fires        [NUM_PORTS];
  longint skips        [NUM_PORTS];
  longint host_reads   [NUM_HOSTS];
  bit     head_offered;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("clm_pull_net_bench(%0d hosts): cycle %0d: %s", NUM_HOSTS, now, text);
  endtask

  function automatic wline_t pattern(int host, int slot);
    wline_t line;
    for (int w = 0; w < $bits(wline_t) / 32; w++) begin
      line[w*32+:32] = 32'(host * 1000003 + slot * 7919 + w * 104729);
    end
    return line;
  endfunction

  function automatic int pick_host(int port);
    case (host_mode)
      0: return port % NUM_HOSTS;
      1: return 0;
      default: return $urandom_range(NUM_HOSTS - 1);
    endcase
  endfunction

  // Ports offered as the memory port offers them: the head, or the write behind a zero-fill
  // head that leaves this cycle, and the write behind the head. A port stalls only in a
  // cycle without a grant, as a memory port's staging room can fall only with a pull.
  bit stall[NUM_PORTS];
  bit skip [NUM_PORTS];

  always @(negedge clk) begin
    if (!rst_n) begin
      pull_valid      <= '0;
      pull_next_valid <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        stall[p] = !pull_ready[p] && ($urandom_range(99) < hold_pct);
        skip[p]  = !stall[p] && (queue[p].size() > 0) && queue[p][0].maint;
        pull_valid[p]      <= 1'b0;
        pull_next_valid[p] <= 1'b0;
        pull_host[p]       <= HOST_W'($urandom);
        pull_slot[p]       <= SLOT_W'($urandom);
        pull_next_host[p]  <= HOST_W'($urandom);
        pull_next_slot[p]  <= SLOT_W'($urandom);
        if (skip[p]) begin
          if (queue[p].size() > 1) begin
            pull_valid[p] <= !queue[p][1].maint;
            pull_host[p]  <= HOST_W'(queue[p][1].host);
            pull_slot[p]  <= SLOT_W'(queue[p][1].slot);
          end
        end else if (!stall[p] && (queue[p].size() > 0)) begin
          pull_valid[p] <= !queue[p][0].maint;
          pull_host[p]  <= HOST_W'(queue[p][0].host);
          pull_slot[p]  <= SLOT_W'(queue[p][0].slot);
        end
        if (!stall[p] && (queue[p].size() > 1)) begin
          pull_next_valid[p] <= !queue[p][1].maint;
          pull_next_host[p]  <= HOST_W'(queue[p][1].host);
          pull_next_slot[p]  <= SLOT_W'(queue[p][1].slot);
        end
      end
    end
  end

  // write buffers, data the cycle after the read
  always @(posedge clk) begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_pull_data[h] <= host_pull_valid[h] ? pattern(h, int'(host_pull_slot[h])) :
          wline_t'({$bits(wline_t) / 32{$urandom}});
    end
  end

  // checks see the values before the edge, then the queues move
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue[p].delete();
        sent[p].delete();
        sent_cycle[p].delete();
      end
    end else begin
      now++;
      for (int h = 0; h < NUM_HOSTS; h++) if (host_pull_valid[h]) host_reads[h]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        // data two cycles after the grant is taken, in grant order
        if (data_valid[p]) begin
          if (sent[p].size() == 0) begin
            fail($sformatf("port %0d data without a pull", p));
          end else begin
            if (sent_cycle[p][0] != now - 2) fail($sformatf("port %0d data out of step", p));
            if (data[p] !== pattern(sent[p][0].host, sent[p][0].slot)) begin
              fail($sformatf(
                   "port %0d data of the wrong write, expected host %0d slot %0d",
                   p,
                   sent[p][0].host,
                   sent[p][0].slot
                   ));
            end
            void'(sent[p].pop_front());
            void'(sent_cycle[p].pop_front());
          end
        end else if (sent[p].size() != 0 && sent_cycle[p][0] <= now - 2) begin
          fail($sformatf("port %0d data missing", p));
        end

        // the grant takes the head, which must be the write offered a cycle before
        if (pull_ready[p]) begin
          if (!pull_valid[p] || queue[p].size() == 0 || queue[p][0].maint) begin
            fail($sformatf("port %0d granted without a pull at its head", p));
          end else begin
            if (!host_pull_valid[queue[p][0].host] ||
                int'(host_pull_slot[queue[p][0].host]) != queue[p][0].slot) begin
              fail($sformatf("port %0d grant without the read of its write", p));
            end
            sent[p].push_back(queue[p][0]);
            sent_cycle[p].push_back(now);
            void'(queue[p].pop_front());
            fires[p]++;
          end
        end else if (skip[p]) begin
          void'(queue[p].pop_front());
          skips[p]++;
        end

        // the launch queue fills from the tracker
        while (queue[p].size() < 2 && ($urandom_range(
            99
        ) < new_pct)) begin
          write_t w;
          w.host  = pick_host(p);
          w.slot  = $urandom_range((1 << SLOT_W) - 1);
          w.maint = ($urandom_range(99) < maint_pct);
          queue[p].push_back(w);
        end
      end
    end
  end

  task automatic settings(int new_p, int maint_p, int hold_p, int mode);
    new_pct   = new_p;
    maint_pct = maint_p;
    hold_pct  = hold_p;
    host_mode = mode;
  endtask

  task automatic clear_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      fires[p] = 0;
      skips[p] = 0;
    end
    for (int h = 0; h < NUM_HOSTS; h++) host_reads[h] = 0;
  endtask

  initial begin
    void'($urandom(SEED));
    done   = 1'b0;
    errors = 0;
    now    = 0;
    rst_n  = 1'b0;
    settings(0, 0, 0, 0);
    clear_counts();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // each port pulls a host of its own, every write ready: a pull a cycle on every port
    settings(100, 0, 0, 0);
    repeat (20) @(posedge clk);
    clear_counts();
    repeat (1000) @(posedge clk);
    $display("clm_pull_net_bench(%0d hosts): port 0 pulled %0d times in 1000 cycles", NUM_HOSTS,
             fires[0]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fires[p] < 999) fail($sformatf("port %0d pulled %0d times in 1000 cycles", p, fires[p]));
    end

    // every port pulls host 0: one read a cycle, shared evenly
    settings(100, 0, 0, 1);
    repeat (20) @(posedge clk);
    clear_counts();
    repeat (1000) @(posedge clk);
    $display("clm_pull_net_bench(%0d hosts): host 0 served %0d reads in 1000 cycles", NUM_HOSTS,
             host_reads[0]);
    if (host_reads[0] < 999)
      fail($sformatf("host 0 served %0d reads in 1000 cycles", host_reads[0]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fires[p] < 1000 / NUM_PORTS - 1) begin
        fail($sformatf("port %0d pulled %0d times of host 0 in 1000 cycles", p, fires[p]));
      end
    end

    // zero-fill writes between pulls cost no cycle
    settings(100, 30, 0, 0);
    repeat (20) @(posedge clk);
    clear_counts();
    repeat (1000) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fires[p] + skips[p] < 999) begin
        fail($sformatf("port %0d moved %0d writes in 1000 cycles", p, fires[p] + skips[p]));
      end
    end

    // random hosts, stalls and zero-fill
    settings(70, 10, 20, 2);
    repeat (20000) @(posedge clk);

    // reset in traffic, then drain
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    settings(80, 10, 10, 2);
    repeat (5000) @(posedge clk);
    settings(0, 0, 0, 2);
    repeat (50) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (queue[p].size() != 0 || sent[p].size() != 0) fail($sformatf("port %0d never drained", p));
    end
    $display("clm_pull_net_bench(%0d hosts): %0d cycles, %0d errors", NUM_HOSTS, now, errors);
    done = 1'b1;
  end

endmodule

module clm_pull_net_tb;
  import clm_pkg::*;

  localparam int CYCLE_LIMIT = 100_000;

  logic   clk;
  longint cycle;
  logic   done_large;
  logic   done_small;
  int     errors_large;
  int     errors_small;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $fatal(1, "clm_pull_net_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  clm_pull_net_bench #(
      .NUM_HOSTS(LARGE_HOSTS),
      .NUM_PORTS(LARGE_PORTS),
      .SEED     (32'h0b11_0001)
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  clm_pull_net_bench #(
      .NUM_HOSTS(SMALL_HOSTS),
      .NUM_PORTS(SMALL_PORTS),
      .SEED     (32'h0b11_0002)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  // the benches clear their done flags at time 0, so the flags are read from the first edge on
  initial begin
    @(posedge clk);
    wait (done_large === 1'b1 && done_small === 1'b1);
    if (errors_large != 0 || errors_small != 0) begin
      $fatal(1, "clm_pull_net_tb: %0d errors in the large build, %0d in the small build",
             errors_large, errors_small);
    end
    $display("PASS clm_pull_net_tb");
    $finish;
  end

endmodule
