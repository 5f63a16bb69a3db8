module clm_ret_xbar
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation
    input  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0] i_req,
    output logic [NUM_PORTS-1:0]                o_gnt_valid,
    output logic [NUM_PORTS-1:0][   HOST_W-1:0] o_gnt_host,

    // data, the cycle after the grant
    input  logic      [NUM_PORTS-1:0]             i_ret_valid,
    input  logic      [NUM_PORTS-1:0][HOST_W-1:0] i_ret_host,
    input  ret_line_t [NUM_PORTS-1:0]             i_ret,
    output logic      [NUM_HOSTS-1:0]             o_host_valid,
    output ret_line_t [NUM_HOSTS-1:0]             o_host_ret
);

  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;

  // port side picks
  logic [NUM_PORTS-1:0][ NUM_HOSTS-1:0] port_pick;
  logic [NUM_PORTS-1:0][HOST_IDX_W-1:0] port_pick_host;
  logic [NUM_PORTS-1:0]                 port_pick_valid;

  // host side accepts
  logic [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_req;
  logic [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_accept;
  logic [NUM_HOSTS-1:0][PORT_IDX_W-1:0] host_accept_port;
  logic [NUM_HOSTS-1:0]                 host_accept_valid;

  // data select, from the grant
  logic [NUM_HOSTS-1:0]                 select_valid_r;
  logic [NUM_HOSTS-1:0][PORT_IDX_W-1:0] select_port_r;
  logic [NUM_PORTS-1:0]                 gnt_valid_r;
  logic [NUM_PORTS-1:0][    HOST_W-1:0] gnt_host_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    clm_rr_arb #(
        .N(NUM_HOSTS)
    ) u_port_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_req[p]),
        .i_update   (o_gnt_valid[p]),
        .o_grant    (port_pick[p]),
        .o_grant_idx(port_pick_host[p]),
        .o_valid    (port_pick_valid[p])
    );
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_req[h][p] = port_pick[p][h];
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    clm_rr_arb #(
        .N(NUM_PORTS)
    ) u_host_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (host_req[h]),
        .i_update   (1'b1),
        .o_grant    (host_accept[h]),
        .o_grant_idx(host_accept_port[h]),
        .o_valid    (host_accept_valid[h])
    );
  end

  // grant to a port whose pick was accepted
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_gnt_valid[p] = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        o_gnt_valid[p] = o_gnt_valid[p] || host_accept[h][p];
      end
      o_gnt_host[p] = HOST_W'(port_pick_host[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= '0;
      gnt_valid_r    <= '0;
    end else begin
      select_valid_r <= host_accept_valid;
      gnt_valid_r    <= o_gnt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    select_port_r <= host_accept_port;
    gnt_host_r    <= o_gnt_host;
  end

  // return data mux
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      o_host_valid[h] = select_valid_r[h] && i_ret_valid[select_port_r[h]];
      o_host_ret[h]   = i_ret[select_port_r[h]];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] check_ret_host;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_ret_host[p] = !gnt_valid_r[p] || (i_ret_host[p] == gnt_host_r[p]);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_check
    a_host_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_accept[h]));
  end

  a_pick_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt_valid & ~port_pick_valid) == '0);
  a_data_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid == gnt_valid_r)
  else $error("clm_ret_xbar: return data without a grant in the cycle before");
  a_data_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_ret_host == '1)
  else $error("clm_ret_xbar: return data for another host than granted");
`endif

endmodule
