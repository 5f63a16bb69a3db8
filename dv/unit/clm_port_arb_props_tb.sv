module clm_port_arb_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int CYCLES = 60000;
  localparam int RESET_EVERY = 20000;
  localparam int WATCHDOG_CYCLES = 120000;

  logic                                 i_clk;
  logic                                 i_rst_n;
  qos_cfg_t [NUM_HOSTS-1:0]             qos;
  logic     [  SHARE_W-1:0]             zero_share;
  logic     [NUM_HOSTS-1:0]             stop;
  logic     [NUM_HOSTS-1:0]             epoch;
  logic     [NUM_HOSTS-1:0]             fence_pending;
  logic     [  LEVEL_W-1:0]             level;
  logic     [NUM_HOSTS-1:0]             head_valid;
  piece_t   [NUM_HOSTS-1:0]             head;
  logic                                 zero_valid;
  logic     [  LINE_AW-1:0]             zero_line;
  logic                                 zero_active;
  logic     [   HOST_W-1:0]             zero_host;
  logic     [          1:0]             free_valid;
  logic     [          1:0]             free_maint;
  logic     [          1:0][HOST_W-1:0] free_host;

  clm_port_arb_props #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qos          (qos),
      .i_zero_share   (zero_share),
      .i_stop         (stop),
      .i_epoch        (epoch),
      .i_fence_pending(fence_pending),
      .i_level        (level),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .i_zero_valid   (zero_valid),
      .i_zero_line    (zero_line),
      .i_zero_active  (zero_active),
      .i_zero_host    (zero_host),
      .i_free_valid   (free_valid),
      .i_free_maint   (free_maint),
      .i_free_host    (free_host)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int                   cycle;
  int                   lines;
  int                   quota_full;
  int                   tracker_full;
  logic [NUM_HOSTS-1:0] done_last;

  function automatic piece_t new_piece();
    piece_t piece;
    piece = piece_t'({$urandom, $urandom, $urandom});
    piece.lines = LINES_W'($urandom_range(MAX_LINES - 1) + 1);
    return piece;
  endfunction

  // heads stay until their last line is admitted; frees come from the tracker counts
  task automatic drive();
    logic [NUM_HOSTS-1:0][TRK_CNT_W-1:0] occ_left;
    logic [TRK_CNT_W-1:0] maint_left;
    int load;
    load = ((cycle / 4000) % 2 == 0) ? 20 : 60;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (u_props.open_r && (u_props.open_host_r == 2'(h))) begin
      end else if (done_last[h] || !head_valid[h]) begin
        head_valid[h] = ($urandom_range(99) < 70);
        head[h] = new_piece();
      end
      if ($urandom_range(999) == 0) stop[h] = !stop[h];
      if ($urandom_range(499) == 0) fence_pending[h] = !fence_pending[h];
      if ($urandom_range(499) == 0) epoch[h] = !epoch[h];
    end
    occ_left   = u_props.occ_r;
    maint_left = u_props.maint_r;
    for (int f = 0; f < 2; f++) begin
      free_valid[f] = 1'b0;
      free_maint[f] = ($urandom_range(3) == 0);
      free_host[f]  = HOST_W'($urandom_range(NUM_HOSTS - 1));
      if ($urandom_range(99) < load) begin
        if (free_maint[f] && (maint_left != '0)) begin
          free_valid[f] = 1'b1;
          maint_left = maint_left - 1'b1;
        end else if (!free_maint[f] && (occ_left[free_host[f]] != '0)) begin
          free_valid[f] = 1'b1;
          occ_left[free_host[f]] = occ_left[free_host[f]] - 1'b1;
        end
      end
    end
    zero_valid = ($urandom_range(99) < 30);
    zero_line  = LINE_AW'({$urandom, $urandom});
    if ($urandom_range(299) == 0) zero_active = !zero_active;
    if ($urandom_range(299) == 0) zero_host = HOST_W'($urandom_range(NUM_HOSTS - 1));
    level = LEVEL_W'($urandom);
    if (u_props.free == '0) tracker_full++;
    for (int h = 0; h < NUM_HOSTS; h++)
      if (u_props.occ_r[h] == TRK_CNT_W'(qos[h].quota)) quota_full++;
  endtask

  initial begin
    lines = 0;
    quota_full = 0;
    tracker_full = 0;
    done_last = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      qos[h].weight = WEIGHT_W'($urandom_range(4));
      qos[h].cap = '0;
      qos[h].quota = QUOTA_W'($urandom_range(20) + 5);
    end
    qos[0].quota = QUOTA_W'(64);
    zero_share = SHARE_W'($urandom_range(64));
    stop = '0;
    epoch = '0;
    fence_pending = '0;
    head_valid = '0;
    head = '0;
    zero_active = 1'b0;
    zero_host = '0;
    free_valid = '0;
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic, the tracker model and the heads starting over
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        head_valid = '0;
        free_valid = '0;
        done_last = '0;
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      #3 done_last = u_props.adm_last;
      if (u_props.alloc_valid) lines++;
      @(posedge i_clk);
      #1;
    end

    if (lines < 10000 || quota_full < 100 || tracker_full < 100)
      $fatal(
          1,
          "FAIL clm_port_arb_props_tb: stimulus too weak (%0d lines, %0d quota, %0d full)",
          lines,
          quota_full,
          tracker_full
      );
    $display("clm_port_arb_props_tb: %0d lines, quota reached %0d times, tracker full %0d cycles",
             lines, quota_full, tracker_full);
    $display("PASS clm_port_arb_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_port_arb_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
