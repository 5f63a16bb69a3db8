module clm_ret_xbar_props
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 4,
    parameter int NUM_PORTS = 2,
    parameter int ROUND_BOUND = 15,
    parameter int CREDIT_BOUND = 10,
    parameter int MAX_LINES = 3,
    parameter int WEIGHT_LIMIT = 2,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int ROUND_W = $clog2(ROUND_BOUND + 2),
    localparam int CREDIT_W = $clog2(CREDIT_BOUND + 2),
    localparam int LINES_W = $clog2(MAX_LINES + 1),
    localparam int SIDE_MAX = (NUM_HOSTS > NUM_PORTS) ? NUM_HOSTS : NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // qos weights, any value up to WEIGHT_LIMIT in any cycle
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] i_weight,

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
      .i_weight    (i_weight),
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

  // The crossbar registers the weights twice and uses them in the matching it makes a cycle
  // before the grant, so the quantum of a grant's cycle is the weight of three cycles before.
  localparam int QUANTUM_DELAY = 3;
  localparam int DEFICIT_W = WEIGHT_W + 4;
  localparam int DEFICIT_MIN = -(2 ** (DEFICIT_W - 1));
  localparam int WEIGHT_MAX = (WEIGHT_LIMIT > 1) ? WEIGHT_LIMIT : 1;
  localparam int QUANTUM_MAX = 4 * WEIGHT_MAX;
  localparam int WAIT_MAX = (1 - DEFICIT_MIN) * (ROUND_BOUND + 1) + CREDIT_BOUND;
  localparam int WAIT_W = $clog2(WAIT_MAX + 2);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  logic     [QUANTUM_DELAY-1:0][NUM_HOSTS-1:0][WEIGHT_W-1:0] weight_r;
  int                                                        quantum        [NUM_HOSTS];
  deficit_t                                                  ref_deficit_r  [NUM_PORTS][NUM_HOSTS];
  deficit_t                                                  ref_deficit_nxt[NUM_PORTS][NUM_HOSTS];
  logic     [    NUM_PORTS-1:0][NUM_HOSTS-1:0]               ref_positive;
  logic     [    NUM_PORTS-1:0][NUM_HOSTS-1:0]               ref_refilled_r;
  logic     [    NUM_PORTS-1:0][NUM_HOSTS-1:0]               ref_refilled_nxt;
  logic     [    NUM_PORTS-1:0][NUM_HOSTS-1:0]               in_round;
  logic     [    NUM_PORTS-1:0]                              new_round;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < QUANTUM_DELAY; s++) begin
        for (int h = 0; h < NUM_HOSTS; h++) weight_r[s][h] <= WEIGHT_RESET;
      end
    end else begin
      weight_r[0] <= i_weight;
      for (int s = 1; s < QUANTUM_DELAY; s++) weight_r[s] <= weight_r[s-1];
    end
  end

  function automatic int quantum_of(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? 4 : 4 * int'(weight);
  endfunction

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) quantum[h] = quantum_of(weight_r[QUANTUM_DELAY-1][h]);
  end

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
    int                  deficit;

    // port proposal, a new round when no requested host has credit left
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        ref_positive[p][h] = (ref_deficit_r[p][h] > 0);
        in_round[p][h]     = req[p][h] && (ref_positive[p][h] || !ref_refilled_r[p][h]);
      end
      new_round[p] = (in_round[p] == '0);
      if (new_round[p]) begin
        ref_pick[p] = first_from(SIDE_MAX'(req[p]), NUM_HOSTS, int'(ref_port_last_r[p]));
      end else begin
        ref_pick[p] = first_from(SIDE_MAX'(in_round[p]), NUM_HOSTS, int'(ref_port_last_r[p]));
      end
    end

    // host grant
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

    // port accept, its own named host first
    for (int p = 0; p < NUM_PORTS; p++) begin
      offers = '0;
      for (int h = 0; h < NUM_HOSTS; h++) offers[h] = (ref_host_port[h] == p);
      if ((ref_pick[p] >= 0) && offers[ref_pick[p]]) ref_accept[p] = ref_pick[p];
      else ref_accept[p] = first_from(offers, NUM_HOSTS, int'(ref_port_last_r[p]));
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

    // Deficits: a new round refills every requested host and clears the credit of the others,
    // a host left out of the refill is refilled with its first accepted grant of the round, and
    // every accepted grant is charged one line.
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        deficit = int'(ref_deficit_r[p][h]);
        if (new_round[p]) begin
          if (req[p][h]) deficit = deficit + quantum[h];
          else if (deficit > 0) deficit = 0;
          ref_refilled_nxt[p][h] = req[p][h];
        end else begin
          if ((ref_accept[p] == h) && !ref_refilled_r[p][h]) deficit = deficit + quantum[h];
          ref_refilled_nxt[p][h] = ref_refilled_r[p][h] || (ref_accept[p] == h);
        end
        if ((ref_accept[p] == h) && (deficit > DEFICIT_MIN)) deficit = deficit - 1;
        ref_deficit_nxt[p][h] = DEFICIT_W'(deficit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) ref_port_last_r[p] <= HOST_IDX_W'(NUM_HOSTS - 1);
      for (int h = 0; h < NUM_HOSTS; h++) ref_host_last_r[h] <= PORT_IDX_W'(NUM_PORTS - 1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int h = 0; h < NUM_HOSTS; h++) ref_deficit_r[p][h] <= '0;
      end
      ref_refilled_r <= '0;
    end else begin
      ref_port_last_r <= ref_port_last_nxt;
      ref_host_last_r <= ref_host_last_nxt;
      ref_deficit_r   <= ref_deficit_nxt;
      ref_refilled_r  <= ref_refilled_nxt;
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
  logic                  watch_req;
  logic                  watch_gnt;
  logic                  watch_wait;
  logic                  watch_credit;
  deficit_t              watch_deficit;
  logic     [WAIT_W-1:0] wait_r;

  assign watch_req = req[i_watch_port][i_watch_host];
  assign watch_gnt = gnt_valid[i_watch_port] && (gnt_host[i_watch_port] == HOST_W'(i_watch_host));
  assign watch_wait = watch_req && !watch_gnt;
  assign watch_deficit = ref_deficit_r[i_watch_port][i_watch_host];
  assign watch_credit = (watch_deficit > 0) || !ref_refilled_r[i_watch_port][i_watch_host];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (watch_wait) begin
      if (wait_r <= WAIT_W'(WAIT_MAX)) wait_r <= wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  // cycles the watched port has gone without a new round, and the watched request has waited
  // with credit
  logic [ ROUND_W-1:0] round_r;
  logic [CREDIT_W-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r <= '0;
    end else if (!new_round[i_watch_port]) begin
      if (round_r <= ROUND_W'(ROUND_BOUND)) round_r <= round_r + 1'b1;
    end else begin
      round_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else if (watch_wait && watch_credit) begin
      if (credit_r <= CREDIT_W'(CREDIT_BOUND)) credit_r <= credit_r + 1'b1;
    end else begin
      credit_r <= '0;
    end
  end

  // The deficit rises by at least one line in every new round of a wait, so a wait that starts
  // at deficit d takes at most 1 - d rounds to reach credit.
  deficit_t start_deficit_r;
  int       rounds_left;
  int       wait_limit;
  int       wait_reach;
  logic     wait_ok;
  logic     wait_reach_ok;

  always_ff @(posedge i_clk) begin
    if (watch_wait && (wait_r == '0)) start_deficit_r <= watch_deficit;
  end

  always_comb begin
    rounds_left = 1 - int'(start_deficit_r);
    if (rounds_left < 0) rounds_left = 0;
    wait_limit = rounds_left * (ROUND_BOUND + 1) + CREDIT_BOUND;
    if (watch_credit) wait_reach = rounds_left * (ROUND_BOUND + 1) + int'(credit_r);
    else
      wait_reach = (int'(watch_deficit) - int'(start_deficit_r)) * (ROUND_BOUND + 1) +
        int'(round_r);
    wait_ok = (int'(wait_r) <= wait_limit);
    wait_reach_ok = (wait_r == '0) || (int'(wait_r) <= wait_reach);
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

  // Deficits agree with the crossbar's one matching ahead, and no credit exceeds a quantum. A
  // host without lines keeps at most a quantum less one, because it lost its last line to a
  // grant, and a host not yet refilled in the round has no credit.
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] deficit_ahead;
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] deficit_range;
  logic [NUM_HOSTS-1:0]                weight_ok;
  logic [NUM_HOSTS-1:0]                weight_kept_ok;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_deficit
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_deficit
      assign deficit_ahead[p][h] = (u_dut.deficit_r[p][h] == ref_deficit_nxt[p][h]) &&
          (u_dut.positive_r[p][h] == (ref_deficit_nxt[p][h] > 0)) &&
          (u_dut.refilled_r[p][h] == ref_refilled_nxt[p][h]);
      assign deficit_range[p][h] = (int'(ref_deficit_r[p][h]) <= QUANTUM_MAX - int'(!req[p][h])) &&
          (ref_refilled_r[p][h] || (ref_deficit_r[p][h] <= 0));
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      weight_ok[h] = (32'(i_weight[h]) <= WEIGHT_LIMIT);
      weight_kept_ok[h] = (u_dut.weight_r[h] == weight_r[0][h]) &&
          (32'(u_dut.quantum_r[h]) == 32'(quantum_of(weight_r[1][h])));
      for (int s = 0; s < QUANTUM_DELAY; s++) begin
        if (32'(weight_r[s][h]) > WEIGHT_MAX) weight_kept_ok[h] = 1'b0;
      end
    end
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

  // A limit on the weights keeps the rounds short enough for the progress bound. The large
  // task leaves every weight free.
  f_weight_range :
  assume property (@(posedge i_clk) weight_ok == '1);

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
  f_round_bound :
  assert property (@(posedge i_clk) !i_rst_n || (round_r <= ROUND_W'(ROUND_BOUND)));
  f_credit_bound :
  assert property (@(posedge i_clk) !i_rst_n || (credit_r <= CREDIT_W'(CREDIT_BOUND)));
  f_wait_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_ok);

  // induction lemmas
  f_lemma_masks :
  assert property (@(posedge i_clk) !i_rst_n || ((port_mask_ok == '1) && (host_mask_ok == '1)));
  f_lemma_ahead :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((port_mask_ahead == '1) && (host_mask_ahead == '1)));
  f_lemma_deficit :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((deficit_ahead == '1) && (deficit_range == '1) && (weight_kept_ok == '1)));
  f_lemma_wait :
  assert property (@(posedge i_clk) !i_rst_n || wait_reach_ok);
`else
  m_fill_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) fill_range == '1);
  m_fill_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) fill_room == '1);
  m_weight_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) weight_ok == '1);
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
  a_round_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !new_round[i_watch_port] |-> ##[1:ROUND_BOUND] new_round[i_watch_port]);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   watch_wait && watch_credit |-> ##[1:CREDIT_BOUND] watch_gnt);
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok);
  a_lemma_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (port_mask_ok == '1) && (host_mask_ok == '1));
  a_lemma_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (port_mask_ahead == '1) && (host_mask_ahead == '1));
  a_lemma_deficit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (deficit_ahead == '1) && (deficit_range == '1) && (weight_kept_ok == '1));
  a_lemma_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_reach_ok);
`endif

endmodule
