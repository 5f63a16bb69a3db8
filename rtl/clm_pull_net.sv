module clm_pull_net
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // pulls from the memory ports
    input  logic [NUM_PORTS-1:0]             i_pull_valid,
    input  logic [NUM_PORTS-1:0][HOST_W-1:0] i_pull_host,
    input  logic [NUM_PORTS-1:0][SLOT_W-1:0] i_pull_slot,
    output logic [NUM_PORTS-1:0]             o_pull_ready,

    // write buffer reads, data the cycle after
    output logic   [NUM_HOSTS-1:0]             o_host_pull_valid,
    output logic   [NUM_HOSTS-1:0][SLOT_W-1:0] o_host_pull_slot,
    input  wline_t [NUM_HOSTS-1:0]             i_host_pull_data,

    // data back to the memory ports
    output logic   [NUM_PORTS-1:0] o_data_valid,
    output wline_t [NUM_PORTS-1:0] o_data
);

  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // per host choice among the ports that pull it
  logic   [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_req;
  logic   [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_grant;
  logic   [NUM_HOSTS-1:0][PORT_IDX_W-1:0] host_grant_port;
  logic   [NUM_HOSTS-1:0]                 host_grant_valid;

  // grant and data stages
  logic   [NUM_PORTS-1:0]                 gnt_valid_r;
  logic   [NUM_PORTS-1:0][    HOST_W-1:0] gnt_host_r;
  logic   [NUM_PORTS-1:0]                 data_valid_r;
  wline_t [NUM_PORTS-1:0]                 data_r;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_req[h][p] = i_pull_valid[p] && (i_pull_host[p] == HOST_W'(h));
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
        .o_grant    (host_grant[h]),
        .o_grant_idx(host_grant_port[h]),
        .o_valid    (host_grant_valid[h])
    );

    assign o_host_pull_valid[h] = host_grant_valid[h];
    assign o_host_pull_slot[h]  = i_pull_slot[host_grant_port[h]];
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_pull_ready[p] = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        o_pull_ready[p] = o_pull_ready[p] || host_grant[h][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_valid_r  <= '0;
      data_valid_r <= '0;
    end else begin
      gnt_valid_r  <= o_pull_ready;
      data_valid_r <= gnt_valid_r;
    end
  end

  // host write buffer data arrives the cycle after the grant
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_pull_ready[p]) gnt_host_r[p] <= i_pull_host[p];
      if (gnt_valid_r[p]) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (gnt_host_r[p] == HOST_W'(h)) data_r[p] <= i_host_pull_data[h];
        end
      end
    end
  end

  assign o_data_valid = data_valid_r;
  assign o_data       = data_r;

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] check_served;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_served[p] = !o_pull_ready[p];
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (o_pull_ready[p] && (i_pull_host[p] == HOST_W'(h)) && o_host_pull_valid[h] &&
            (o_host_pull_slot[h] == i_pull_slot[p])) begin
          check_served[p] = 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_check
    a_host_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_grant[h]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_host_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_pull_valid[p] |-> (32'(i_pull_host[p]) < NUM_HOSTS));
  end

  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pull_ready & ~i_pull_valid) == '0);
  a_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_served == '1)
  else $error("clm_pull_net: grant without the matching write buffer read");
`endif

endmodule
