// Flat-port harness around atl_rob for the unit testbench
module atl_rob_tb #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = atl_pkg::DATA_W,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned NUM_CPL = 5
) (
    input logic clk,
    input logic rst_n,
    input logic port_en,

    input  logic               append_valid,
    input  logic [TOKEN_W-1:0] append_token,
    input  logic [   ID_W-1:0] append_id,
    input  logic               append_write,
    input  logic [        1:0] append_len,
    input  logic [        7:0] append_axi_len,
    input  logic               append_reserve,

    output logic                  rsv_return,
    output logic [1:0]            local_return_valid,
    output logic [1:0][LOCAL_W-1:0] local_return_index,

    input logic              beat_valid,
    input logic [ TAG_W-1:0] beat_tag,
    input logic [       1:0] beat_index,
    input logic [DATA_W-1:0] beat_data,

    input logic [NUM_CPL-1:0]              cpl_valid,
    input logic [NUM_CPL-1:0][TOKEN_W-1:0] cpl_token,
    input logic [NUM_CPL-1:0][        3:0] cpl_code,
    input logic [NUM_CPL-1:0]              cpl_prio,

    output logic             ret_valid,
    output logic [TAG_W-1:0] ret_tag,

    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic [       3:0] ruser,
    output logic              rlast,
    output logic              bvalid,
    input  logic              bready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic [       3:0] buser,

    output logic rob_busy
);

  atl_rob_alloc_if #(
      .NUM_TAGS(NUM_TAGS),
      .ID_W    (ID_W)
  ) alloc ();
  atl_rob_data_if #(
      .NUM_TAGS(NUM_TAGS),
      .DATA_W  (DATA_W)
  ) rdata_if ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl[NUM_CPL] ();
  atl_ret_if #(.NUM_TAGS(NUM_TAGS)) ret ();
  atl_axi_if #(
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) axi ();
  atl_pwr_if pwr ();

  assign alloc.append_valid = append_valid;
  assign alloc.append_token = append_token;
  assign alloc.append_id = append_id;
  assign alloc.append_write = append_write;
  assign alloc.append_len = append_len;
  assign alloc.append_axi_len = append_axi_len;
  assign alloc.append_reserve = append_reserve;
  assign rsv_return = alloc.rsv_return;
  assign local_return_valid = alloc.local_return_valid;
  assign local_return_index = alloc.local_return_index;

  assign rdata_if.valid = beat_valid;
  assign rdata_if.tag = beat_tag;
  assign rdata_if.beat = beat_index;
  assign rdata_if.data = beat_data;

  for (genvar i = 0; i < NUM_CPL; i++) begin : g_cpl
    assign cpl[i].valid = cpl_valid[i];
    assign cpl[i].token = cpl_token[i];
    assign cpl[i].code = atl_pkg::err_code_e'(cpl_code[i]);
    assign cpl[i].priority_return = cpl_prio[i];
  end

  assign ret_valid = ret.valid;
  assign ret_tag = ret.tag;

  assign rvalid = axi.rvalid;
  assign axi.rready = rready;
  assign rid = axi.rid;
  assign rdata = axi.rdata;
  assign rresp = axi.rresp;
  assign ruser = axi.ruser;
  assign rlast = axi.rlast;
  assign bvalid = axi.bvalid;
  assign axi.bready = bready;
  assign bid = axi.bid;
  assign bresp = axi.bresp;
  assign buser = axi.buser;

  assign rob_busy = pwr.rob_busy;

  atl_rob #(
      .NUM_TAGS(NUM_TAGS),
      .ID_W    (ID_W),
      .DATA_W  (DATA_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_en     (port_en),
      .alloc       (alloc.rob),
      .rdata       (rdata_if.rob),
      .cpl_match   (cpl[0].rob),
      .cpl_lane0   (cpl[1].rob),
      .cpl_lane1   (cpl[2].rob),
      .cpl_tx_abort(cpl[3].rob),
      .cpl_local   (cpl[4].rob),
      .ret         (ret.rob),
      .axi         (axi.slave_rsp),
      .pwr         (pwr.rob)
  );

endmodule
