// Gate-level tgr_agg

module tgr_agg
  import tgr_agg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_presetn,
    input  logic [NUM_SOURCES-1:0] i_src_rst_n,
    input  logic [NUM_SOURCES-1:0] i_src_valid,
    input  logic [    BLOCK_W-1:0] i_src_block [NUM_SOURCES],
    output logic [NUM_SOURCES-1:0] o_src_ready,
    input  logic [NUM_SOURCES-1:0] i_src_raw,
    output logic                   o_raw_req,
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic [ AGG_ADDR_W-1:0] i_paddr,
    input  logic [           31:0] i_pwdata,
    input  logic [            3:0] i_pstrb,
    input  logic [            2:0] i_pprot,
    output logic                   o_pready,
    output logic [           31:0] o_prdata,
    output logic                   o_pslverr,
    output logic [  NUM_LANES-1:0] o_lane_valid,
    output logic [    BLOCK_W-1:0] o_lane_block[  NUM_LANES],
    input  logic [  NUM_LANES-1:0] i_lane_ready
);

  logic [NUM_SOURCES*BLOCK_W-1:0] src_block_bits;
  logic [  NUM_LANES*BLOCK_W-1:0] lane_block_bits;

  // Pack source blocks in source order
  // Synthesis flattens an unpacked array port with element 0 in the top bits.
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign src_block_bits[(NUM_SOURCES-1-source)*BLOCK_W+:BLOCK_W] = i_src_block[source];
  end

  // Unpack lane blocks in lane order
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign o_lane_block[lane] = lane_block_bits[(NUM_LANES-1-lane)*BLOCK_W+:BLOCK_W];
  end

  tgr_agg_netlist u_netlist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_presetn   (i_presetn),
      .i_src_rst_n (i_src_rst_n),
      .i_src_valid (i_src_valid),
      .i_src_block (src_block_bits),
      .o_src_ready (o_src_ready),
      .i_src_raw   (i_src_raw),
      .o_raw_req   (o_raw_req),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_lane_valid(o_lane_valid),
      .o_lane_block(lane_block_bits),
      .i_lane_ready(i_lane_ready)
  );

  // Known handshake outputs after reset
  a_known_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_presetn) !$isunknown(
      {o_src_ready, o_raw_req, o_lane_valid, o_pready, o_pslverr}
  ));

endmodule
