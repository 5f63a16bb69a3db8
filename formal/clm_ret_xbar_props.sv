module clm_ret_xbar_props
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 4,
    parameter int NUM_PORTS = 2,
    parameter int WAIT_BOUND = 8,
    parameter int MAX_LINES = 3,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int WAIT_W = $clog2(WAIT_BOUND + 2),
    localparam int LINES_W = $clog2(MAX_LINES + 1),
    localparam int SIDE_MAX = (NUM_HOSTS > NUM_PORTS) ? NUM_HOSTS : NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // a line received at each port, which joins its host's list at the end of the cycle
    input logic      [NUM_PORTS-1:0]             i_fill_valid,
    input logic      [NUM_PORTS-1:0][HOST_W-1:0] i_fill_host,
    input ret_line_t [NUM_PORTS-1:0]             i_ret,

    // watched request, changed only in reset
    input logic [PORT_IDX_W-1:0] i_watch_port,
    input logic [HOST_IDX_W-1:0] i_watch_host
);

  logic      [NUM_PORTS-1:0][NUM_HOSTS-1:0] req;
  logic      [NUM_PORTS-1:0][NUM_HOSTS-1:0] req_single;
  logic      [NUM_PORTS-1:0]                gnt_valid;
  logic      [NUM_PORTS-1:0][   HOST_W-1:0] gnt_host;
  logic      [NUM_PORTS-1:0][NUM_HOSTS-1:0] gnt_onehot;
  logic      [NUM_PORTS-1:0]                ret_valid;
  logic      [NUM_PORTS-1:0][   HOST_W-1:0] ret_host;
  logic      [NUM_HOSTS-1:0]                host_valid;
  ret_line_t [NUM_HOSTS-1:0]                host_ret;

  clm_ret_xbar #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (req),
      .i_req_single(req_single),
      .i_fill_valid(i_fill_valid),
      .i_fill_host (i_fill_host),
      .o_gnt_valid (gnt_valid),
      .o_gnt_host  (gnt_host),
      .o_gnt_onehot(gnt_onehot),
      .i_ret_valid (ret_valid),
      .i_ret_host  (ret_host),
      .i_ret       (i_ret),
      .o_host_valid(host_valid),
      .o_host_ret  (host_ret)
  );

  // lines waiting per port and host, as the memory port's return lists hold them
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0][LINES_W-1:0] lines_r;
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0]              filled;
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0]              granted;
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0]              fill_room;
  logic [NUM_PORTS-1:0]                             fill_range;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fill_range[p] = !i_fill_valid[p] || (32'(i_fill_host[p]) < NUM_HOSTS);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        filled[p][h]     = i_fill_valid[p] && (i_fill_host[p] == HOST_W'(h));
        granted[p][h]    = gnt_valid[p] && (gnt_host[p] == HOST_W'(h));
        req[p][h]        = (lines_r[p][h] != '0);
        req_single[p][h] = (lines_r[p][h] == LINES_W'(1));
        fill_room[p][h]  = !filled[p][h] || (lines_r[p][h] != LINES_W'(MAX_LINES));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          lines_r[p][h] <= lines_r[p][h] - LINES_W'(granted[p][h]) + LINES_W'(filled[p][h]);
        end
      end
    end
  end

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

  // Reference matching, made in the cycle of its grant on this cycle's ready lines, with the
  // round-robin state kept as the index of the last winner. A search from the position after
  // the last winner matches the crossbar's masks, whose reset value is taken as the last index.
  function automatic int first_from(input logic [SIDE_MAX-1:0] bits, input int count,
                                    input int last);
    int found;
    int index;
    found = -1;
    for (int k = 1; k <= SIDE_MAX; k++) begin
      index = last + k;
      if (index >= count) index = index - count;
      if ((k <= count) && (found < 0) && bits[index]) found = index;
    end
    return found;
  endfunction

  logic [NUM_PORTS-1:0][HOST_IDX_W-1:0] ref_port_last_r;
  logic [NUM_HOSTS-1:0][PORT_IDX_W-1:0] ref_host_last_r;
  int                                   ref_pick          [NUM_PORTS];
  int                                   ref_host_port     [NUM_HOSTS];
  int                                   ref_accept        [NUM_PORTS];
  logic [NUM_PORTS-1:0][HOST_IDX_W-1:0] ref_port_last_nxt;
  logic [NUM_HOSTS-1:0][PORT_IDX_W-1:0] ref_host_last_nxt;
  logic [NUM_PORTS-1:0]                 same_grant;

  always_comb begin
    logic [SIDE_MAX-1:0] named;
    logic [SIDE_MAX-1:0] holding;
    logic [SIDE_MAX-1:0] offers;

    for (int p = 0; p < NUM_PORTS; p++) begin
      ref_pick[p] = first_from(SIDE_MAX'(req[p]), NUM_HOSTS, int'(ref_port_last_r[p]));
    end

    for (int h = 0; h < NUM_HOSTS; h++) begin
      named   = '0;
      holding = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        named[p]   = (ref_pick[p] == h);
        holding[p] = req[p][h];
      end
      if (named != '0) ref_host_port[h] = first_from(named, NUM_PORTS, int'(ref_host_last_r[h]));
      else ref_host_port[h] = first_from(holding, NUM_PORTS, int'(ref_host_last_r[h]));
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      offers = '0;
      for (int h = 0; h < NUM_HOSTS; h++) offers[h] = (ref_host_port[h] == p);
      ref_accept[p] = first_from(offers, NUM_HOSTS, int'(ref_port_last_r[p]));
    end

    ref_port_last_nxt = ref_port_last_r;
    ref_host_last_nxt = ref_host_last_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ref_accept[p] >= 0) begin
        ref_port_last_nxt[p] = HOST_IDX_W'(ref_accept[p]);
        ref_host_last_nxt[ref_accept[p]] = PORT_IDX_W'(p);
      end
      same_grant[p] = (gnt_valid[p] == (ref_accept[p] >= 0)) &&
          (!gnt_valid[p] || (32'(gnt_host[p]) == ref_accept[p]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) ref_port_last_r[p] <= HOST_IDX_W'(NUM_HOSTS - 1);
      for (int h = 0; h < NUM_HOSTS; h++) ref_host_last_r[h] <= PORT_IDX_W'(NUM_PORTS - 1);
    end else begin
      ref_port_last_r <= ref_port_last_nxt;
      ref_host_last_r <= ref_host_last_nxt;
    end
  end

  // grants seen per host: ports granting it now, and the port that granted it last cycle
  logic      [NUM_HOSTS-1:0][NUM_PORTS-1:0] host_grants;
  logic      [NUM_PORTS-1:0]                granted_pair;
  logic      [NUM_PORTS-1:0]                same_onehot;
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
                                          req[p][gnt_host[p][HOST_IDX_W-1:0]]);
      same_onehot[p] = (gnt_onehot[p] == granted[p]);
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

  assign watch_req = req[i_watch_port][i_watch_host];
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

  logic [PORT_IDX_W-1:0] watch_port_r;
  logic [HOST_IDX_W-1:0] watch_host_r;
  logic                  live_r;

  always_ff @(posedge i_clk) begin
    watch_port_r <= i_watch_port;
    watch_host_r <= i_watch_host;
    live_r       <= i_rst_n;
  end

  // round-robin masks are thermometer codes, one cycle ahead of the reference's last winners
  logic [NUM_PORTS-1:0] port_mask_ok;
  logic [NUM_HOSTS-1:0] host_mask_ok;
  logic [NUM_PORTS-1:0] port_mask_ahead;
  logic [NUM_HOSTS-1:0] host_mask_ahead;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_mask
    logic [NUM_HOSTS-1:0] mask;
    logic [NUM_HOSTS-1:0] after_last;
    assign mask = u_dut.port_mask_r[p];
    assign after_last = ~((NUM_HOSTS'(2) << ref_port_last_nxt[p]) - 1'b1);
    assign port_mask_ok[p] = ((mask << 1) & ~mask) == '0;
    assign port_mask_ahead[p] = (mask == after_last) ||
        ((32'(ref_port_last_nxt[p]) == NUM_HOSTS - 1) && (mask == '1));
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_mask
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] after_last;
    assign mask = u_dut.host_mask_r[h];
    assign after_last = ~((NUM_PORTS'(2) << ref_host_last_nxt[h]) - 1'b1);
    assign host_mask_ok[h] = ((mask << 1) & ~mask) == '0;
    assign host_mask_ahead[h] = (mask == after_last) ||
        ((32'(ref_host_last_nxt[h]) == NUM_PORTS - 1) && (mask == '1));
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
  f_fill_range :
  assume property (@(posedge i_clk) fill_range == '1);
  f_fill_room :
  assume property (@(posedge i_clk) fill_room == '1);

  // allocation
  f_host_one_port :
  assert property (@(posedge i_clk) !i_rst_n || (host_single == '1));
  f_grant_requested :
  assert property (@(posedge i_clk) !i_rst_n || (granted_pair == '1));
  f_same_grant :
  assert property (@(posedge i_clk) !i_rst_n || (same_grant == '1));
  f_same_onehot :
  assert property (@(posedge i_clk) !i_rst_n || (same_onehot == '1));

  // data reaches the granted host in the next cycle
  f_route :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || (route_ok == '1));

  // progress
  f_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || (wait_r <= WAIT_W'(WAIT_BOUND)));

  // induction lemmas
  f_lemma_masks :
  assert property (@(posedge i_clk) !i_rst_n || ((port_mask_ok == '1) && (host_mask_ok == '1)));
  f_lemma_ahead :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((port_mask_ahead == '1) && (host_mask_ahead == '1)));
`else
  m_fill_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) fill_range == '1);
  m_fill_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) fill_room == '1);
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
  a_same_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same_grant == '1);
  a_same_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same_onehot == '1);
  a_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> route_ok == '1);
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   watch_req && !watch_gnt |-> ##[1:WAIT_BOUND] watch_gnt);
  a_lemma_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (port_mask_ok == '1) && (host_mask_ok == '1));
  a_lemma_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (port_mask_ahead == '1) && (host_mask_ahead == '1));
`endif

endmodule
