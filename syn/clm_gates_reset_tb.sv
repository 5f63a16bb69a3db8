`timescale 1ns / 1ps

module clm_gates_reset_tb
  import clm_pkg::*;
;

  localparam int NUM_HOSTS = SMALL_HOSTS;
  localparam int NUM_PORTS = SMALL_PORTS;
  localparam int DEV_AW = SMALL_DEV_AW;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;

  logic                               clk;
  logic                               rst_n;

  // host ports
  logic [NUM_HOSTS-1:0]               h_awvalid;
  logic [NUM_HOSTS-1:0]               h_awready;
  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] h_awid;
  logic [NUM_HOSTS-1:0][ HADDR_W-1:0] h_awaddr;
  logic [NUM_HOSTS-1:0][         7:0] h_awlen;
  logic [NUM_HOSTS-1:0][         2:0] h_awsize;
  logic [NUM_HOSTS-1:0][         1:0] h_awburst;
  logic [NUM_HOSTS-1:0]               h_awlock;
  logic [NUM_HOSTS-1:0]               h_wvalid;
  logic [NUM_HOSTS-1:0]               h_wready;
  logic [NUM_HOSTS-1:0][  DATA_W-1:0] h_wdata;
  logic [NUM_HOSTS-1:0][  STRB_W-1:0] h_wstrb;
  logic [NUM_HOSTS-1:0]               h_wlast;
  logic [NUM_HOSTS-1:0]               h_bvalid;
  logic [NUM_HOSTS-1:0]               h_bready;
  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] h_bid;
  logic [NUM_HOSTS-1:0][         1:0] h_bresp;
  logic [NUM_HOSTS-1:0][ LEVEL_W-1:0] h_buser;
  logic [NUM_HOSTS-1:0]               h_arvalid;
  logic [NUM_HOSTS-1:0]               h_arready;
  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] h_arid;
  logic [NUM_HOSTS-1:0][ HADDR_W-1:0] h_araddr;
  logic [NUM_HOSTS-1:0][         7:0] h_arlen;
  logic [NUM_HOSTS-1:0][         2:0] h_arsize;
  logic [NUM_HOSTS-1:0][         1:0] h_arburst;
  logic [NUM_HOSTS-1:0]               h_arlock;
  logic [NUM_HOSTS-1:0]               h_rvalid;
  logic [NUM_HOSTS-1:0]               h_rready;
  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] h_rid;
  logic [NUM_HOSTS-1:0][  DATA_W-1:0] h_rdata;
  logic [NUM_HOSTS-1:0][         1:0] h_rresp;
  logic [NUM_HOSTS-1:0]               h_rlast;
  logic [NUM_HOSTS-1:0][ LEVEL_W-1:0] h_ruser;

  // memory ports
  logic [NUM_PORTS-1:0]               m_awvalid;
  logic [NUM_PORTS-1:0]               m_awready;
  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] m_awid;
  logic [NUM_PORTS-1:0][  DEV_AW-1:0] m_awaddr;
  logic [NUM_PORTS-1:0][         7:0] m_awlen;
  logic [NUM_PORTS-1:0][         2:0] m_awsize;
  logic [NUM_PORTS-1:0][         1:0] m_awburst;
  logic [NUM_PORTS-1:0]               m_wvalid;
  logic [NUM_PORTS-1:0]               m_wready;
  logic [NUM_PORTS-1:0][  DATA_W-1:0] m_wdata;
  logic [NUM_PORTS-1:0][  STRB_W-1:0] m_wstrb;
  logic [NUM_PORTS-1:0]               m_wlast;
  logic [NUM_PORTS-1:0]               m_bvalid;
  logic [NUM_PORTS-1:0]               m_bready;
  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] m_bid;
  logic [NUM_PORTS-1:0][         1:0] m_bresp;
  logic [NUM_PORTS-1:0]               m_arvalid;
  logic [NUM_PORTS-1:0]               m_arready;
  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] m_arid;
  logic [NUM_PORTS-1:0][  DEV_AW-1:0] m_araddr;
  logic [NUM_PORTS-1:0][         7:0] m_arlen;
  logic [NUM_PORTS-1:0][         2:0] m_arsize;
  logic [NUM_PORTS-1:0][         1:0] m_arburst;
  logic [NUM_PORTS-1:0]               m_rvalid;
  logic [NUM_PORTS-1:0]               m_rready;
  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] m_rid;
  logic [NUM_PORTS-1:0][  DATA_W-1:0] m_rdata;
  logic [NUM_PORTS-1:0][         1:0] m_rresp;
  logic [NUM_PORTS-1:0]               m_rlast;
  logic [NUM_PORTS-1:0]               m_ruser;

  // management
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic [   APB_AW-1:0]               paddr;
  logic [   APB_DW-1:0]               pwdata;
  logic [   APB_DW-1:0]               prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;

  logic [         63:0]               control;
  int                                 failures;

  clm_pmc_netlist u_netlist (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_h_awvalid(h_awvalid),
      .o_h_awready(h_awready),
      .i_h_awid   (h_awid),
      .i_h_awaddr (h_awaddr),
      .i_h_awlen  (h_awlen),
      .i_h_awsize (h_awsize),
      .i_h_awburst(h_awburst),
      .i_h_awlock (h_awlock),
      .i_h_wvalid (h_wvalid),
      .o_h_wready (h_wready),
      .i_h_wdata  (h_wdata),
      .i_h_wstrb  (h_wstrb),
      .i_h_wlast  (h_wlast),
      .o_h_bvalid (h_bvalid),
      .i_h_bready (h_bready),
      .o_h_bid    (h_bid),
      .o_h_bresp  (h_bresp),
      .o_h_buser  (h_buser),
      .i_h_arvalid(h_arvalid),
      .o_h_arready(h_arready),
      .i_h_arid   (h_arid),
      .i_h_araddr (h_araddr),
      .i_h_arlen  (h_arlen),
      .i_h_arsize (h_arsize),
      .i_h_arburst(h_arburst),
      .i_h_arlock (h_arlock),
      .o_h_rvalid (h_rvalid),
      .i_h_rready (h_rready),
      .o_h_rid    (h_rid),
      .o_h_rdata  (h_rdata),
      .o_h_rresp  (h_rresp),
      .o_h_rlast  (h_rlast),
      .o_h_ruser  (h_ruser),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (m_wready),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .i_m_bvalid (m_bvalid),
      .o_m_bready (m_bready),
      .i_m_bid    (m_bid),
      .i_m_bresp  (m_bresp),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .i_m_rvalid (m_rvalid),
      .o_m_rready (m_rready),
      .i_m_rid    (m_rid),
      .i_m_rdata  (m_rdata),
      .i_m_rresp  (m_rresp),
      .i_m_rlast  (m_rlast),
      .i_m_ruser  (m_ruser),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  // valid inputs are low and payloads unknown, as a master may leave them in reset
  initial begin
    h_awvalid = '0;
    h_wvalid  = '0;
    h_arvalid = '0;
    h_bready  = '1;
    h_rready  = '1;
    h_awid    = 'x;
    h_awaddr  = 'x;
    h_awlen   = 'x;
    h_awsize  = 'x;
    h_awburst = 'x;
    h_awlock  = 'x;
    h_wdata   = 'x;
    h_wstrb   = 'x;
    h_wlast   = 'x;
    h_arid    = 'x;
    h_araddr  = 'x;
    h_arlen   = 'x;
    h_arsize  = 'x;
    h_arburst = 'x;
    h_arlock  = 'x;
    m_awready = '1;
    m_wready  = '1;
    m_arready = '1;
    m_bvalid  = '0;
    m_rvalid  = '0;
    m_bid     = 'x;
    m_bresp   = 'x;
    m_rid     = 'x;
    m_rdata   = 'x;
    m_rresp   = 'x;
    m_rlast   = 'x;
    m_ruser   = 'x;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 'x;
    paddr     = 'x;
    pwdata    = 'x;
  end

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = !clk;
  end

  assign control = {
    h_awready,
    h_wready,
    h_bvalid,
    h_arready,
    h_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    pready,
    pslverr,
    irq
  };

  // every flop and macro starts unknown, reset must make each control output known
  initial begin
    failures = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        failures++;
        $display("cycle %0d after reset: awready %b wready %b bvalid %b arready %b rvalid %b",
                 cycle, h_awready, h_wready, h_bvalid, h_arready, h_rvalid);
        $display("  m_awvalid %b m_wvalid %b m_bready %b m_arvalid %b m_rready %b", m_awvalid,
                 m_wvalid, m_bready, m_arvalid, m_rready);
        $display("  pready %b pslverr %b irq %b", pready, pslverr, irq);
      end
      @(posedge clk);
    end
    if (failures == 0) $display("PASS clm_gates_reset_tb");
    else $display("FAIL clm_gates_reset_tb: %0d cycles with unknown control outputs", failures);
    $finish;
  end

endmodule
