module clm_rr_arb_props_tb;

  localparam int N = 64;
  localparam int CYCLES = 40000;
  localparam int RESET_EVERY = 20000;
  localparam int WATCHDOG_CYCLES = 80000;

  logic         i_clk;
  logic         i_rst_n;
  logic [N-1:0] req;
  logic         update;
  logic [  5:0] watch;

  clm_rr_arb_props #(
      .N(N)
  ) u_props (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (req),
      .i_update(update),
      .i_watch (watch)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int most_passes;

  // requests come and go, and mostly stay until granted
  task automatic drive();
    int density;
    density = ((cycle / 1000) % 3 == 0) ? 90 : 30;
    for (int i = 0; i < N; i++) begin
      if (u_props.grant[i] && update) req[i] = ($urandom_range(99) < density);
      else if (!req[i]) req[i] = ($urandom_range(99) < density / 4);
      else if ($urandom_range(99) == 0) req[i] = 1'b0;
    end
    update = ($urandom_range(99) < 80);
    if (32'(u_props.passes_r) > most_passes) most_passes = 32'(u_props.passes_r);
  endtask

  initial begin
    most_passes = 0;
    req = '0;
    update = 1'b0;
    watch = 6'($urandom);
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic with a new watched requester
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        watch   = 6'($urandom);
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      #1;
      @(posedge i_clk);
      #1;
    end

    if (most_passes < N / 2)
      $fatal(1, "FAIL clm_rr_arb_props_tb: stimulus too weak (at most %0d passes)", most_passes);
    $display("clm_rr_arb_props_tb: watched request passed over at most %0d times", most_passes);
    $display("PASS clm_rr_arb_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_rr_arb_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
