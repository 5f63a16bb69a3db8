module clm_pull_net
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // pulls from the memory ports, the head write and the one behind it
    input  logic [NUM_PORTS-1:0]             i_pull_valid,
    input  logic [NUM_PORTS-1:0][HOST_W-1:0] i_pull_host,
    input  logic [NUM_PORTS-1:0][SLOT_W-1:0] i_pull_slot,
    input  logic [NUM_PORTS-1:0]             i_pull_next_valid,
    input  logic [NUM_PORTS-1:0][HOST_W-1:0] i_pull_next_host,
    input  logic [NUM_PORTS-1:0][SLOT_W-1:0] i_pull_next_slot,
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

  // the request each port offers this cycle
  logic   [NUM_PORTS-1:0]                 cand_valid;
  logic   [NUM_PORTS-1:0][    HOST_W-1:0] cand_host;
  logic   [NUM_PORTS-1:0][    SLOT_W-1:0] cand_slot;

  // per host choice among the ports that pull it
  logic   [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_req;
  logic   [NUM_HOSTS-1:0][ NUM_PORTS-1:0] host_grant;
  logic   [NUM_HOSTS-1:0][PORT_IDX_W-1:0] host_grant_port;
  logic   [NUM_HOSTS-1:0]                 host_grant_valid;
  logic   [NUM_PORTS-1:0]                 port_grant;

  // grant, host read and data stages
  logic   [NUM_PORTS-1:0]                 grant_r;
  logic   [NUM_PORTS-1:0][    HOST_W-1:0] grant_host_r;
  logic   [NUM_HOSTS-1:0]                 read_valid_r;
  logic   [NUM_HOSTS-1:0][    SLOT_W-1:0] read_slot_r;
  logic   [NUM_PORTS-1:0]                 fetch_valid_r;
  logic   [NUM_PORTS-1:0][    HOST_W-1:0] fetch_host_r;
  logic   [NUM_PORTS-1:0]                 data_valid_r;
  wline_t [NUM_PORTS-1:0]                 data_r;

  // A port takes a grant the cycle after it is made, so its head request is already granted in
  // the cycle the grant reaches it. The write behind the head is offered in its place.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant_r[p]) begin
        cand_valid[p] = i_pull_next_valid[p];
        cand_host[p]  = i_pull_next_host[p];
        cand_slot[p]  = i_pull_next_slot[p];
      end else begin
        cand_valid[p] = i_pull_valid[p];
        cand_host[p]  = i_pull_host[p];
        cand_slot[p]  = i_pull_slot[p];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        host_req[h][p] = cand_valid[p] && (cand_host[p] == HOST_W'(h));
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
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_grant[p] = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        port_grant[p] = port_grant[p] || host_grant[h][p];
      end
    end
  end

  // grant and host read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r      <= '0;
      read_valid_r <= '0;
    end else begin
      grant_r      <= port_grant;
      read_valid_r <= host_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_grant[p]) grant_host_r[p] <= cand_host[p];
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_grant_valid[h]) read_slot_r[h] <= cand_slot[host_grant_port[h]];
    end
  end

  assign o_pull_ready      = grant_r;
  assign o_host_pull_valid = read_valid_r;
  assign o_host_pull_slot  = read_slot_r;

  // write buffer data arrives the cycle after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= '0;
      data_valid_r  <= '0;
    end else begin
      fetch_valid_r <= grant_r;
      data_valid_r  <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant_r[p]) fetch_host_r[p] <= grant_host_r[p];
      if (fetch_valid_r[p]) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (fetch_host_r[p] == HOST_W'(h)) data_r[p] <= i_host_pull_data[h];
        end
      end
    end
  end

  assign o_data_valid = data_valid_r;
  assign o_data       = data_r;

`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0]             check_served;
  logic [NUM_PORTS-1:0]             cand_seen_r;
  logic [NUM_PORTS-1:0][HOST_W-1:0] cand_host_seen_r;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] cand_slot_seen_r;

  always_ff @(posedge i_clk) begin
    cand_seen_r      <= cand_valid;
    cand_host_seen_r <= cand_host;
    cand_slot_seen_r <= cand_slot;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_served[p] = !grant_r[p];
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (grant_r[p] && (grant_host_r[p] == HOST_W'(h)) && o_host_pull_valid[h] &&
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
                     cand_valid[p] |-> (32'(cand_host[p]) < NUM_HOSTS));

    // the granted request is the port's head when the grant arrives
    a_grant_is_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     grant_r[p] |-> cand_seen_r[p] && i_pull_valid[p] &&
                     (i_pull_host[p] == cand_host_seen_r[p]) &&
                     (i_pull_slot[p] == cand_slot_seen_r[p]))
    else $error("clm_pull_net: port %0d took a grant for another request", p);
  end

  a_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_served == '1)
  else $error("clm_pull_net: grant without the matching write buffer read");
`endif

endmodule
