// Error log record of a timeout abort, completed from the context RAM
module atl_ort_log #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned DEST_W = $clog2(NUM_DEST),
    localparam int unsigned GEN_W = atl_pkg::GEN_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic               [      1:0]             capture_valid,
    input  atl_pkg::err_code_e [      1:0]             capture_code,
    input  logic               [      1:0][ TAG_W-1:0] capture_tag,
    input  logic               [      1:0][ GEN_W-1:0] capture_gen,
    input  logic               [      1:0][DEST_W-1:0] capture_dest,
    input  logic                                       port_busy,
    output logic                                       read_en,
    output logic               [TAG_W-1:0]             read_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // The record takes only the AXI ID and address from the context
    input  atl_pkg::atl_ctx_t                          read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       hold,
    output logic               [      1:0]             lost,
           atl_log_if.source                           log
);

  logic                            held_q;
  logic                            reading_q;
  atl_pkg::err_code_e              code_q;
  logic               [ TAG_W-1:0] tag_q;
  logic               [ GEN_W-1:0] gen_q;
  logic               [DEST_W-1:0] dest_q;
  logic                            take;
  logic                            take_lane;

  // Lane 0 first; a record that finds the slot taken is lost
  assign take      = !held_q && (|capture_valid);
  assign take_lane = !capture_valid[0];
  assign lost[0]   = capture_valid[0] && held_q;
  assign lost[1]   = capture_valid[1] && (held_q || capture_valid[0]);

  // The read waits for a cycle in which the matcher leaves the port alone
  assign read_en   = held_q && !reading_q && !port_busy;
  assign read_tag  = tag_q;
  assign hold      = held_q && !reading_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      reading_q <= 1'b0;
    end else begin
      if (take || reading_q) begin
        held_q <= take;
      end
      if (read_en || reading_q) begin
        reading_q <= read_en;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      code_q <= capture_code[take_lane];
      tag_q  <= capture_tag[take_lane];
      gen_q  <= capture_gen[take_lane];
      dest_q <= capture_dest[take_lane];
    end
  end

  // Record out in the cycle the context arrives
  assign log.valid    = reading_q;
  assign log.rec.code = code_q;
  assign log.rec.tag  = atl_pkg::TAG_W'(tag_q);
  assign log.rec.gen  = gen_q;
  assign log.rec.dest = atl_pkg::DEST_W'(dest_q);
  assign log.rec.id   = read_data.id;
  assign log.rec.addr = read_data.addr;

endmodule
