// Reorder buffer credits held by ingress against the buffer's own events, bound to atl_core
module atl_credit_chk #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned NUM_SLOTS = atl_pkg::NUM_SLOTS,
    parameter int unsigned RELEASE_DELAY = 2,
    parameter int unsigned SLOT_WAIT = 3,
    parameter int unsigned TOKEN_WAIT = 2,
    localparam int unsigned TAG_W = $clog2(NUM_TAGS),
    localparam int unsigned TOKEN_W = TAG_W + 1,
    localparam int unsigned NUM_LOCAL = NUM_TAGS / 8,
    localparam int unsigned LOCAL_W = (NUM_LOCAL > 1) ? $clog2(NUM_LOCAL) : 1,
    localparam int unsigned COUNT_W = $clog2(NUM_SLOTS) + 1,
    localparam int unsigned LEN_W = atl_pkg::LEN_W
) (
    input logic clk,
    input logic ingress_rst_n,
    input logic rob_rst_n,

    // Credits as ingress holds them
    input logic [  COUNT_W-1:0] rsv_count,
    input logic [NUM_LOCAL-1:0] local_free,

    // Events of the reorder buffer
    input logic               append_valid,
    input logic [TOKEN_W-1:0] append_token,
    input logic               append_reserve,
    input logic [  LEN_W-1:0] append_len,
    input logic               r_release,
    input logic               r_done_valid,
    input logic [TOKEN_W-1:0] r_done_token,
    input logic               b_done_valid,
    input logic [TOKEN_W-1:0] b_done_token,

    // Tokens and returns in flight in the reorder buffer
    input logic [        TOKEN_W:0] inflight,
    input logic [RELEASE_DELAY-1:0] release_line,
    input logic [              1:0] local_return_valid,

    // Allocation stage of ingress
    input logic             s4_valid,
    input logic             s4_write,
    input logic [LEN_W-1:0] s4_len,
    input logic             link_wanted,
    input logic             tag_free,
    input logic             queue_ready,
    input logic             lp_block,
    input logic             link_go,
    input logic             local_go
);

  localparam int unsigned HELD_W = COUNT_W + 1;

  logic rst_n;
  logic reset_seen;

  assign rst_n = ingress_rst_n && rob_rst_n;

  // Assertions wait for the first reset
  atl_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Beats reserved and not yet released, local tokens appended and not yet done
  logic [   HELD_W-1:0]              rsv_held_q;
  logic [   HELD_W-1:0]              rsv_take;
  logic [NUM_LOCAL-1:0]              local_held_q;
  logic                              append_local;
  logic [  LOCAL_W-1:0]              append_index;
  logic [          1:0]              done_local;
  logic [          1:0][LOCAL_W-1:0] done_index;

  assign rsv_take = (append_valid && append_reserve) ? HELD_W'(append_len) + 1'b1 : '0;
  assign append_local = append_valid && append_token >= TOKEN_W'(NUM_TAGS);
  assign append_index = LOCAL_W'(append_token - TOKEN_W'(NUM_TAGS));
  assign done_local[0] = r_done_valid && r_done_token >= TOKEN_W'(NUM_TAGS);
  assign done_local[1] = b_done_valid && b_done_token >= TOKEN_W'(NUM_TAGS);
  assign done_index[0] = LOCAL_W'(r_done_token - TOKEN_W'(NUM_TAGS));
  assign done_index[1] = LOCAL_W'(b_done_token - TOKEN_W'(NUM_TAGS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_held_q   <= '0;
      local_held_q <= '0;
    end else begin
      rsv_held_q <= rsv_held_q + rsv_take - HELD_W'(r_release);
      for (int l = 0; l < NUM_LOCAL; l++) begin
        if (append_local && append_index == LOCAL_W'(l)) begin
          local_held_q[l] <= 1'b1;
        end
        for (int k = 0; k < 2; k++) begin
          if (done_local[k] && done_index[k] == LOCAL_W'(l)) begin
            local_held_q[l] <= 1'b0;
          end
        end
      end
    end
  end

  // Nothing held and nothing on its way back
  logic rob_idle;

  assign rob_idle = inflight == '0 && release_line == '0 && local_return_valid == '0;

  // Ingress never holds a slot or a token that the buffer still holds
  a_rsv_within_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(rsv_count) + 32'(rsv_held_q) <= NUM_SLOTS)
  else
    $error(
        "ingress holds %0d read slot credits, %0d beats are still reserved", rsv_count, rsv_held_q
    );

  a_local_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (local_free & local_held_q) == '0)
  else
    $error(
        "ingress holds local tokens %h free that the buffer still holds", local_free & local_held_q
    );

  // Every credit is back once the buffer is idle
  a_full_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rob_idle |-> rsv_count == COUNT_W'(NUM_SLOTS) && local_free == '1 &&
      rsv_held_q == '0 && local_held_q == '0)
  else
    $error(
        "buffer idle but ingress holds %0d read slot credits and local tokens %h",
        rsv_count,
        local_free
    );

  // Wait for slots and tokens

  // The buffer's own counts mark the release of the last slot that a waiting
  // read needs, or of the first token while every token is held, and the
  // allocation must follow in exactly the given cycle. The sampled reset also
  // sits in the antecedents, because simulators differ on an attempt that
  // starts at the edge where reset ends.
  logic slot_wait;
  logic token_wait;
  logic last_slot;
  logic first_token;

  assign slot_wait = rst_n && reset_seen && s4_valid && !s4_write && link_wanted && tag_free &&
      queue_ready && !lp_block;
  assign token_wait = rst_n && reset_seen && s4_valid && !link_wanted && !lp_block;
  assign last_slot = slot_wait && !link_go && r_release &&
      (32'(rsv_held_q) + 32'(s4_len) == NUM_SLOTS);
  assign first_token = token_wait && !local_go && local_held_q == '1 && (done_local != '0);

  a_slot_wait_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      last_slot ##1 slot_wait [* SLOT_WAIT] |-> link_go)
  else $error("waiting read not allocated %0d cycles after its last slot came back", SLOT_WAIT);

  a_slot_wait_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      last_slot ##1 slot_wait [* 1:SLOT_WAIT-1] |-> !link_go)
  else
    $error(
        "waiting read allocated sooner than %0d cycles after its last slot came back", SLOT_WAIT
    );

  a_token_wait_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      first_token ##1 token_wait [* TOKEN_WAIT] |-> local_go)
  else $error("waiting local request not allocated %0d cycles after a token came back", TOKEN_WAIT);

  a_token_wait_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      first_token ##1 token_wait [* 1:TOKEN_WAIT-1] |-> !local_go)
  else
    $error(
        "waiting local request allocated sooner than %0d cycles after a token came back", TOKEN_WAIT
    );

  // Both sides full in the first cycle after every reset
  a_full_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !rst_n ##1 rst_n |-> rsv_count == COUNT_W'(NUM_SLOTS) && local_free == '1 && rob_idle);

endmodule

// Ingress credits are private flops of its pipeline, so they are reached by name
bind atl_core atl_credit_chk u_atl_credit_chk (
    .clk               (clk),
    .ingress_rst_n     (rst_copy_n[atl_pkg::RST_INGRESS]),
    .rob_rst_n         (rst_copy_n[atl_pkg::RST_ROB]),
    .rsv_count         (u_ingress.u_pipe.rsv_count_q),
    .local_free        (u_ingress.u_pipe.local_free_q),
    .append_valid      (u_rob.alloc.append_valid),
    .append_token      (u_rob.alloc.append_token),
    .append_reserve    (u_rob.alloc.append_reserve),
    .append_len        (u_rob.alloc.append_len),
    .r_release         (u_rob.r_release),
    .r_done_valid      (u_rob.r_done_valid),
    .r_done_token      (u_rob.r_done_token),
    .b_done_valid      (u_rob.b_done_valid),
    .b_done_token      (u_rob.b_done_token),
    .inflight          (u_rob.inflight_q),
    .release_line      (u_rob.release_q),
    .local_return_valid(u_rob.local_return_valid_q),
    .s4_valid          (u_ingress.u_pipe.s4_valid),
    .s4_write          (u_ingress.u_pipe.push_write),
    .s4_len            (u_ingress.u_pipe.push_len),
    .link_wanted       (u_ingress.u_pipe.link_wanted),
    .tag_free          (alloc.free_valid),
    .queue_ready       (u_ingress.u_pipe.push_ready),
    .lp_block          (u_ingress.u_pipe.lp_block),
    .link_go           (u_ingress.u_pipe.link_go),
    .local_go          (u_ingress.u_pipe.local_go)
);
