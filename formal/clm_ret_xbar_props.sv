module clm_ret_xbar_props
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 4,
    parameter int NUM_PORTS = 2,
    parameter int WAIT_BOUND = 8,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int WAIT_W = $clog2(WAIT_BOUND + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [NUM_PORTS-1:0][NUM_HOSTS-1:0] i_req,
    input ret_line_t [NUM_PORTS-1:0]                i_ret,

    // watched request, changed only in reset
    input logic [PORT_IDX_W-1:0] i_watch_port,
    input logic [HOST_IDX_W-1:0] i_watch_host
);

  logic      [NUM_PORTS-1:0]             gnt_valid;
  logic      [NUM_PORTS-1:0][HOST_W-1:0] gnt_host;
  logic      [NUM_PORTS-1:0]             ret_valid;
  logic      [NUM_PORTS-1:0][HOST_W-1:0] ret_host;
  logic      [NUM_HOSTS-1:0]             host_valid;
  ret_line_t [NUM_HOSTS-1:0]             host_ret;

  clm_ret_xbar #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_req),
      .o_gnt_valid (gnt_valid),
      .o_gnt_host  (gnt_host),
      .i_ret_valid (ret_valid),
      .i_ret_host  (ret_host),
      .i_ret       (i_ret),
      .o_host_valid(host_valid),
      .o_host_ret  (host_ret)
  );

  // each port returns the line of its grant in the next cycle, as the memory port does
  logic [NUM_PORTS-1:0]             gnt_valid_r;
  logic [NUM_PORTS-1:0][HOST_W-1:0] gnt_host_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_valid_r <= '0;
    end else begin
      gnt_valid_r <= gnt_valid;
    end
  end

  always_ff @(posedge i_clk) gnt_host_r <= gnt_host;

  assign ret_valid = gnt_valid_r;
  assign ret_host  = gnt_host_r;

  // grants seen per host: ports granting it now, and the port that granted it last cycle
  logic      [NUM_HOSTS-1:0][NUM_PORTS-1:0] host_grants;
  logic      [NUM_PORTS-1:0]                granted_pair;
  logic      [NUM_HOSTS-1:0]                expect_valid;
  ret_line_t [NUM_HOSTS-1:0]                expect_ret;
  logic      [NUM_HOSTS-1:0]                host_single;
  logic      [NUM_HOSTS-1:0]                route_ok;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_grants[h][p] = gnt_valid[p] && (gnt_host[p] == HOST_W'(h));
      end
      host_single[h] = ((host_grants[h] & (host_grants[h] - 1'b1)) == '0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      granted_pair[p] = !gnt_valid[p] || ((32'(gnt_host[p]) < NUM_HOSTS) &&
                                          i_req[p][gnt_host[p][HOST_IDX_W-1:0]]);
    end
    expect_valid = '0;
    expect_ret   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (gnt_valid_r[p] && (gnt_host_r[p] == HOST_W'(h))) begin
          expect_valid[h] = 1'b1;
          expect_ret[h]   = i_ret[p];
        end
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      route_ok[h] = (host_valid[h] == expect_valid[h]) &&
          (!expect_valid[h] || (host_ret[h] == expect_ret[h]));
    end
  end

  // consecutive cycles the watched request has waited without a grant
  logic              watch_req;
  logic              watch_gnt;
  logic [WAIT_W-1:0] wait_r;

  assign watch_req = i_req[i_watch_port][i_watch_host];
  assign watch_gnt = gnt_valid[i_watch_port] && (gnt_host[i_watch_port] == HOST_W'(i_watch_host));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (watch_req && !watch_gnt) begin
      if (wait_r <= WAIT_W'(WAIT_BOUND)) wait_r <= wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  // inputs as last seen
  logic [ NUM_PORTS-1:0][NUM_HOSTS-1:0] req_r;
  logic [ NUM_PORTS-1:0][NUM_HOSTS-1:0] held_req;
  logic [PORT_IDX_W-1:0]                watch_port_r;
  logic [HOST_IDX_W-1:0]                watch_host_r;
  logic                                 live_r;

  always_ff @(posedge i_clk) begin
    req_r        <= i_req;
    watch_port_r <= i_watch_port;
    watch_host_r <= i_watch_host;
    live_r       <= i_rst_n;
  end

  // a request stays up until it is granted, as a ready line does
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        held_req[p][h] = !req_r[p][h] || i_req[p][h];
      end
    end
  end

  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] granted_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        granted_r[p][h] <= gnt_valid[p] && (gnt_host[p] == HOST_W'(h));
      end
    end
  end

  logic requests_held;

  assign requests_held = ((req_r & ~granted_r & ~i_req) == '0);

  // round-robin masks are thermometer codes
  logic [NUM_PORTS-1:0] port_mask_ok;
  logic [NUM_HOSTS-1:0] host_mask_ok;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_mask
    logic [NUM_HOSTS-1:0] mask;
    assign mask = u_dut.port_mask_r[p];
    assign port_mask_ok[p] = ((mask << 1) & ~mask) == '0;
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_mask
    logic [NUM_PORTS-1:0] mask;
    assign mask = u_dut.host_mask_r[h];
    assign host_mask_ok[h] = ((mask << 1) & ~mask) == '0;
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_watch_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n ||
                   ((i_watch_port == watch_port_r) && (i_watch_host == watch_host_r)));
  f_watch_range :
  assume property (@(posedge i_clk) (32'(i_watch_port) < NUM_PORTS) &&
                   (32'(i_watch_host) < NUM_HOSTS));
  f_requests_held :
  assume property (@(posedge i_clk) !i_rst_n || !live_r || requests_held);

  // allocation
  f_host_one_port :
  assert property (@(posedge i_clk) !i_rst_n || (host_single == '1));
  f_grant_requested :
  assert property (@(posedge i_clk) !i_rst_n || (granted_pair == '1));

  // data reaches the granted host in the next cycle
  f_route :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || (route_ok == '1));

  // progress
  f_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || (wait_r <= WAIT_W'(WAIT_BOUND)));

  // induction lemma
  f_lemma_masks :
  assert property (@(posedge i_clk) !i_rst_n || ((port_mask_ok == '1) && (host_mask_ok == '1)));
`else
  m_requests_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> requests_held);
  m_watch_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $stable(
      i_watch_port
  ) && $stable(
      i_watch_host
  ));

  a_host_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_single == '1);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted_pair == '1);
  a_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> route_ok == '1);
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   watch_req && !watch_gnt |-> ##[1:WAIT_BOUND] watch_gnt);
  a_lemma_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (port_mask_ok == '1) && (host_mask_ok == '1));
`endif

endmodule
