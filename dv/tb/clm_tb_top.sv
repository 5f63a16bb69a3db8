`timescale 1ns / 1ps

module clm_tb_top
  import clm_tb_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384
) ();

  logic clk = 1'b0;

  always #5 clk = ~clk;

  clm_tb_apb_if apb_if (.clk(clk));
  clm_tb_host_if host_if[NUM_HOSTS] (.clk(clk));
  clm_tb_mem_if mem_if[NUM_PORTS] (.clk(clk));

  // host ports
  logic                  [NUM_HOSTS-1:0]             h_awvalid;
  logic                  [NUM_HOSTS-1:0]             h_awready;
  logic                  [NUM_HOSTS-1:0][       7:0] h_awid;
  logic                  [NUM_HOSTS-1:0][      51:0] h_awaddr;
  logic                  [NUM_HOSTS-1:0][       7:0] h_awlen;
  logic                  [NUM_HOSTS-1:0][       2:0] h_awsize;
  logic                  [NUM_HOSTS-1:0][       1:0] h_awburst;
  logic                  [NUM_HOSTS-1:0]             h_awlock;
  logic                  [NUM_HOSTS-1:0]             h_wvalid;
  logic                  [NUM_HOSTS-1:0]             h_wready;
  logic                  [NUM_HOSTS-1:0][     511:0] h_wdata;
  logic                  [NUM_HOSTS-1:0][      63:0] h_wstrb;
  logic                  [NUM_HOSTS-1:0]             h_wlast;
  logic                  [NUM_HOSTS-1:0]             h_bvalid;
  logic                  [NUM_HOSTS-1:0]             h_bready;
  logic                  [NUM_HOSTS-1:0][       7:0] h_bid;
  logic                  [NUM_HOSTS-1:0][       1:0] h_bresp;
  logic                  [NUM_HOSTS-1:0][       1:0] h_buser;
  logic                  [NUM_HOSTS-1:0]             h_arvalid;
  logic                  [NUM_HOSTS-1:0]             h_arready;
  logic                  [NUM_HOSTS-1:0][       7:0] h_arid;
  logic                  [NUM_HOSTS-1:0][      51:0] h_araddr;
  logic                  [NUM_HOSTS-1:0][       7:0] h_arlen;
  logic                  [NUM_HOSTS-1:0][       2:0] h_arsize;
  logic                  [NUM_HOSTS-1:0][       1:0] h_arburst;
  logic                  [NUM_HOSTS-1:0]             h_arlock;
  logic                  [NUM_HOSTS-1:0]             h_rvalid;
  logic                  [NUM_HOSTS-1:0]             h_rready;
  logic                  [NUM_HOSTS-1:0][       7:0] h_rid;
  logic                  [NUM_HOSTS-1:0][     511:0] h_rdata;
  logic                  [NUM_HOSTS-1:0][       1:0] h_rresp;
  logic                  [NUM_HOSTS-1:0]             h_rlast;
  logic                  [NUM_HOSTS-1:0][       1:0] h_ruser;

  // memory ports
  logic                  [NUM_PORTS-1:0]             m_awvalid;
  logic                  [NUM_PORTS-1:0]             m_awready;
  logic                  [NUM_PORTS-1:0][       5:0] m_awid;
  logic                  [NUM_PORTS-1:0][DEV_AW-1:0] m_awaddr;
  logic                  [NUM_PORTS-1:0][       7:0] m_awlen;
  logic                  [NUM_PORTS-1:0][       2:0] m_awsize;
  logic                  [NUM_PORTS-1:0][       1:0] m_awburst;
  logic                  [NUM_PORTS-1:0]             m_wvalid;
  logic                  [NUM_PORTS-1:0]             m_wready;
  logic                  [NUM_PORTS-1:0][     511:0] m_wdata;
  logic                  [NUM_PORTS-1:0][      63:0] m_wstrb;
  logic                  [NUM_PORTS-1:0]             m_wlast;
  logic                  [NUM_PORTS-1:0]             m_bvalid;
  logic                  [NUM_PORTS-1:0]             m_bready;
  logic                  [NUM_PORTS-1:0][       5:0] m_bid;
  logic                  [NUM_PORTS-1:0][       1:0] m_bresp;
  logic                  [NUM_PORTS-1:0]             m_arvalid;
  logic                  [NUM_PORTS-1:0]             m_arready;
  logic                  [NUM_PORTS-1:0][       5:0] m_arid;
  logic                  [NUM_PORTS-1:0][DEV_AW-1:0] m_araddr;
  logic                  [NUM_PORTS-1:0][       7:0] m_arlen;
  logic                  [NUM_PORTS-1:0][       2:0] m_arsize;
  logic                  [NUM_PORTS-1:0][       1:0] m_arburst;
  logic                  [NUM_PORTS-1:0]             m_rvalid;
  logic                  [NUM_PORTS-1:0]             m_rready;
  logic                  [NUM_PORTS-1:0][       5:0] m_rid;
  logic                  [NUM_PORTS-1:0][     511:0] m_rdata;
  logic                  [NUM_PORTS-1:0][       1:0] m_rresp;
  logic                  [NUM_PORTS-1:0]             m_rlast;
  logic                  [NUM_PORTS-1:0]             m_ruser;

  virtual clm_tb_host_if                             host_vif  [MAX_HOSTS];
  virtual clm_tb_mem_if                              mem_vif   [MAX_PORTS];

  // interface wiring
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign h_awvalid[h] = host_if[h].awvalid;
    assign host_if[h].awready = h_awready[h];
    assign h_awid[h] = host_if[h].awid;
    assign h_awaddr[h] = host_if[h].awaddr;
    assign h_awlen[h] = host_if[h].awlen;
    assign h_awsize[h] = host_if[h].awsize;
    assign h_awburst[h] = host_if[h].awburst;
    assign h_awlock[h] = host_if[h].awlock;
    assign h_wvalid[h] = host_if[h].wvalid;
    assign host_if[h].wready = h_wready[h];
    assign h_wdata[h] = host_if[h].wdata;
    assign h_wstrb[h] = host_if[h].wstrb;
    assign h_wlast[h] = host_if[h].wlast;
    assign host_if[h].bvalid = h_bvalid[h];
    assign h_bready[h] = host_if[h].bready;
    assign host_if[h].bid = h_bid[h];
    assign host_if[h].bresp = h_bresp[h];
    assign host_if[h].buser = h_buser[h];
    assign h_arvalid[h] = host_if[h].arvalid;
    assign host_if[h].arready = h_arready[h];
    assign h_arid[h] = host_if[h].arid;
    assign h_araddr[h] = host_if[h].araddr;
    assign h_arlen[h] = host_if[h].arlen;
    assign h_arsize[h] = host_if[h].arsize;
    assign h_arburst[h] = host_if[h].arburst;
    assign h_arlock[h] = host_if[h].arlock;
    assign host_if[h].rvalid = h_rvalid[h];
    assign h_rready[h] = host_if[h].rready;
    assign host_if[h].rid = h_rid[h];
    assign host_if[h].rdata = h_rdata[h];
    assign host_if[h].rresp = h_rresp[h];
    assign host_if[h].rlast = h_rlast[h];
    assign host_if[h].ruser = h_ruser[h];

    initial begin
      host_if[h].awvalid = 1'b0;
      host_if[h].wvalid = 1'b0;
      host_if[h].arvalid = 1'b0;
      host_if[h].rready = 1'b0;
      host_if[h].bready = 1'b0;
      host_vif[h] = host_if[h];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign mem_if[p].awvalid = m_awvalid[p];
    assign m_awready[p] = mem_if[p].awready;
    assign mem_if[p].awid = m_awid[p];
    assign mem_if[p].awaddr = 64'(m_awaddr[p]);
    assign mem_if[p].awlen = m_awlen[p];
    assign mem_if[p].awsize = m_awsize[p];
    assign mem_if[p].awburst = m_awburst[p];
    assign mem_if[p].wvalid = m_wvalid[p];
    assign m_wready[p] = mem_if[p].wready;
    assign mem_if[p].wdata = m_wdata[p];
    assign mem_if[p].wstrb = m_wstrb[p];
    assign mem_if[p].wlast = m_wlast[p];
    assign m_bvalid[p] = mem_if[p].bvalid;
    assign mem_if[p].bready = m_bready[p];
    assign m_bid[p] = mem_if[p].bid;
    assign m_bresp[p] = mem_if[p].bresp;
    assign mem_if[p].arvalid = m_arvalid[p];
    assign m_arready[p] = mem_if[p].arready;
    assign mem_if[p].arid = m_arid[p];
    assign mem_if[p].araddr = 64'(m_araddr[p]);
    assign mem_if[p].arlen = m_arlen[p];
    assign mem_if[p].arsize = m_arsize[p];
    assign mem_if[p].arburst = m_arburst[p];
    assign m_rvalid[p] = mem_if[p].rvalid;
    assign mem_if[p].rready = m_rready[p];
    assign m_rid[p] = mem_if[p].rid;
    assign m_rdata[p] = mem_if[p].rdata;
    assign m_rresp[p] = mem_if[p].rresp;
    assign m_rlast[p] = mem_if[p].rlast;
    assign m_ruser[p] = mem_if[p].ruser;

    initial begin
      mem_if[p].arready = 1'b0;
      mem_if[p].awready = 1'b0;
      mem_if[p].wready = 1'b0;
      mem_if[p].rvalid = 1'b0;
      mem_if[p].bvalid = 1'b0;
      mem_vif[p] = mem_if[p];
    end
  end

  clm_pmc #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW(DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES(OWN_ENTRIES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(apb_if.rst_n),
      .i_h_awvalid(h_awvalid),
      .o_h_awready(h_awready),
      .i_h_awid(h_awid),
      .i_h_awaddr(h_awaddr),
      .i_h_awlen(h_awlen),
      .i_h_awsize(h_awsize),
      .i_h_awburst(h_awburst),
      .i_h_awlock(h_awlock),
      .i_h_wvalid(h_wvalid),
      .o_h_wready(h_wready),
      .i_h_wdata(h_wdata),
      .i_h_wstrb(h_wstrb),
      .i_h_wlast(h_wlast),
      .o_h_bvalid(h_bvalid),
      .i_h_bready(h_bready),
      .o_h_bid(h_bid),
      .o_h_bresp(h_bresp),
      .o_h_buser(h_buser),
      .i_h_arvalid(h_arvalid),
      .o_h_arready(h_arready),
      .i_h_arid(h_arid),
      .i_h_araddr(h_araddr),
      .i_h_arlen(h_arlen),
      .i_h_arsize(h_arsize),
      .i_h_arburst(h_arburst),
      .i_h_arlock(h_arlock),
      .o_h_rvalid(h_rvalid),
      .i_h_rready(h_rready),
      .o_h_rid(h_rid),
      .o_h_rdata(h_rdata),
      .o_h_rresp(h_rresp),
      .o_h_rlast(h_rlast),
      .o_h_ruser(h_ruser),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_awid(m_awid),
      .o_m_awaddr(m_awaddr),
      .o_m_awlen(m_awlen),
      .o_m_awsize(m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_wvalid(m_wvalid),
      .i_m_wready(m_wready),
      .o_m_wdata(m_wdata),
      .o_m_wstrb(m_wstrb),
      .o_m_wlast(m_wlast),
      .i_m_bvalid(m_bvalid),
      .o_m_bready(m_bready),
      .i_m_bid(m_bid),
      .i_m_bresp(m_bresp),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .o_m_arid(m_arid),
      .o_m_araddr(m_araddr),
      .o_m_arlen(m_arlen),
      .o_m_arsize(m_arsize),
      .o_m_arburst(m_arburst),
      .i_m_rvalid(m_rvalid),
      .o_m_rready(m_rready),
      .i_m_rid(m_rid),
      .i_m_rdata(m_rdata),
      .i_m_rresp(m_rresp),
      .i_m_rlast(m_rlast),
      .i_m_ruser(m_ruser),
      .i_psel(apb_if.psel),
      .i_penable(apb_if.penable),
      .i_pwrite(apb_if.pwrite),
      .i_paddr(apb_if.paddr),
      .i_pwdata(apb_if.pwdata),
      .o_prdata(apb_if.prdata),
      .o_pready(apb_if.pready),
      .o_pslverr(apb_if.pslverr),
      .o_irq(apb_if.irq)
  );

  clm_tb_env  env;
  clm_tb_test test;

  initial begin
    apb_if.rst_n = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    #1;
    env  = new(NUM_HOSTS, NUM_PORTS, DEV_AW, FMAP_ENTRIES, OWN_ENTRIES, apb_if, host_vif, mem_vif);
    test = clm_tb_create_test(env.test_name, env);
    if (test == null) clm_tb_fail($sformatf("unknown test %s", env.test_name));
    $display("running %s, seed %0d, %0d hosts, %0d ports", env.test_name, env.seed, NUM_HOSTS,
             NUM_PORTS);
    test.body();
    if (!test.own_finish) env.finish();
  end

  always @(posedge clk) if (env != null) env.on_posedge();

  always @(negedge clk) if (env != null) env.on_negedge();

  // port rules around reset, from the second edge of a reset on
  logic rst_held = 1'b0;

  always @(posedge clk) rst_held <= !apb_if.rst_n;

  assert property (@(posedge clk) !apb_if.rst_n && rst_held |-> h_awready == '0 && h_wready == '0 && h_arready == '0)
  else $fatal(1, "host port ready in reset");

  assert property (@(posedge clk) !apb_if.rst_n && rst_held |-> m_awvalid == '0 && m_wvalid == '0 && m_arvalid == '0)
  else $fatal(1, "memory port valid in reset");

endmodule
