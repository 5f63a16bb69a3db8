module clm_ret_xbar_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int NUM_PORTS = 2;
  localparam int WAIT_BOUND = 6;
  localparam int MAX_LINES = 5;
  localparam int CYCLES = 60000;
  localparam int RESET_EVERY = 20000;
  localparam int WATCHDOG_CYCLES = 120000;

  logic                                  i_clk;
  logic                                  i_rst_n;
  logic      [NUM_PORTS-1:0]             fill_valid;
  logic      [NUM_PORTS-1:0][HOST_W-1:0] fill_host;
  ret_line_t [NUM_PORTS-1:0]             ret;
  logic      [          0:0]             watch_port;
  logic      [          1:0]             watch_host;

  clm_ret_xbar_props #(
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_PORTS (NUM_PORTS),
      .WAIT_BOUND(WAIT_BOUND),
      .MAX_LINES (MAX_LINES)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fill_valid(fill_valid),
      .i_fill_host (fill_host),
      .i_ret       (ret),
      .i_watch_port(watch_port),
      .i_watch_host(watch_host)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int grants;
  int emptied;
  int refilled;
  int longest_wait;

  // each port receives a line for a random host with room in its list, at a load that alternates
  // between heavy and light
  task automatic drive();
    int load;
    int host;
    load = ((cycle / 3000) % 2 == 0) ? 90 : 15;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (u_props.granted[p][h]) begin
          grants++;
          if (u_props.req_single[p][h]) emptied++;
        end
      end
      fill_valid[p] = 1'b0;
      fill_host[p]  = HOST_W'($urandom);
      if ($urandom_range(99) < load) begin
        host = $urandom_range(NUM_HOSTS - 1);
        if (32'(u_props.lines_r[p][host]) < MAX_LINES) begin
          fill_valid[p] = 1'b1;
          fill_host[p]  = HOST_W'(host);
          if (u_props.granted[p][host] && u_props.req_single[p][host]) refilled++;
        end
      end
      ret[p].tag   = TAG_W'($urandom);
      ret[p].slot  = SLOT_W'($urandom);
      ret[p].error = 1'($urandom);
      ret[p].level = LEVEL_W'($urandom);
      for (int w = 0; w < DATA_W / 32; w++) ret[p].data[w*32+:32] = $urandom;
    end
    if (32'(u_props.wait_r) > longest_wait) longest_wait = 32'(u_props.wait_r);
  endtask

  initial begin
    grants = 0;
    emptied = 0;
    refilled = 0;
    longest_wait = 0;
    fill_valid = '0;
    fill_host = '0;
    ret = '0;
    watch_port = 1'($urandom);
    watch_host = 2'($urandom);
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic, the ports dropping their lines with it
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        fill_valid = '0;
        watch_port = 1'($urandom);
        watch_host = 2'($urandom);
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      @(posedge i_clk);
      #1;
    end

    $display("clm_ret_xbar_props_tb: %0d grants, %0d of a last line, %0d of them refilled at once",
             grants, emptied, refilled);
    $display("clm_ret_xbar_props_tb: %0d grants left more lines waiting", grants - emptied);
    $display("clm_ret_xbar_props_tb: longest wait of the watched request %0d cycles", longest_wait);
    if (grants < 1000 || emptied < 100 || refilled < 100 || grants - emptied < 1000 ||
        longest_wait < 2)
      $fatal(1, "FAIL clm_ret_xbar_props_tb: stimulus too weak");
    $display("PASS clm_ret_xbar_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_ret_xbar_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
