// Cover points of the health lookups, allocation, the request queue head and the ingress counts
module atl_pipeline_cover #(
    localparam int unsigned NUM_LOOKUPS = 4,
    localparam int unsigned DEST_W = $clog2(atl_pkg::NUM_DEST),
    localparam int unsigned SLOT_CNT_W = $clog2(atl_pkg::NUM_SLOTS + 1),
    localparam int unsigned NUM_LOCAL = atl_pkg::NUM_LOCAL_TOKENS,
    localparam int unsigned LEN_W = atl_pkg::LEN_W
) (
    input logic clk,
    input logic rst_n,

    // Health manager lookups and banks
    input logic                 [      NUM_LOOKUPS-1:0][DEST_W-1:0] lookup_dest,
    input atl_pkg::dest_state_e [      NUM_LOOKUPS-1:0]             lookup_next,
    input atl_pkg::dest_state_e [atl_pkg::NUM_DEST-1:0]             bank_state,

    // Stages 3 and 4
    input logic             s3_adv,
    input logic             s3_link,
    input logic             s4_valid,
    input logic             s4_adv,
    input logic             s4_link,
    input logic             s4_write,
    input logic [LEN_W-1:0] s4_len,
    input logic             link_wanted,
    input logic             alloc_valid,
    input logic             local_dest_failed,

    // Pre-head and head
    input logic head_load,
    input logic pre_marker,
    input logic head_link,
    input logic head_leave,
    input logic h_fresh,
    input logic discard,

    // Ingress counts and their returns
    input logic [SLOT_CNT_W-1:0] rsv_count,
    input logic                  rsv_return,
    input logic                  append_reserve,
    input logic [ NUM_LOCAL-1:0] local_free,
    input logic [           1:0] local_return_valid,
    input logic                  local_take
);
  import atl_pkg::*;

  logic [NUM_LOOKUPS-1:0] forwarded;
  dest_state_e [NUM_LOOKUPS-1:0] bank_now;
  logic stage4_fresh_next;
  logic stage4_held_next;
  logic fail_to_stage4;
  logic drain_to_stage4;
  logic readmit_to_stage4;
  logic reset_seen;

  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // A change of this cycle on the port's destination is in its answer
  for (genvar p = 0; p < NUM_LOOKUPS; p++) begin : g_forward
    assign bank_now[p]  = bank_state[lookup_dest[p]];
    assign forwarded[p] = lookup_next[p] != bank_now[p];
  end

  // Answers that stage 4 judges by in the next cycle
  assign stage4_fresh_next = s3_adv && s3_link;
  assign stage4_held_next = s4_valid && !s4_adv && s4_link;

  assign fail_to_stage4 =
      (stage4_fresh_next && forwarded[0] && (lookup_next[0] == DEST_FAILED) &&
       (bank_now[0] != DEST_DRAINING)) ||
      (stage4_held_next && forwarded[1] && (lookup_next[1] == DEST_FAILED) &&
       (bank_now[1] != DEST_DRAINING));
  assign drain_to_stage4 =
      (stage4_fresh_next && forwarded[0] && (lookup_next[0] == DEST_DRAINING)) ||
      (stage4_held_next && forwarded[1] && (lookup_next[1] == DEST_DRAINING));
  assign readmit_to_stage4 =
      (stage4_fresh_next && forwarded[0] && (lookup_next[0] == DEST_HEALTHY) &&
       (bank_now[0] == DEST_DRAINING)) ||
      (stage4_held_next && forwarded[1] && (lookup_next[1] == DEST_HEALTHY) &&
       (bank_now[1] == DEST_DRAINING));

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || !reset_seen);

  // Forwarding into an answer that is judged next cycle
  c_forward_to_stage4_first :
  cover property (stage4_fresh_next && forwarded[0]);
  c_forward_to_stage4_held :
  cover property (stage4_held_next && forwarded[1]);
  c_forward_to_head_first :
  cover property (head_load && !pre_marker && forwarded[2]);
  c_forward_to_head_held :
  cover property (head_link && !head_leave && forwarded[3]);

  // Destination changes in the allocation cycle
  c_fail_in_alloc_cycle :
  cover property (rst_n && fail_to_stage4 ##1 local_dest_failed);
  c_drain_start_in_alloc_cycle :
  cover property (rst_n && drain_to_stage4 ##1 local_dest_failed);
  c_readmission_in_alloc_cycle :
  cover property (rst_n && readmit_to_stage4 ##1 alloc_valid);

  // Read slots
  c_slot_return_with_reserve :
  cover property (rsv_return && append_reserve);
  c_slots_empty_return_read_waiting :
  cover property ((rsv_count == '0) && rsv_return && s4_valid && link_wanted && !s4_write);
  c_read_goes_on_last_slot :
  cover property (rst_n && s4_valid && link_wanted && !s4_write && !s4_adv && rsv_return &&
                  (rsv_count == SLOT_CNT_W'(s4_len)) ##1 append_reserve);

  // Local tokens
  c_token_return_with_take :
  cover property ((local_return_valid != '0) && local_take);
  c_tokens_all_held_with_return :
  cover property ((local_free == '0) && (local_return_valid != '0));
  c_tokens_all_held_local_waiting :
  cover property ((local_free == '0) && s4_valid && !link_wanted);

  // Request queue head
  c_head_discarded_first_cycle :
  cover property (h_fresh && head_link && discard);

endmodule

bind atl_core atl_pipeline_cover u_pipeline_cover (
    .clk               (clk),
    .rst_n             (&rst_copy_n),
    .lookup_dest       (u_health.lookup_dest),
    .lookup_next       (u_health.lookup_next),
    .bank_state        (u_health.dest_state),
    .s3_adv            (u_ingress.u_pipe.s3_adv),
    .s3_link           (u_ingress.u_pipe.s3.code == '0),
    .s4_valid          (u_ingress.u_pipe.s4_valid),
    .s4_adv            (u_ingress.u_pipe.s4_adv),
    .s4_link           (u_ingress.u_pipe.s4.code == '0),
    .s4_write          (u_ingress.u_pipe.s4.write),
    .s4_len            (u_ingress.u_pipe.s4.axi_len[atl_pkg::LEN_W-1:0]),
    .link_wanted       (u_ingress.u_pipe.link_wanted),
    .alloc_valid       (alloc.valid),
    .local_dest_failed (u_ingress.u_pipe.local_dest_failed),
    .head_load         (u_ingress.u_tx.head_load),
    .pre_marker        (u_ingress.u_tx.pre.marker),
    .head_link         (u_ingress.u_tx.head_link),
    .head_leave        (u_ingress.u_tx.head_leave),
    .h_fresh           (u_ingress.u_tx.h_fresh),
    .discard           (tx.discard),
    .rsv_count         (u_ingress.u_pipe.rsv_count_q),
    .rsv_return        (rob_alloc.rsv_return),
    .append_reserve    (rob_alloc.append_reserve),
    .local_free        (u_ingress.u_pipe.local_free_q),
    .local_return_valid(rob_alloc.local_return_valid),
    .local_take        (cpl_local.valid)
);
