module clm_fifo_props_tb;

  localparam int WIDTH = 8;
  localparam int CYCLES = 40000;
  localparam int RESET_AT = 25000;
  localparam int WATCHDOG_CYCLES = 80000;

  logic                  i_clk;
  logic                  i_rst_n;
  logic [1:0]            push;
  logic [1:0][WIDTH-1:0] data;
  logic [1:0]            pop;
  logic [1:0]            mark;

  // a power-of-two depth and one that wraps early
  clm_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_depth4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push[0]),
      .i_data (data[0]),
      .i_pop  (pop[0]),
      .i_mark (mark[0])
  );

  clm_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_depth3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push[1]),
      .i_data (data[1]),
      .i_pop  (pop[1]),
      .i_mark (mark[1])
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int marked_out;
  int full_cycles;

  // push harder in some phases so that both fifos fill
  task automatic drive();
    int push_pct;
    push_pct = ((cycle / 2000) % 2 == 0) ? 70 : 35;
    push[0]  = !u_depth4.full && ($urandom_range(99) < push_pct);
    pop[0]   = !u_depth4.empty && ($urandom_range(99) < 50);
    push[1]  = !u_depth3.full && ($urandom_range(99) < push_pct);
    pop[1]   = !u_depth3.empty && ($urandom_range(99) < 50);
    data     = {WIDTH'($urandom), WIDTH'($urandom)};
    mark     = 2'($urandom_range(3));
    if (u_depth4.first_in_r && (u_depth4.first_ahead_r == '0) && pop[0]) marked_out++;
    if (u_depth3.second_in_r && (u_depth3.second_ahead_r == '0) && pop[1]) marked_out++;
    if (u_depth4.full || u_depth3.full) full_cycles++;
  endtask

  initial begin
    marked_out = 0;
    full_cycles = 0;
    push = '0;
    pop = '0;
    mark = '0;
    data = '0;
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic
      if (cycle == RESET_AT) begin
        i_rst_n = 1'b0;
        push = '0;
        pop = '0;
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      @(posedge i_clk);
      #1;
    end

    if (marked_out < 100 || full_cycles < 100)
      $fatal(
          1,
          "FAIL clm_fifo_props_tb: stimulus too weak (%0d marked, %0d full)",
          marked_out,
          full_cycles
      );
    $display("clm_fifo_props_tb: %0d marked words popped, %0d full cycles", marked_out,
             full_cycles);
    $display("PASS clm_fifo_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_fifo_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
