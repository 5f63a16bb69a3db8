interface clm_tb_mem_if (
    input logic clk
);

  // addresses are carried at 64 bits and the top connects the low DEV_AW bits
  logic         awvalid;
  logic         awready;
  logic [  5:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  5:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  5:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  5:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         ruser;

endinterface
