module clm_maint_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int NUM_PORTS = 2;
  localparam int DEV_AW = 38;
  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 25000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                                          i_clk;
  logic                                          i_rst_n;
  logic      [EXT_LOG_W-1:0]                     ext_log;
  chan_cfg_t                                     chan;
  logic                                          op_valid;
  mop_t                                          op;
  logic                                          done_ready;
  logic      [NUM_HOSTS-1:0][          1:0]      host_pend_busy;
  logic      [NUM_PORTS-1:0][NUM_HOSTS-1:0][1:0] trk_busy;
  logic      [NUM_PORTS-1:0]                     zero_grant;
  logic      [NUM_PORTS-1:0]                     zero_done;
  logic      [NUM_PORTS-1:0]                     zero_error;
  logic                                          mark;

  clm_maint_props #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ext_log       (ext_log),
      .i_chan          (chan),
      .i_op_valid      (op_valid),
      .i_op            (op),
      .i_done_ready    (done_ready),
      .i_host_pend_busy(host_pend_busy),
      .i_trk_busy      (trk_busy),
      .i_zero_grant    (zero_grant),
      .i_zero_done     (zero_done),
      .i_zero_error    (zero_error),
      .i_mark          (mark)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int marked_releases;
  int marked_fills;
  int fence_waits;

  // a count that rises seldom and stays up for about 20 cycles
  function automatic logic burst(input logic busy);
    return busy ? ($urandom_range(99) >= 5) : ($urandom_range(999) < 5);
  endfunction

  // a new setting for each run between resets
  task automatic configure();
    ext_log = EXT_LOG_W'($urandom_range(EXT_LOG_MIN + 1, EXT_LOG_MIN));
    chan = chan_cfg_t'($urandom);
    chan.ports_log = 2'($urandom_range(1));
  endtask

  // operations, busy counts that rise and fall in bursts, zero-fill answers
  task automatic drive();
    int kind_pick;
    op_valid = ($urandom_range(99) < 5);
    op = mop_t'({$urandom, $urandom});
    kind_pick = $urandom_range(99);
    op.kind = (kind_pick < 80) ? MOP_RELEASE_SHARER :
        (kind_pick < 90) ? MOP_RELEASE_OWNER : MOP_HOST_DOWN;
    op.host = HOST_W'($urandom_range(NUM_HOSTS - 1));
    if ((op.kind == MOP_HOST_DOWN) && u_props.down_open_r[op.host]) op_valid = 1'b0;
    mark = ($urandom_range(1) == 0);
    done_ready = ($urandom_range(99) < 70);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int e = 0; e < 2; e++) begin
        host_pend_busy[h][e] = burst(host_pend_busy[h][e]);
        for (int p = 0; p < NUM_PORTS; p++) begin
          trk_busy[p][h][e] = burst(trk_busy[p][h][e]);
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      zero_grant[p] = u_props.zero_valid[p] && ($urandom_range(99) < 90);
      zero_done[p]  = u_props.zero_open_nonzero[p] && ($urandom_range(99) < 80);
      zero_error[p] = zero_done[p] && ($urandom_range(999) < 2);
    end
    if (u_props.marked_done) begin
      marked_releases++;
      if (u_props.marked_op_r.kind == MOP_RELEASE_OWNER) marked_fills++;
    end
    if (u_props.marked_head && u_props.old_epoch_busy) fence_waits++;
  endtask

  task automatic idle();
    op_valid = 1'b0;
    op = '0;
    mark = 1'b0;
    done_ready = 1'b0;
    host_pend_busy = '0;
    trk_busy = '0;
    zero_grant = '0;
    zero_done = '0;
    zero_error = '0;
  endtask

  initial begin
    marked_releases = 0;
    marked_fills = 0;
    fence_waits = 0;
    idle();
    configure();
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic with a new setting
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        idle();
        configure();
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      @(posedge i_clk);
      #1;
    end

    if (marked_releases < 50 || marked_fills < 8 || fence_waits < 1000)
      $fatal(
          1,
          "FAIL clm_maint_props_tb: stimulus too weak (%0d releases, %0d fills, %0d fence waits)",
          marked_releases,
          marked_fills,
          fence_waits
      );
    $display("clm_maint_props_tb: %0d watched releases, %0d with zero-fill, %0d fence wait cycles",
             marked_releases, marked_fills, fence_waits);
    $display("PASS clm_maint_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_maint_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
