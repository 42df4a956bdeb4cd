// AXI4 manager port as seen by the testbench, with IDs as wide as the widest block's.
interface shr_axi_if (
    input logic clk,
    input logic rst_n
);

  logic [6:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;

  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;

  logic [6:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  logic [6:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;

  logic [6:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  longint unsigned cycle;  // clock edges since time zero
  logic jobs_pending;  // a rung job has not completed, for checkers that measure per job

endinterface
