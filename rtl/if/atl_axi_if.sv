// AXI4 with the block's widths; RUSER and BUSER carry the error code
interface atl_axi_if #(
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned ADDR_W = atl_pkg::AXI_ADDR_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W
);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned USER_W = atl_pkg::ERR_W;

  logic [ID_W-1:0]    awid;
  logic [ADDR_W-1:0]  awaddr;
  logic [7:0]         awlen;
  logic [2:0]         awsize;
  logic [1:0]         awburst;
  logic               awlock;
  logic [3:0]         awcache;
  logic [2:0]         awprot;
  logic               awvalid;
  logic               awready;

  logic [DATA_W-1:0]  wdata;
  logic [STRB_W-1:0]  wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;

  logic [ID_W-1:0]    bid;
  logic [1:0]         bresp;
  logic [USER_W-1:0]  buser;
  logic               bvalid;
  logic               bready;

  logic [ID_W-1:0]    arid;
  logic [ADDR_W-1:0]  araddr;
  logic [7:0]         arlen;
  logic [2:0]         arsize;
  logic [1:0]         arburst;
  logic               arlock;
  logic [3:0]         arcache;
  logic [2:0]         arprot;
  logic               arvalid;
  logic               arready;

  logic [ID_W-1:0]    rid;
  logic [DATA_W-1:0]  rdata;
  logic [1:0]         rresp;
  logic [USER_W-1:0]  ruser;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  // Slave request side (ingress)
  modport slave_req(
      input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awvalid, output awready,
      input wdata, wstrb, wlast, wvalid, output wready,
      input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arvalid, output arready
  );
  // Slave response side (reorder buffer)
  modport slave_rsp(
      output bid, bresp, buser, bvalid, input bready,
      output rid, rdata, rresp, ruser, rlast, rvalid, input rready
  );
  modport master(
      output awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awvalid, input awready,
      output wdata, wstrb, wlast, wvalid, input wready,
      input bid, bresp, buser, bvalid, output bready,
      output arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arvalid, input arready,
      input rid, rdata, rresp, ruser, rlast, rvalid, output rready
  );
endinterface
