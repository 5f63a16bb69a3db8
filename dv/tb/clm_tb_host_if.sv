interface clm_tb_host_if (
    input logic clk
);

  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 51:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic [  1:0] buser;
  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 51:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic [  1:0] ruser;

endinterface
