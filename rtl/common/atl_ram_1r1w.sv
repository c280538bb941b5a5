// One read port, one write port with a bit mask, registered read data.
// A read of the word written in the same cycle returns the old contents, so
// callers forward same-cycle writes themselves. The read data holds while
// rd_en is low. Synthesis with ATL_SYNTH_MACROS maps arrays above FLOP_LIMIT
// bits to the platform's register-file macros; simulation always uses the
// model below.
module atl_ram_1r1w #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // Register-file macros: 128x64, 64x64 and 32x46
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_WORDS[NUM_KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{275188, 229324, 82413};

  // Kind with the least total area
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    int unsigned best_area = '1;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      int unsigned rows = (WORDS + KIND_WORDS[kind] - 1) / KIND_WORDS[kind];
      int unsigned cols = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
      if (rows * cols * KIND_AREA[kind] < best_area) begin
        best_area = rows * cols * KIND_AREA[kind];
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef ATL_SYNTH_MACROS
  localparam bit MAP_TO_MACROS = 1'b1;
`else
  localparam bit MAP_TO_MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MAP_TO_MACROS && (WORDS * WIDTH > FLOP_LIMIT);

  if (!USE_MACRO && WORDS == 2 ** ADDR_W) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    // Write with bit mask
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else if (!USE_MACRO) begin : g_flops_padded
    logic [WIDTH-1:0] mem[WORDS];

    logic [WIDTH-1:0] read_words[2**ADDR_W];

    // Read table padded to the address range
    //
    // Both reads go through a table padded with zero words up to the full
    // address range, so an address past the last word reads zero instead of
    // an undefined value. A write there changes nothing.
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      assign read_words[word] = mem[word];
    end

    for (genvar word = WORDS; word < 2 ** ADDR_W; word++) begin : g_pad
      assign read_words[word] = '0;
    end

    // Write with bit mask
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (read_words[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    // Registered read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= read_words[rd_addr];
      end
    end

  end else begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_WORDS = KIND_WORDS[KIND];
    localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [      PAD_W-1:0] wr_data_pad;
    logic [      PAD_W-1:0] wr_mask_pad;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic                   rd_valid_q;
    logic [      PAD_W-1:0] row_data     [2**ROW_W];
    logic [      WIDTH-1:0] macro_data;
    logic [      WIDTH-1:0] hold_data;

    assign wr_data_pad  = PAD_W'(wr_data);
    assign wr_mask_pad  = PAD_W'(wr_mask);
    assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
    assign wr_tile_addr = TILE_ADDR_W'(wr_addr);

    if (ROWS > 1) begin : g_rows
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Tiles
    //
    // The row select is a power of two wide, so rows past the last tile read
    // as zero.
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_pad_row
      assign row_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic read;
        logic write;

        // Columns whose mask slice is empty stay still
        assign read = rd_en && (rd_row == ROW_W'(row));
        assign write = wr_en && (wr_row == ROW_W'(row)) &&
            (|wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH]);

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (read),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (write),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Read row and hold
    //
    // The macro output is undefined after a cycle without a read, so we keep
    // the last read word in flops to give the model's hold behaviour. Reads
    // and writes of one address in one cycle return the old word, as the
    // platform's model of the macro does.
    always_ff @(posedge clk) begin
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
      if (rd_valid_q) begin
        hold_data <= macro_data;
      end
    end

    assign macro_data = WIDTH'(row_data[rd_row_q]);
    assign rd_data    = rd_valid_q ? macro_data : hold_data;
  end

endmodule
