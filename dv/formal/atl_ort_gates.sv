// Gate proof of the table state banks, with the latch model of the clock gate
module atl_ort_gates #(
    parameter int unsigned NUM_TAGS  = 8,
    parameter int unsigned BANK_TAGS = 4
) (
    input logic                                      clk,
    input logic                                      rst_free,
    input logic                 [      NUM_TAGS-1:0] link_we_free,
    input atl_pkg::link_state_e [      NUM_TAGS-1:0] link_d_free,
    input logic                 [      NUM_TAGS-1:0] gen_we_free,
    input logic                 [atl_pkg::GEN_W-1:0] gen_d_free,
    input logic                 [      NUM_TAGS-1:0] ret_set_free,
    input logic                 [      NUM_TAGS-1:0] ret_clear_free
);

  localparam int unsigned NUM_BANKS = NUM_TAGS / BANK_TAGS;

  // Clock on alternate solver steps, inputs from flops
  atl_formal_clock u_clock (.clk(clk));

  logic                                      rst_n;
  logic                 [      NUM_TAGS-1:0] link_we;
  atl_pkg::link_state_e [      NUM_TAGS-1:0] link_d;
  logic                 [      NUM_TAGS-1:0] gen_we;
  logic                 [atl_pkg::GEN_W-1:0] gen_d;
  logic                 [      NUM_TAGS-1:0] ret_set;
  logic                 [      NUM_TAGS-1:0] ret_clear;

  always_ff @(posedge clk) begin
    rst_n     <= !rst_free;
    link_we   <= link_we_free;
    link_d    <= link_d_free;
    gen_we    <= gen_we_free;
    gen_d     <= gen_d_free;
    ret_set   <= ret_set_free;
    ret_clear <= ret_clear_free;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  atl_ort_state #(
      .NUM_TAGS (NUM_TAGS),
      .BANK_TAGS(BANK_TAGS)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_we   (link_we),
      .link_d    (link_d),
      .gen_we    (gen_we),
      .gen_d     (gen_d),
      .ret_set   (ret_set),
      .ret_clear (ret_clear),
      .link_q    (),
      .gen_q     (),
      .ret_busy_q()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Writes per tag, and the gated clock of each bank
  logic [ NUM_TAGS-1:0] write;
  logic [NUM_BANKS-1:0] bank_clk;

  assign write = link_we | gen_we | ret_set | ret_clear | {NUM_TAGS{!rst_n}};

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_clk[b] = u_state.g_bank[b].u_gate.clk_gated;
  end

  atl_gate_check #(
      .NUM_ENTRIES(NUM_TAGS),
      .GROUP_SIZE (BANK_TAGS)
  ) u_state_check (
      .clk      (clk),
      .write    (write),
      .group_clk(bank_clk)
  );

endmodule
