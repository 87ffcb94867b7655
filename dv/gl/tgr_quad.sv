// Gate-level tgr_quad

module tgr_quad
  import tgr_pkg::NUM_PORTS;
  import tgr_pkg::TAG_W;
  import tgr_pkg::rec_t;
  import tgr_agg_pkg::NUM_SOURCES;
  import tgr_agg_pkg::NUM_LANES;
  import tgr_agg_pkg::BLOCK_W;
  import tgr_agg_pkg::QUAD_ADDR_W;
(
    input  logic                   i_clk,
    input  logic [NUM_SOURCES-1:0] i_rst_n,
    input  logic                   i_agg_rst_n,
    input  logic                   i_presetn,
    input  logic [  NUM_PORTS-1:0] i_cg_valid  [NUM_SOURCES],
    output logic [  NUM_PORTS-1:0] o_cg_ready  [NUM_SOURCES],
    input  rec_t                   i_cg_record [NUM_SOURCES][NUM_PORTS],
    input  logic                   i_fc_strobe,
    input  logic [            2:0] i_fc_cmd,
    input  logic [      TAG_W-1:0] i_fc_tag,
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic [QUAD_ADDR_W-1:0] i_paddr,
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

  localparam int REC_W = $bits(rec_t);
  localparam int NUM_RECORDS = NUM_SOURCES * NUM_PORTS;

  logic [NUM_SOURCES*NUM_PORTS-1:0] cg_valid_bits;
  logic [NUM_SOURCES*NUM_PORTS-1:0] cg_ready_bits;
  logic [    NUM_RECORDS*REC_W-1:0] cg_record_bits;
  logic [    NUM_LANES*BLOCK_W-1:0] lane_block_bits;

  // Flatten the instance arrays
  // Synthesis flattens an unpacked array port with element 0 in the top
  // bits, and a two-dimensional one row by row.
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign cg_valid_bits[(NUM_SOURCES-1-source)*NUM_PORTS+:NUM_PORTS] = i_cg_valid[source];
    assign o_cg_ready[source] = cg_ready_bits[(NUM_SOURCES-1-source)*NUM_PORTS+:NUM_PORTS];
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign cg_record_bits[(NUM_RECORDS-1-source*NUM_PORTS-port)*REC_W+:REC_W] =
          i_cg_record[source][port];
    end
  end

  // Unpack lane blocks in lane order
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign o_lane_block[lane] = lane_block_bits[(NUM_LANES-1-lane)*BLOCK_W+:BLOCK_W];
  end

  tgr_quad_netlist u_netlist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_agg_rst_n (i_agg_rst_n),
      .i_presetn   (i_presetn),
      .i_cg_valid  (cg_valid_bits),
      .o_cg_ready  (cg_ready_bits),
      .i_cg_record (cg_record_bits),
      .i_fc_strobe (i_fc_strobe),
      .i_fc_cmd    (i_fc_cmd),
      .i_fc_tag    (i_fc_tag),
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
  assert property (@(posedge i_clk) disable iff (!i_agg_rst_n || !i_presetn) !$isunknown(
      {cg_ready_bits, o_lane_valid, o_pready, o_pslverr}
  ));

endmodule
