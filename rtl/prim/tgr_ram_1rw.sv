// Single-port RAM wrapper

module tgr_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef TGR_ASAP7
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_ROWS = 256;
    localparam int MACRO_ROW_W = 8;
    localparam int MACRO_BITS = 64;
    localparam int ROW_TILES = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int COL_TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int TILE_W = (ADDR_W > MACRO_ROW_W) ? ADDR_W - MACRO_ROW_W : 1;
    localparam int ROW_BITS = COL_TILES * MACRO_BITS;

    logic [MACRO_ROW_W-1:0] row;
    logic [TILE_W-1:0] tile;
    logic [TILE_W-1:0] read_tile_r;
    logic [ROW_BITS-1:0] wide_wdata;
    logic [ROW_BITS-1:0] tile_rdata[ROW_TILES];

    // Split address
    if (ADDR_W > MACRO_ROW_W) begin : g_tiled
      assign row  = i_addr[MACRO_ROW_W-1:0];
      assign tile = i_addr[ADDR_W-1:MACRO_ROW_W];
    end else begin : g_single
      assign row  = MACRO_ROW_W'(i_addr);
      assign tile = '0;
    end

    assign wide_wdata = ROW_BITS'(i_wdata);

    // Place macros
    for (genvar t = 0; t < ROW_TILES; t++) begin : g_row
      for (genvar c = 0; c < COL_TILES; c++) begin : g_col
        fakeram_256x64 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (tile == TILE_W'(t))),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wide_wdata[c*MACRO_BITS+:MACRO_BITS]),
            .rd_out (tile_rdata[t][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Remember read tile
    // Every macro holds its output until its own next read, so the tile of
    // the last read selects the held word.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_tile_r <= tile;
      end
    end

    assign o_rdata = tile_rdata[read_tile_r][WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Access array
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // Assertions
  a_addr_range :
  assert property (@(posedge i_clk) !i_en || (int'(i_addr) < DEPTH))
  else $error("tgr_ram_1rw: address out of range");

endmodule
