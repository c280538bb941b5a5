// Per-tag link state, generation and return-busy flops in clock-gated banks
module atl_ort_state #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned BANK_TAGS = (NUM_TAGS < 16) ? NUM_TAGS : 16,
    localparam int unsigned GEN_W = atl_pkg::GEN_W
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                 [NUM_TAGS-1:0]            link_we,
    input  atl_pkg::link_state_e [NUM_TAGS-1:0]            link_d,
    input  logic                 [NUM_TAGS-1:0]            gen_we,
    input  logic                 [   GEN_W-1:0]            gen_d,
    input  logic                 [NUM_TAGS-1:0]            ret_set,
    input  logic                 [NUM_TAGS-1:0]            ret_clear,
    output atl_pkg::link_state_e [NUM_TAGS-1:0]            link_q,
    output logic                 [NUM_TAGS-1:0][GEN_W-1:0] gen_q,
    output logic                 [NUM_TAGS-1:0]            ret_busy_q
);

  localparam int unsigned NUM_BANKS = NUM_TAGS / BANK_TAGS;

  logic [NUM_TAGS-1:0] tag_we;

  assign tag_we = link_we | gen_we | ret_set | ret_clear;

  // Plain gates here, as every tag has its own link, generation and return-busy writes
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_en;
    logic bank_clk;

    // The bank clock also runs in reset so the synchronous reset takes effect
    assign bank_en = (|tag_we[bank*BANK_TAGS+:BANK_TAGS]) | ~rst_n;

    atl_clock_gate u_gate (
        .clk      (clk),
        .en       (bank_en),
        .test_en  (1'b0),
        .clk_gated(bank_clk)
    );

    atl_pkg::link_state_e [BANK_TAGS-1:0]            link_bank_q;
    logic                 [BANK_TAGS-1:0][GEN_W-1:0] gen_bank_q;
    logic                 [BANK_TAGS-1:0]            ret_bank_q;

    always_ff @(posedge bank_clk) begin
      for (int slot = 0; slot < BANK_TAGS; slot++) begin
        if (!rst_n) begin
          link_bank_q[slot] <= atl_pkg::LINK_FREE;
          gen_bank_q[slot]  <= '0;
          ret_bank_q[slot]  <= 1'b0;
        end else begin
          if (link_we[bank*BANK_TAGS+slot]) begin
            link_bank_q[slot] <= link_d[bank*BANK_TAGS+slot];
          end
          if (gen_we[bank*BANK_TAGS+slot]) begin
            gen_bank_q[slot] <= gen_d;
          end
          if (ret_set[bank*BANK_TAGS+slot] || ret_clear[bank*BANK_TAGS+slot]) begin
            ret_bank_q[slot] <= ret_set[bank*BANK_TAGS+slot];
          end
        end
      end
    end

    assign link_q[bank*BANK_TAGS+:BANK_TAGS]     = link_bank_q;
    assign gen_q[bank*BANK_TAGS+:BANK_TAGS]      = gen_bank_q;
    assign ret_busy_q[bank*BANK_TAGS+:BANK_TAGS] = ret_bank_q;
  end

endmodule
