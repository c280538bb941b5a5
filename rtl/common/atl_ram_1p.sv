// Single-port RAM, registered read data that holds while en is low.
// A write returns no read data in its cycle. Synthesis with ATL_SYNTH_MACROS
// maps arrays above FLOP_LIMIT bits to the platform's single-port macros.
module atl_ram_1p #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 11,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // Single-port macros: 512x8, 256x32, 256x64 and 2048x39
  localparam int unsigned NUM_KINDS = 4;
  localparam int unsigned KIND_WORDS[NUM_KINDS] = '{512, 256, 256, 2048};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{8, 32, 64, 39};
  localparam int unsigned KIND_AREA[NUM_KINDS] = '{171993, 343985, 687971, 3353857};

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

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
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

    logic [      PAD_W-1:0] wdata_pad;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row_sel;
    logic [      ROW_W-1:0] row_q;
    logic                   read;
    logic                   read_q;
    logic [      PAD_W-1:0] row_data   [2**ROW_W];
    logic [      WIDTH-1:0] macro_data;
    logic [      WIDTH-1:0] hold_data;

    assign wdata_pad = PAD_W'(wdata);
    assign tile_addr = TILE_ADDR_W'(addr);
    assign read      = en && !we;

    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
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
        logic select;

        assign select = en && (row_sel == ROW_W'(row));

        if (KIND == 0) begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == 2) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Read row and hold
    //
    // The macro drives its output on writes too and leaves it undefined
    // after an idle cycle, so only a read cycle passes the macro through and
    // every other cycle shows the last read word from flops.
    always_ff @(posedge clk) begin
      read_q <= read;
      if (read) begin
        row_q <= row_sel;
      end
      if (read_q) begin
        hold_data <= macro_data;
      end
    end

    assign macro_data = WIDTH'(row_data[row_q]);
    assign rdata      = read_q ? macro_data : hold_data;
  end

endmodule
