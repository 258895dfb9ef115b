// Testbench views of the ndb_top ports, sized for the full build

interface ndb_lane_tb_if (
    input logic clk
);
  logic         rst_n;
  logic [767:0] lane_data;
  logic [ 15:0] lane_valid;
  logic [ 15:0] lane_marker;
  logic         frame_pulse;
endinterface

interface ndb_axis_tb_if (
    input logic clk
);
  logic [255:0] tdata;
  logic [  3:0] tvalid;
  logic [  3:0] tready;
  logic [ 31:0] tuser;
endinterface

interface ndb_apb_tb_if (
    input logic clk
);
  logic [17:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface ndb_axi_tb_if (
    input logic clk
);
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface
