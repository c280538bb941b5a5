// Receive queue of one VC that takes up to two beats per cycle and gives one.
// Entries alternate between two RAM banks, so two writes in a cycle land in
// different banks. Reads run one cycle ahead into a two-entry output stage.
module atl_link_rxq #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 706,
    localparam int unsigned CNT_W = $clog2(DEPTH + 3),
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned BANK_WORDS = DEPTH / 2,
    localparam int unsigned BANK_W = PTR_W - 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in0_valid,
    input  logic [WIDTH-1:0] in0_data,
    input  logic [WIDTH-1:0] in0_mask,
    input  logic             in1_valid,
    input  logic [WIDTH-1:0] in1_data,
    input  logic [WIDTH-1:0] in1_mask,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr;
  logic [CNT_W-1:0] ram_count;
  logic [      1:0] push_count;
  logic             ram_rd;
  logic             rd_room;
  logic             rd_bank;
  logic [      1:0] stage_held;

  // First and second write of the cycle, in arrival order
  logic             first_valid;
  logic [WIDTH-1:0] first_data;
  logic [WIDTH-1:0] first_mask;
  logic             second_valid;

  assign first_valid  = in0_valid | in1_valid;
  assign first_data   = in0_valid ? in0_data : in1_data;
  assign first_mask   = in0_valid ? in0_mask : in1_mask;
  assign second_valid = in0_valid & in1_valid;
  assign push_count   = {1'b0, in0_valid} + {1'b0, in1_valid};
  assign wr_ptr_next  = (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;

  // Banks
  logic              bank_wr_en  [2];
  logic [BANK_W-1:0] bank_wr_addr[2];
  logic [ WIDTH-1:0] bank_wr_data[2];
  logic [ WIDTH-1:0] bank_wr_mask[2];
  logic              bank_rd_en  [2];
  logic [ WIDTH-1:0] bank_rd_data[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (wr_ptr[0] == 1'(b)) begin
        bank_wr_en[b]   = first_valid;
        bank_wr_addr[b] = wr_ptr[PTR_W-1:1];
        bank_wr_data[b] = first_data;
        bank_wr_mask[b] = first_mask;
      end else begin
        bank_wr_en[b]   = second_valid;
        bank_wr_addr[b] = wr_ptr_next[PTR_W-1:1];
        bank_wr_data[b] = in1_data;
        bank_wr_mask[b] = in1_mask;
      end
    end

    assign bank_rd_en[b] = ram_rd & (rd_ptr[0] == 1'(b));

    atl_ram_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(rd_ptr[PTR_W-1:1]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .wr_mask(bank_wr_mask[b])
    );
  end

  logic [WIDTH-1:0] ram_rd_data;

  assign ram_rd_data = bank_rd_data[rd_bank];
  assign ram_rd      = (ram_count != '0) && rd_room;
  assign count       = ram_count + CNT_W'(stage_held);

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      ram_count <= '0;
      rd_bank   <= 1'b0;
    end else begin
      if (first_valid) begin
        wr_ptr <= second_valid ? ((wr_ptr_next == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_next + 1'b1) :
            wr_ptr_next;
      end
      if (ram_rd) begin
        rd_ptr  <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
        rd_bank <= rd_ptr[0];
      end
      if (first_valid | ram_rd) begin
        ram_count <= ram_count + CNT_W'(push_count) - CNT_W'(ram_rd);
      end
    end
  end

  atl_read_stage #(
      .WIDTH(WIDTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (ram_rd),
      .rd_room  (rd_room),
      .rd_data  (ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .held     (stage_held)
  );

endmodule
