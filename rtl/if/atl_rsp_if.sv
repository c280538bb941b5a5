// Response matcher against the table: context read, then the verdict
interface atl_rsp_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);

  // Context read, data one cycle after ctx_rd_en
  logic                            ctx_rd_en;
  logic [TAG_W-1:0]                ctx_rd_tag;
  atl_pkg::atl_ctx_t               ctx_rd_data;

  // Steal cycle, the table reads the port for its error log and the matcher takes no beat
  logic                            ctx_steal;

  // Response event; fits is the matcher's check of source, type and length against the context
  logic                            evt_valid;
  logic [TAG_W-1:0]                evt_tag;
  logic [atl_pkg::GEN_W-1:0]       evt_gen;
  logic [atl_pkg::SESSION_W-1:0]   evt_session;
  logic                            evt_src_match;
  logic                            evt_fits;

  // Verdict, combinational and applied in the cycle of evt_valid
  atl_pkg::verdict_e               verdict;

  modport matcher(
      output ctx_rd_en, ctx_rd_tag, input ctx_rd_data, ctx_steal,
      output evt_valid, evt_tag, evt_gen, evt_session, evt_src_match, evt_fits,
      input verdict
  );
  modport ort(
      input ctx_rd_en, ctx_rd_tag, output ctx_rd_data, ctx_steal,
      input evt_valid, evt_tag, evt_gen, evt_session, evt_src_match, evt_fits,
      output verdict
  );
  modport monitor(
      input ctx_rd_en, ctx_rd_tag, ctx_rd_data, ctx_steal,
      input evt_valid, evt_tag, evt_gen, evt_session, evt_src_match, evt_fits, verdict
  );
endinterface
