// One message lane as a beat stream; the header is valid on the first beat
interface atl_msg_if #(
    parameter int unsigned DATA_W = atl_pkg::DATA_W
);
  localparam int unsigned STRB_W = DATA_W / 8;

  logic                              valid;
  logic                              ready;
  logic                              sop;
  logic                              eop;
  logic                              vc;
  // Beats of the whole message, valid with sop
  logic [atl_pkg::LEN_W-1:0]         beats_m1;
  atl_pkg::atl_hdr_t                 hdr;
  logic [DATA_W-1:0]                 data;
  logic [STRB_W-1:0]                 be;

  modport source(output valid, sop, eop, vc, beats_m1, hdr, data, be, input ready);
  modport sink(input valid, sop, eop, vc, beats_m1, hdr, data, be, output ready);
  modport monitor(input valid, ready, sop, eop, vc, beats_m1, hdr, data, be);
endinterface
