// Unit harness of atl_ingress with flat ports and small table, health and ROB models
module tb_ingress #(
    parameter int unsigned NUM_TAGS = 64,
    parameter int unsigned NUM_SLOTS = 64,
    parameter int unsigned RSV_RETURN_DELAY = 3
) (
    input logic clk,
    input logic rst_n,
    input logic port_off,

    // Configuration
    input logic [63:0] aperture_base,
    input logic [ 5:0] window_shift,
    input logic        session_valid,
    input logic [ 3:0] session,
    input logic [ 9:0] src_node,

    // AXI requests
    input  logic         arvalid,
    output logic         arready,
    input  logic [  7:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  2:0] arprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  7:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,

    // Register access to the tables
    input  logic        tbl_req_valid,
    input  logic        tbl_req_write,
    input  logic        tbl_req_sel,
    input  logic [ 9:0] tbl_req_index,
    input  logic [15:0] tbl_req_wdata,
    output logic        tbl_ack,
    output logic [15:0] tbl_ack_rdata,

    // Model controls
    input logic       hset_valid,
    input logic [9:0] hset_dest,
    input logic [1:0] hset_state,
    input logic       free_hold,
    input logic       all_quarantined,
    input logic       ret_valid,
    input logic [8:0] ret_tag,
    input logic       unsent_valid,
    input logic [8:0] unsent_tag,
    input logic       rob_rsv_free,
    input logic [1:0] rob_local_free_valid,
    input logic [2:0] rob_local_free_index_0,
    input logic [2:0] rob_local_free_index_1,
    input logic       hdr_ready,
    input logic       data_ready,
    input logic       lp_block,

    // Drain markers
    input  logic       marker_valid,
    output logic       marker_ready,
    input  logic [9:0] marker_dest,
    input  logic [1:0] marker_num,

    // Observed outputs
    output logic         alloc_valid,
    output logic [  8:0] alloc_tag,
    output logic [  3:0] alloc_gen,
    output logic [  1:0] alloc_tclass,
    output logic         append_valid,
    output logic [  9:0] append_token,
    output logic [  7:0] append_id,
    output logic         append_write,
    output logic [  1:0] append_len,
    output logic [  7:0] append_axi_len,
    output logic         append_reserve,
    output logic         cpl_valid,
    output logic [  9:0] cpl_token,
    output logic [  3:0] cpl_code,
    output logic         tx_req_valid,
    output logic         tx_req_send,
    output logic         tx_req_abort,
    output logic [  8:0] tx_req_tag,
    output logic         tx_grant,
    output logic         tx_discard,
    output logic         hdr_valid,
    output logic [127:0] hdr_hdr,
    output logic         data_valid,
    output logic         data_sop,
    output logic         data_eop,
    output logic [  1:0] data_beats_m1,
    output logic [127:0] data_hdr,
    output logic [511:0] data_data,
    output logic [ 63:0] data_be,
    output logic         axi_activity,
    output logic         ingress_busy,
    output logic [  3:0] local_events,

    // Model returns and the model's own checks
    output logic        rob_rsv_return,
    output logic [ 1:0] rob_local_return_valid,
    output logic [15:0] model_errors
);

  import atl_pkg::*;

  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned NUM_LOCAL = NUM_TAGS / 8;
  localparam int unsigned LOCAL_W = $clog2(NUM_LOCAL);

  atl_cfg_t cfg;
  atl_evt_t evt;
  logic port_en;

  atl_axi_if axi ();
  atl_tbl_if tbl ();
  atl_hlookup_if hl_alloc_next ();
  atl_hlookup_if hl_alloc ();
  atl_hlookup_if hl_tx_next ();
  atl_hlookup_if hl_tx ();
  atl_alloc_if #(.NUM_TAGS(NUM_TAGS)) alloc ();
  atl_rob_alloc_if #(.NUM_TAGS(NUM_TAGS)) rob ();
  atl_cpl_if #(.NUM_TAGS(NUM_TAGS)) cpl ();
  atl_pwr_if pwr ();
  atl_drain_if drain ();
  atl_tx_if #(.NUM_TAGS(NUM_TAGS)) tx ();
  atl_msg_if msg_hdr ();
  atl_msg_if msg_data ();

  always_comb begin
    cfg = '0;
    cfg.aperture_base = aperture_base;
    cfg.window_shift = window_shift;
    cfg.session_valid = session_valid;
    cfg.session = session;
  end

  // Port enable as the top drives it. It rises in the first cycle in which the
  // unit's reset is high and is low while the reset is. port_off takes the port
  // down while the unit runs, as the top does in the cycles before a reset
  // reaches the unit.
  assign port_en = rst_n && !port_off;

  atl_ingress #(
      .NUM_TAGS (NUM_TAGS),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_en      (port_en),
      .cfg          (cfg),
      .src_node     (src_node),
      .evt          (evt),
      .axi          (axi),
      .tbl          (tbl),
      .hl_alloc_next(hl_alloc_next),
      .hl_alloc     (hl_alloc),
      .hl_tx_next   (hl_tx_next),
      .hl_tx        (hl_tx),
      .alloc        (alloc),
      .rob          (rob),
      .cpl          (cpl),
      .pwr          (pwr),
      .drain        (drain),
      .tx           (tx),
      .tx_hdr       (msg_hdr),
      .tx_data      (msg_data)
  );

  // AXI
  assign axi.arvalid = arvalid;
  assign axi.arid = arid;
  assign axi.araddr = araddr;
  assign axi.arlen = arlen;
  assign axi.arsize = arsize;
  assign axi.arburst = arburst;
  assign axi.arlock = 1'b0;
  assign axi.arcache = '0;
  assign axi.arprot = arprot;
  assign arready = axi.arready;
  assign axi.awvalid = awvalid;
  assign axi.awid = awid;
  assign axi.awaddr = awaddr;
  assign axi.awlen = awlen;
  assign axi.awsize = awsize;
  assign axi.awburst = awburst;
  assign axi.awlock = 1'b0;
  assign axi.awcache = '0;
  assign axi.awprot = awprot;
  assign awready = axi.awready;
  assign axi.wvalid = wvalid;
  assign axi.wdata = wdata;
  assign axi.wstrb = wstrb;
  assign axi.wlast = wlast;
  assign wready = axi.wready;

  // Tables
  assign tbl.req_valid = tbl_req_valid;
  assign tbl.req_write = tbl_req_write;
  assign tbl.req_sel = tbl_req_sel;
  assign tbl.req_index = tbl_req_index;
  assign tbl.req_wdata = tbl_req_wdata;
  assign tbl_ack = tbl.ack;
  assign tbl_ack_rdata = tbl.ack_rdata;

  // Cycle watchdog. Every test starts with a reset and runs for a few
  // hundred cycles, so a test still waiting this long after one has hung.
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
      if (cycles_since_reset == WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles since the last reset", WATCHDOG_CYCLES);
      end
    end
  end

  // Health model. Each answer is a flop that loads the state that its
  // destination has after this cycle's change, as the health manager does.
  dest_state_e dest_state[NUM_DEST];

  function automatic dest_state_e state_after(input logic [9:0] dest);
    return (hset_valid && (hset_dest == dest)) ? dest_state_e'(hset_state) : dest_state[dest];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DEST; d++) begin
        dest_state[d] <= DEST_HEALTHY;
      end
      hl_alloc_next.state <= DEST_HEALTHY;
      hl_alloc.state <= DEST_HEALTHY;
      hl_tx_next.state <= DEST_HEALTHY;
      hl_tx.state <= DEST_HEALTHY;
    end else begin
      if (hset_valid) begin
        dest_state[hset_dest] <= dest_state_e'(hset_state);
      end
      hl_alloc_next.state <= state_after(hl_alloc_next.dest);
      hl_alloc.state <= state_after(hl_alloc.dest);
      hl_tx_next.state <= state_after(hl_tx_next.dest);
      hl_tx.state <= state_after(hl_tx.dest);
    end
  end

  // Free list and tag state model
  logic [TAG_W-1:0] free_list[NUM_TAGS];
  logic [TAG_W:0] free_count;
  logic [TAG_W-1:0] free_head;
  logic [TAG_W-1:0] free_tail;
  logic [GEN_W-1:0] gen[NUM_TAGS];
  logic [NUM_TAGS-1:0] unsent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        free_list[t] <= TAG_W'(t);
        gen[t] <= '0;
      end
      free_count <= (TAG_W + 1)'(NUM_TAGS);
      free_head <= '0;
      free_tail <= '0;
      unsent <= '0;
    end else begin
      if (alloc.valid) begin
        free_head <= free_head + 1'b1;
        gen[alloc.tag] <= gen[alloc.tag] + 1'b1;
      end
      if (ret_valid) begin
        free_list[free_tail] <= ret_tag[TAG_W-1:0];
        free_tail <= free_tail + 1'b1;
      end
      if (alloc.valid != ret_valid) begin
        free_count <= alloc.valid ? free_count - 1'b1 : free_count + 1'b1;
      end
      if (unsent_valid) begin
        unsent[unsent_tag[TAG_W-1:0]] <= 1'b1;
      end
      if (tx.discard) begin
        unsent[tx.req_tag] <= 1'b0;
      end
    end
  end

  assign alloc.free_valid = (free_count != '0) && !free_hold;
  assign alloc.free_tag = free_list[free_head];
  assign alloc.free_gen = gen[free_list[free_head]] + 1'b1;
  assign alloc.all_quarantined = all_quarantined;

  assign tx.grant = tx.req_valid && tx.req_send && !tx.req_abort && !unsent[tx.req_tag];
  assign tx.discard = tx.req_valid && (tx.req_abort || unsent[tx.req_tag]);

  // ROB model. The test frees reserved read slots and local tokens with the
  // rob_* inputs, and the model hands them back from flops: a slot after
  // RSV_RETURN_DELAY cycles, a local token one cycle after it was freed. The
  // model counts as an error every reservation or local token that the ingress
  // takes while the model still holds it, and every free of something it
  // does not hold.
  logic [RSV_RETURN_DELAY-1:0] rsv_delay;
  logic [NUM_LOCAL-1:0] local_held;
  logic [1:0][LOCAL_W-1:0] local_free_index;
  logic [1:0][LOCAL_W-1:0] local_return_index;
  int rsv_held;
  int rsv_taken;
  logic [LOCAL_W-1:0] local_taken;

  assign local_free_index[0] = rob_local_free_index_0[LOCAL_W-1:0];
  assign local_free_index[1] = rob_local_free_index_1[LOCAL_W-1:0];
  assign rsv_taken = rob.append_reserve ? int'(rob.append_len) + 1 : 0;
  assign local_taken = LOCAL_W'(cpl.token - (TAG_W + 1)'(NUM_TAGS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_delay <= '0;
      rsv_held <= 0;
      local_held <= '0;
      rob.local_return_valid <= '0;
      model_errors <= '0;
    end else begin
      rsv_delay <= {rsv_delay[RSV_RETURN_DELAY-2:0], rob_rsv_free};
      rsv_held  <= rsv_held + rsv_taken - int'(rob_rsv_free);
      if (rsv_held + rsv_taken > int'(NUM_SLOTS)) begin
        model_errors <= model_errors + 1'b1;
      end
      if (rob_rsv_free && (rsv_held == 0)) begin
        model_errors <= model_errors + 1'b1;
      end
      if (cpl.valid && ((cpl.token < (TAG_W + 1)'(NUM_TAGS)) || local_held[local_taken])) begin
        model_errors <= model_errors + 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (rob_local_free_valid[lane] && !local_held[local_free_index[lane]]) begin
          model_errors <= model_errors + 1'b1;
        end
      end
      if (cpl.valid) begin
        local_held[local_taken] <= 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (rob_local_free_valid[lane]) begin
          local_held[local_free_index[lane]] <= 1'b0;
        end
      end
      rob.local_return_valid <= rob_local_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    local_return_index <= local_free_index;
  end

  assign rob.rsv_return = rsv_delay[RSV_RETURN_DELAY-1];
  assign rob.local_return_index = local_return_index;
  assign rob_rsv_return = rob.rsv_return;
  assign rob_local_return_valid = rob.local_return_valid;

  // Link and power
  assign msg_hdr.ready = hdr_ready;
  assign msg_data.ready = data_ready;
  assign pwr.lp_block = lp_block;
  assign drain.marker_valid = marker_valid;
  assign drain.marker_dest = marker_dest;
  assign drain.marker_num = marker_num;
  assign marker_ready = drain.marker_ready;

  // Observation
  assign alloc_valid = alloc.valid;
  assign alloc_tag = 9'(alloc.tag);
  assign alloc_gen = alloc.gen;
  assign alloc_tclass = alloc.tclass;
  assign append_valid = rob.append_valid;
  assign append_token = 10'(rob.append_token);
  assign append_id = rob.append_id;
  assign append_write = rob.append_write;
  assign append_len = rob.append_len;
  assign append_axi_len = rob.append_axi_len;
  assign append_reserve = rob.append_reserve;
  assign cpl_valid = cpl.valid;
  assign cpl_token = 10'(cpl.token);
  assign cpl_code = cpl.code;
  assign tx_req_valid = tx.req_valid;
  assign tx_req_send = tx.req_send;
  assign tx_req_abort = tx.req_abort;
  assign tx_req_tag = 9'(tx.req_tag);
  assign tx_grant = tx.grant;
  assign tx_discard = tx.discard;
  assign hdr_valid = msg_hdr.valid;
  assign hdr_hdr = msg_hdr.hdr;
  assign data_valid = msg_data.valid;
  assign data_sop = msg_data.sop;
  assign data_eop = msg_data.eop;
  assign data_beats_m1 = msg_data.beats_m1;
  assign data_hdr = msg_data.hdr;
  assign data_data = msg_data.data;
  assign data_be = msg_data.be;
  assign axi_activity = pwr.axi_activity;
  assign ingress_busy = pwr.ingress_busy;
  assign local_events = {
    evt.local_tags_quarantined, evt.local_dest_failed, evt.local_decode, evt.local_unsupported
  };

endmodule
