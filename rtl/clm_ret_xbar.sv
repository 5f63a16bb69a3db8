module clm_ret_xbar
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // qos weights, as the port arbiters take them
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] i_weight,

    // allocation, from the ports' registered return lists
    input  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] i_req,
    input  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] i_req_single,
    input  logic [NUM_PORTS-1:0]                i_fill_valid,
    input  logic [NUM_PORTS-1:0][   HOST_W-1:0] i_fill_host,
    output logic [NUM_PORTS-1:0]                o_gnt_valid,
    output logic [NUM_PORTS-1:0][   HOST_W-1:0] o_gnt_host,
    output logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] o_gnt_onehot,

    // data, the cycle after the grant
    input  logic      [NUM_PORTS-1:0]             i_ret_valid,
    input  logic      [NUM_PORTS-1:0][HOST_W-1:0] i_ret_host,
    input  ret_line_t [NUM_PORTS-1:0]             i_ret,
    output logic      [NUM_HOSTS-1:0]             o_host_valid,
    output ret_line_t [NUM_HOSTS-1:0]             o_host_ret
);

  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int DEFICIT_W = WEIGHT_W + 4;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};
  localparam deficit_t QUANTUM_RESET = deficit_t'({WEIGHT_RESET, 2'b00});
  localparam deficit_t QUANTUM_MAX = deficit_t'({{WEIGHT_W{1'b1}}, 2'b00});

  // return turns, deficit round-robin by weight at each port
  logic     [NUM_HOSTS-1:0][  WEIGHT_W-1:0] weight_r;
  deficit_t                                 quantum_r            [NUM_HOSTS];
  deficit_t                                 deficit_r            [NUM_PORTS] [NUM_HOSTS];
  deficit_t                                 deficit_nxt          [NUM_PORTS] [NUM_HOSTS];
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] positive_r;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] positive_nxt;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] refilled_r;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] refilled_nxt;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] in_round;
  logic     [NUM_PORTS-1:0]                 new_round;

  // round-robin pointers as masks of the positions after the last winner, already moved past
  // the grant now on the outputs
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_mask_r;
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_mask_r;

  // ready lines of the next cycle
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] granted;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] filled;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] req_nxt;

  // port side first choices
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_pick;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_spare;
  logic     [NUM_PORTS-1:0]                 port_own;

  // host side grants
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_pickers;
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_ready;
  logic     [NUM_HOSTS-1:0]                 host_picked;
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_first;
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_spare;
  logic     [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_grant;
  logic     [NUM_HOSTS-1:0][PORT_IDX_W-1:0] host_grant_port;
  logic     [NUM_HOSTS-1:0]                 host_matched;

  // port side accepts
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_offer;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_accept;
  logic     [NUM_PORTS-1:0][HOST_IDX_W-1:0] port_accept_host;

  // grant, made a cycle ahead
  logic     [NUM_PORTS-1:0]                 gnt_valid_nxt;
  logic     [NUM_PORTS-1:0][    HOST_W-1:0] gnt_host_nxt;
  logic     [NUM_PORTS-1:0]                 gnt_valid_r;
  logic     [NUM_PORTS-1:0][    HOST_W-1:0] gnt_host_r;
  logic     [NUM_PORTS-1:0][ NUM_HOSTS-1:0] gnt_onehot_r;

  // data select, with the grant and then with the data
  logic     [NUM_HOSTS-1:0]                 grant_select_valid_r;
  logic     [NUM_HOSTS-1:0][PORT_IDX_W-1:0] grant_select_port_r;
  logic     [NUM_HOSTS-1:0]                 select_valid_r;
  logic     [NUM_HOSTS-1:0][PORT_IDX_W-1:0] select_port_r;

  function automatic logic [NUM_HOSTS-1:0] pick_host(input logic [NUM_HOSTS-1:0] req,
                                                     input logic [NUM_HOSTS-1:0] mask);
    logic [NUM_HOSTS-1:0] masked;
    masked = req & mask;
    return (masked != '0) ? (masked & (~masked + 1'b1)) : (req & (~req + 1'b1));
  endfunction

  function automatic logic [NUM_PORTS-1:0] pick_port(input logic [NUM_PORTS-1:0] req,
                                                     input logic [NUM_PORTS-1:0] mask);
    logic [NUM_PORTS-1:0] masked;
    masked = req & mask;
    return (masked != '0) ? (masked & (~masked + 1'b1)) : (req & (~req + 1'b1));
  endfunction

  // A port's lists change at the end of this cycle by the line it fills and the line the grant
  // on the outputs takes, so the matching below sees the lines the ports will hold when its
  // grant reaches them.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        granted[p][h] = gnt_valid_r[p] && (gnt_host_r[p] == HOST_W'(h));
        filled[p][h]  = i_fill_valid[p] && (i_fill_host[p] == HOST_W'(h));
        req_nxt[p][h] = filled[p][h] || (i_req[p][h] && !(granted[p][h] && i_req_single[p][h]));
      end
    end
  end

  // Each port names the next host of its round, in round-robin order among the hosts it holds
  // lines for whose deficit is positive, and those that had no line when the round began and
  // join it now. When none is left the round ends, every host with a line is refilled, and the
  // port names any host it holds a line for.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_round[p] = req_nxt[p] & (positive_r[p] | ~refilled_r[p]);
      new_round[p] = (in_round[p] == '0);
      port_pick[p] = new_round[p] ? pick_host(req_nxt[p], port_mask_r[p]) :
          pick_host(in_round[p], port_mask_r[p]);
    end
  end

  // a host named by some port grants one of those ports, and a host no port named grants any port
  // holding a line for it, so that a port whose choice went elsewhere can still be served
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_pickers[h][p] = port_pick[p][h];
        host_ready[h][p]   = req_nxt[p][h];
      end
      host_picked[h] = (host_pickers[h] != '0);
      host_first[h]  = pick_port(host_pickers[h], host_mask_r[h]);
      host_spare[h]  = pick_port(host_ready[h], host_mask_r[h]);
      host_grant[h]  = host_picked[h] ? host_first[h] : host_spare[h];
    end
  end

  // a port takes its own choice when granted, and otherwise the next offer in round-robin order
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        port_offer[p][h] = host_grant[h][p];
      end
      port_own[p]      = ((port_offer[p] & port_pick[p]) != '0);
      port_spare[p]    = pick_host(port_offer[p], port_mask_r[p]);
      port_accept[p]   = port_own[p] ? port_pick[p] : port_spare[p];
      gnt_valid_nxt[p] = (port_offer[p] != '0);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_accept_host[p] = '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (port_accept[p][h]) port_accept_host[p] = HOST_IDX_W'(h);
      end
      gnt_host_nxt[p] = HOST_W'(port_accept_host[p]);
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_matched[h] = 1'b0;
      host_grant_port[h] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_matched[h] = host_matched[h] || port_accept[p][h];
        if (host_grant[h][p]) host_grant_port[h] = PORT_IDX_W'(p);
      end
    end
  end

  // weight zero counts as one so that every host keeps a turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_r  <= {NUM_HOSTS{WEIGHT_RESET}};
      quantum_r <= '{default: QUANTUM_RESET};
    end else begin
      weight_r <= i_weight;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        quantum_r[h] <= deficit_t'({(weight_r[h] == '0) ? WEIGHT_W'(1) : weight_r[h], 2'b00});
      end
    end
  end

  // A new round refills the hosts with a line and drops the credit of those without, and such a
  // host is refilled with its first line of the round. Every accepted line is charged, a spare
  // one too, so that a port whose choice went to another port still returns each host its
  // weighted share over the rounds. The charge saturates at the floor.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deficit
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      deficit_t base;
      deficit_t taken;
      deficit_t charged;

      always_comb begin
        if (!new_round[p]) begin
          base = deficit_r[p][h];
        end else if (req_nxt[p][h]) begin
          base = deficit_r[p][h] + quantum_r[h];
        end else begin
          base = positive_r[p][h] ? deficit_t'(0) : deficit_r[p][h];
        end
      end

      assign taken = (new_round[p] || refilled_r[p][h]) ? base : deficit_r[p][h] + quantum_r[h];
      assign charged = (taken == DEFICIT_FLOOR) ? taken : taken - deficit_t'(1);
      assign deficit_nxt[p][h] = port_accept[p][h] ? charged : base;
      assign positive_nxt[p][h] = port_accept[p][h] ? (taken > deficit_t'(1))
          : (base > deficit_t'(0));
      assign refilled_nxt[p][h] = new_round[p] ? req_nxt[p][h]
          : (refilled_r[p][h] || port_accept[p][h]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r  <= '{default: '{default: deficit_t'(0)}};
      positive_r <= '0;
      refilled_r <= '0;
    end else begin
      deficit_r  <= deficit_nxt;
      positive_r <= positive_nxt;
      refilled_r <= refilled_nxt;
    end
  end

  // pointers move past the winner only on an accepted grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_mask_r <= '1;
      host_mask_r <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (gnt_valid_nxt[p]) port_mask_r[p] <= ~((port_accept[p] << 1) - 1'b1);
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (host_matched[h]) host_mask_r[h] <= ~((host_grant[h] << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_valid_r          <= '0;
      gnt_onehot_r         <= '0;
      grant_select_valid_r <= '0;
      select_valid_r       <= '0;
    end else begin
      gnt_valid_r          <= gnt_valid_nxt;
      gnt_onehot_r         <= port_accept;
      grant_select_valid_r <= host_matched;
      select_valid_r       <= grant_select_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    gnt_host_r          <= gnt_host_nxt;
    grant_select_port_r <= host_grant_port;
    select_port_r       <= grant_select_port_r;
  end

  // The grant also leaves one-hot, so that no binary grant bit drives the memory port's whole
  // head multiplexer.
  assign o_gnt_valid  = gnt_valid_r;
  assign o_gnt_host   = gnt_host_r;
  assign o_gnt_onehot = gnt_onehot_r;

  // return data mux
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      o_host_valid[h] = select_valid_r[h] && i_ret_valid[select_port_r[h]];
      o_host_ret[h]   = i_ret[select_port_r[h]];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0]                check_ret_host;
  logic [NUM_PORTS-1:0]                check_gnt_req;
  logic [NUM_PORTS-1:0]                check_gnt_onehot;
  logic [NUM_PORTS-1:0]                check_nxt_req;
  logic [NUM_HOSTS-1:0]                check_host_once;
  logic [NUM_HOSTS-1:0]                check_select;
  logic [NUM_PORTS-1:0]                check_positive;
  logic [NUM_PORTS-1:0]                check_data_valid_r;
  logic [NUM_PORTS-1:0][   HOST_W-1:0] check_data_host_r;
  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] check_req_nxt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_data_valid_r <= '0;
    else check_data_valid_r <= gnt_valid_r;
  end

  always_ff @(posedge i_clk) begin
    check_data_host_r <= gnt_host_r;
    check_req_nxt_r   <= req_nxt;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_ret_host[p] = !check_data_valid_r[p] || (i_ret_host[p] == check_data_host_r[p]);
      check_positive[p] = 1'b1;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if ((positive_r[p][h] != (deficit_r[p][h] > deficit_t'(0))) ||
            (positive_r[p][h] && !refilled_r[p][h]) ||
            (deficit_r[p][h] > QUANTUM_MAX)) begin
          check_positive[p] = 1'b0;
        end
      end
      check_nxt_req[p] = !gnt_valid_nxt[p] || req_nxt[p][port_accept_host[p]];
      check_gnt_req[p] = !o_gnt_valid[p] || ((32'(o_gnt_host[p]) < NUM_HOSTS) &&
                                             i_req[p][o_gnt_host[p][HOST_IDX_W-1:0]]);
      check_gnt_onehot[p] = 1'b1;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (o_gnt_onehot[p][h] != (o_gnt_valid[p] && (o_gnt_host[p] == HOST_W'(h)))) begin
          check_gnt_onehot[p] = 1'b0;
        end
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      check_select[h] = !host_matched[h] || port_accept[host_grant_port[h]][h];
      check_host_once[h] = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = p + 1; q < NUM_PORTS; q++) begin
          if (o_gnt_valid[p] && o_gnt_valid[q] && (o_gnt_host[p] == HOST_W'(h)) &&
              (o_gnt_host[q] == HOST_W'(h))) begin
            check_host_once[h] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_check
    a_host_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_grant[h]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_port_one_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_accept[p]));
    a_fill_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_fill_valid[p] |-> (32'(i_fill_host[p]) < NUM_HOSTS));
  end

  a_deficit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_positive == '1)
  else $error("clm_ret_xbar: deficit flags wrong or deficit above one quantum");
  a_nxt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_nxt_req == '1)
  else $error("clm_ret_xbar: grant made for a host the port will hold no line for");
  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_gnt_req == '1)
  else $error("clm_ret_xbar: grant for a host the port holds no line for");
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_gnt_onehot == '1)
  else $error("clm_ret_xbar: one-hot grant differs from the binary grant");
  a_req_foreseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_req == check_req_nxt_r)
  else $error("clm_ret_xbar: ready lines differ from those foreseen a cycle before");
  a_host_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_host_once == '1)
  else $error("clm_ret_xbar: two ports granted to one host");
  a_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_select == '1)
  else $error("clm_ret_xbar: data select differs from the accepted grant");
  a_data_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid == check_data_valid_r)
  else $error("clm_ret_xbar: return data without a grant in the cycle before");
  a_data_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_ret_host == '1)
  else $error("clm_ret_xbar: return data for another host than granted");
`endif

endmodule
