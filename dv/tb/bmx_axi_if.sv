interface bmx_axi_if (
    input logic clk
);
  logic [  3:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  logic [  3:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
endinterface
