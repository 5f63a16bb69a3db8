module clm_ret_xbar_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int NUM_PORTS = 2;
  localparam int WEIGHT_LIMIT = 4;
  localparam int ROUND_BOUND = 127;
  localparam int CREDIT_BOUND = 10;
  localparam int MAX_LINES = 5;
  localparam int CYCLES = 150000;
  localparam int RESET_EVERY = 20000;
  localparam int WATCHDOG_CYCLES = 300000;

  logic                                    i_clk;
  logic                                    i_rst_n;
  logic      [NUM_HOSTS-1:0][WEIGHT_W-1:0] weight;
  logic      [NUM_PORTS-1:0]               fill_valid;
  logic      [NUM_PORTS-1:0][  HOST_W-1:0] fill_host;
  ret_line_t [NUM_PORTS-1:0]               ret;
  logic      [          0:0]               watch_port;
  logic      [          1:0]               watch_host;

  clm_ret_xbar_props #(
      .NUM_HOSTS (NUM_HOSTS),
      .NUM_PORTS (NUM_PORTS),
      .ROUND_BOUND (ROUND_BOUND),
      .CREDIT_BOUND(CREDIT_BOUND),
      .MAX_LINES   (MAX_LINES),
      .WEIGHT_LIMIT(WEIGHT_LIMIT)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_weight    (weight),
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
  int weight_changes;
  int new_rounds;
  int debt_waits;

  // a weight of 1 to 4, now and then 0, which the crossbar takes as 1
  function automatic logic [WEIGHT_W-1:0] draw_weight();
    if ($urandom_range(9) == 0) return '0;
    return WEIGHT_W'($urandom_range(WEIGHT_LIMIT, 1));
  endfunction

  // weights held, changed now and then, or changed in most cycles, in turn
  task automatic drive_weights();
    int chance;
    logic [WEIGHT_W-1:0] next;
    case ((cycle / 1000) % 3)
      0: chance = 0;
      1: chance = 3;
      default: chance = 60;
    endcase
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if ($urandom_range(99) < chance) begin
        next = draw_weight();
        if (next != weight[h]) weight_changes++;
        weight[h] = next;
      end
    end
  endtask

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
    if (u_props.new_round[u_props.i_watch_port]) new_rounds++;
    if (u_props.watch_wait && (u_props.wait_r == '0) && (u_props.watch_deficit < 0)) debt_waits++;
    drive_weights();
  endtask

  initial begin
    grants = 0;
    emptied = 0;
    refilled = 0;
    longest_wait = 0;
    weight_changes = 0;
    new_rounds = 0;
    debt_waits = 0;
    for (int h = 0; h < NUM_HOSTS; h++) weight[h] = draw_weight();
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
    $display("clm_ret_xbar_props_tb: %0d weight changes, %0d new rounds of the watched port",
             weight_changes, new_rounds);
    $display("clm_ret_xbar_props_tb: %0d waits of the watched request began in debt", debt_waits);
    if (grants < 1000 || emptied < 100 || refilled < 100 || grants - emptied < 1000 ||
        longest_wait < 2 || weight_changes < 1000 || new_rounds < 1000 || debt_waits < 100)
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
