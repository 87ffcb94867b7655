// Dual-port RAM wrapper, one read and one write

module tgr_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

`ifdef TGR_ASAP7
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_ROWS = 128;
    localparam int MACRO_ROW_W = 7;
    localparam int MACRO_BITS = 64;
    localparam int PACK = (WIDTH <= MACRO_BITS / 2) ? MACRO_BITS / WIDTH : 1;
    localparam int COL_TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int ROW_BITS = COL_TILES * MACRO_BITS;
    localparam int PAGES = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int ROW_TILES = (PAGES + PACK - 1) / PACK;
    localparam int PAGE_W = (ADDR_W > MACRO_ROW_W) ? ADDR_W - MACRO_ROW_W : 1;

    logic [MACRO_ROW_W-1:0] rd_row;
    logic [MACRO_ROW_W-1:0] wr_row;
    logic [PAGE_W-1:0] rd_page;
    logic [PAGE_W-1:0] wr_page;
    logic [PAGES-1:0] read_slot_r;
    logic [ROW_BITS-1:0] wide_wdata;
    logic [ROW_BITS-1:0] tile_rdata[ROW_TILES];
    logic [ROW_TILES-1:0] tile_ren;
    logic [ROW_TILES-1:0] tile_wen;
    logic [ROW_BITS-1:0] tile_wmask[ROW_TILES];
    logic [WIDTH-1:0] rd_data;

    // Split addresses
    // Depth is cut into pages of one macro height. Page p sits in tile
    // p / PACK at word slot p % PACK of the macro row, and the write mask
    // selects the slot.
    if (ADDR_W > MACRO_ROW_W) begin : g_paged
      assign rd_row  = i_rd_addr[MACRO_ROW_W-1:0];
      assign wr_row  = i_wr_addr[MACRO_ROW_W-1:0];
      assign rd_page = i_rd_addr[ADDR_W-1:MACRO_ROW_W];
      assign wr_page = i_wr_addr[ADDR_W-1:MACRO_ROW_W];
    end else begin : g_single
      assign rd_row  = MACRO_ROW_W'(i_rd_addr);
      assign wr_row  = MACRO_ROW_W'(i_wr_addr);
      assign rd_page = '0;
      assign wr_page = '0;
    end

    // Replicate write word into every slot
    always_comb begin
      wide_wdata = '0;
      for (int s = 0; s < PACK; s++) begin
        wide_wdata[s*WIDTH+:WIDTH] = i_wr_data;
      end
    end

    // Decode page to tile and slot
    always_comb begin
      tile_ren = '0;
      tile_wen = '0;
      for (int t = 0; t < ROW_TILES; t++) begin
        tile_wmask[t] = '0;
        for (int s = 0; s < PACK; s++) begin
          if (t * PACK + s < PAGES) begin
            if (rd_page == PAGE_W'(t * PACK + s)) begin
              tile_ren[t] = i_rd_en;
            end
            if (wr_page == PAGE_W'(t * PACK + s)) begin
              tile_wen[t] = i_wr_en;
              tile_wmask[t][s*WIDTH+:WIDTH] = '1;
            end
          end
        end
      end
    end

    // Place macros
    for (genvar t = 0; t < ROW_TILES; t++) begin : g_row
      for (genvar c = 0; c < COL_TILES; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (tile_ren[t]),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata[t][c*MACRO_BITS+:MACRO_BITS]),
            .wclk     (i_clk),
            .wen_in   (tile_wen[t]),
            .waddr_in (wr_row),
            .wdata_in (wide_wdata[c*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (tile_wmask[t][c*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Remember read page
    // The page is kept one-hot, so the word select after the macros needs no
    // compare and starts as soon as the macro data arrive.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        for (int p = 0; p < PAGES; p++) begin
          read_slot_r[p] <= (rd_page == PAGE_W'(p));
        end
      end
    end

    // Select held word
    always_comb begin
      rd_data = '0;
      for (int p = 0; p < PAGES; p++) begin
        rd_data = rd_data | (tile_rdata[p/PACK][(p%PACK)*WIDTH+:WIDTH] & {WIDTH{read_slot_r[p]}});
      end
    end

    assign o_rd_data = rd_data;

  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Access array
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // Assertions
  a_rd_addr_range :
  assert property (@(posedge i_clk) !i_rd_en || (int'(i_rd_addr) < DEPTH))
  else $error("tgr_ram_1r1w: read address out of range");

  a_wr_addr_range :
  assert property (@(posedge i_clk) !i_wr_en || (int'(i_wr_addr) < DEPTH))
  else $error("tgr_ram_1r1w: write address out of range");

endmodule
