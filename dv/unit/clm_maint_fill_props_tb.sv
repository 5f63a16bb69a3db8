module clm_maint_fill_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int NUM_PORTS = 2;
  localparam int DEV_AW = 38;
  localparam int PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int CYCLES = 200000;
  localparam int RESET_EVERY = 10000;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                                           i_clk;
  logic                                           i_rst_n;
  logic      [ EXT_LOG_W-1:0]                     ext_log;
  chan_cfg_t                                      chan;
  logic                                           op_valid;
  mop_t                                           op;
  logic                                           done_ready;
  logic      [ NUM_HOSTS-1:0][          1:0]      host_pend_busy;
  logic      [ NUM_PORTS-1:0][NUM_HOSTS-1:0][1:0] trk_busy;
  logic      [ NUM_PORTS-1:0]                     zero_grant;
  logic      [ NUM_PORTS-1:0]                     zero_done;
  logic      [ NUM_PORTS-1:0]                     zero_error;
  logic                                           mark;
  logic      [PORT_IDX_W-1:0]                     watch_port;
  logic      [EXT_LINE_W-1:0]                     watch_offset;

  clm_maint_fill_props #(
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
      .i_mark          (mark),
      .i_watch_port    (watch_port),
      .i_watch_offset  (watch_offset)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int passes;
  int watched_writes;
  int watched_ends;
  int last_line_ends;

  // a count that rises seldom and stays up for about 20 cycles
  function automatic logic burst(input logic busy);
    return busy ? ($urandom_range(99) >= 5) : ($urandom_range(999) < 5);
  endfunction

  // a new setting and watched line for each run between resets, the first and last lines in turn
  task automatic configure(input int run);
    int lines;
    ext_log = EXT_LOG_W'($urandom_range(EXT_LOG_MIN + 1, EXT_LOG_MIN));
    chan = chan_cfg_t'($urandom);
    chan.ports_log = 2'($urandom_range(1));
    lines = 1 << (int'(ext_log) - LINE_OFF_W - int'(chan.ports_log));
    watch_port = PORT_IDX_W'($urandom_range((1 << chan.ports_log) - 1));
    case (run % 3)
      0: watch_offset = '0;
      1: watch_offset = EXT_LINE_W'(lines - 1);
      default: watch_offset = EXT_LINE_W'($urandom_range(lines - 1));
    endcase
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
    if ((op.kind == MOP_HOST_DOWN) && u_props.u_props.down_open_r[op.host]) op_valid = 1'b0;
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
      zero_done[p]  = u_props.u_props.zero_open_nonzero[p] && ($urandom_range(99) < 80);
      zero_error[p] = zero_done[p] && ($urandom_range(999) < 2);
    end
  endtask

  // cases reached, sampled once the inputs of the cycle have settled
  task automatic count();
    logic watched_end;
    if (u_props.pass_start) passes++;
    if (u_props.marked_head && u_props.watch_write) watched_writes++;
    watched_end = u_props.active_r && !u_props.zero_active && u_props.marked_head &&
        u_props.watch_in_extent;
    if (watched_end) watched_ends++;
    if (watched_end && (32'(watch_offset) == 32'(u_props.extent_lines) - 1)) last_line_ends++;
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
    passes = 0;
    watched_writes = 0;
    watched_ends = 0;
    last_line_ends = 0;
    idle();
    configure(0);
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic with a new setting
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        idle();
        configure(cycle / RESET_EVERY + 1);
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      #1 count();
      @(posedge i_clk);
      #1;
    end

    if (watched_ends < 8 || last_line_ends < 2 || watched_writes < watched_ends)
      $fatal(
          1,
          "FAIL clm_maint_fill_props_tb: stimulus too weak (%0d watched ends, %0d at the last line)",
          watched_ends,
          last_line_ends
      );
    $display(
        "clm_maint_fill_props_tb: %0d passes, %0d watched writes, %0d watched pass ends, %0d at the last line",
        passes, watched_writes, watched_ends, last_line_ends);
    $display("PASS clm_maint_fill_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_maint_fill_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
